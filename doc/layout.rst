Layout
======

Each build of ``brk_rsp`` is well past 40,000 cells, so it is laid out unit by
unit. Every unit is synthesized on its own (``make synth-unit``) and placed
and routed on ASAP7 under the stock OpenROAD-flow-scripts from the one
configuration ``pnr/config.mk`` and the one set of constraints
``syn/constraints.sdc`` that synthesis uses. The routed netlist of every unit
is then proved equal to the unit's RTL, and the routed units of a build are
timed together under the top (Joined timing below). ``tools/README.rst``
names the tools behind each step.

A unit that is itself past 40,000 cells is laid out in pieces along its own
submodules, as ``pnr/pieces.mk`` lists:

.. list-table::
   :header-rows: 1

   * - Unit
     - Pieces
   * - ``brk_track``
     - ``brk_track_cfar``, ``brk_track_square`` (both instances),
       the rest of ``brk_track_angle`` and the rest of the unit in the large
       build, and ``brk_track_angle``, ``brk_track_cfar`` and the rest of the
       unit in the small build
   * - ``brk_rfft``
     - ``brk_fft_sdf`` and the rest of the unit
   * - ``brk_stft``
     - ``brk_fft_sdf`` and the rest of the unit

Synthesis keeps the ports of the listed submodules, and
``pnr/split_netlist.py`` cuts their instances out of the unit's netlist. The
rest of the unit (``<unit>_rest``) gets a port for every pin of each instance
it lost, behind a buffer or a tie cell, so that every piece is a netlist of
cells and macros. Each piece is timed against the same port budgets as a whole
unit. A reset that synthesis buffered inside the unit reaches the piece through
such a port, while the clock must come straight from the unit's ``clk``.

A piece that has a split of its own in ``pnr/pieces.mk`` is cut once more in
the same way, and the joined netlist of that piece takes the place of the
piece. ``brk_track_angle`` has 48,728 cells in the large build, so its two
exact squares are laid out apart as one layout of ``brk_track_square`` (7,934
cells), which leaves 32,860 cells in ``brk_track_angle_rest``. These are the
cell counts of the synthesis that ``make pnr-unit UNIT=brk_track BUILD=large``
runs.


Running it
----------

Run ``make pnr``. It lays out every unit of both builds, two units at a time,
times the routed units of each build together with ``make pnr-join``, and
ends with the tables of ``make pnr-report``. One unit is laid out with
``make pnr-unit UNIT=brk_feat BUILD=small``, and the joined timing of one
build is run with ``make pnr-join BUILD=small`` once every unit of that build
has been laid out. ``make pnr`` is not part of
``.ci/run``. You need ``FLOW_HOME`` set to the OpenROAD-flow-scripts
installation that holds the ASAP7 platform.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``PNR_UNITS``
     - all nine units
     - Units that ``make pnr`` lays out
   * - ``PNR_JOBS``
     - 2
     - Units laid out at the same time
   * - ``PNR_CORES``
     - 3
     - Cores given to each layout
   * - ``PNR_REDO``
     - every piece of the unit
     - Pieces that ``make pnr-unit`` lays out again, the others being taken
       from their last layout

Every layout runs in its own folder, ``build/pnr/<build>-<unit>`` or
``build/pnr/<build>-<unit>-<piece>``, with the flow's ``logs``, ``reports``
and ``results`` below it. ``build/pnr/<build>-<unit>.log`` holds the output of
``make pnr`` for one unit, and ``build/pnr/equiv/<build>-<unit>`` the
equivalence run.

``make pnr-report`` runs ``pnr/layout_table.py``, which reads each layout's
checks and the router's log and prints one row per layout, then the joined
timing of each build. It fails when a report, a line of it or a figure is
missing or does not parse, and when a layout has negative slack, a router
violation, an unrouted net or an equivalence run that did not end in a proof.
It also fails when the joined timing of a build is missing, leaves out a
layout of the build, is older than one of them or has negative slack.


Floorplan and settings
----------------------

The settings are those of the ASAP7 platform with these changes:

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORNER``, ``CORNERS``
     - ``WC``, then ``WC BC``
     - The slow corner (0.63 V, 100 C) builds the layout, and both the slow
       and the fast corner (0.77 V, 25 C) are timed and repaired
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - The macros in the unit's netlist
     - Only the SRAM macros that the RAM wrappers picked are read
   * - ``CORE_UTILIZATION``
     - 45 %, 30 % for ``brk_clutter`` and ``brk_stft_rest`` and 20 % for
       ``brk_rfft_rest``
     - These three hold many macros beside little logic, and the macro
       columns need the room. At 45 % the router left 71 violations on M4 at
       the pin edge of the fifth register file of the small
       ``brk_stft_rest``.
   * - ``MACRO_PLACE_HALO``
     - 2 um
     -
   * - ``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``
     - 10 ps, 30 ps
     - Repair is done on estimated wires and clock skew and the final timing
       on extracted ones. With a hold margin of 15 ps, ``brk_ingest`` ended
       5 ps short at the fast corner.
   * - Hold buffers (``pnr/hold_buffers.tcl``, before clock tree and global
       route repair)
     - Up to the unit's cell count
     - The clock uncertainty of 40 ps applies to hold as well, so every direct
       register-to-register path needs a delay cell at the fast corner. The
       flow's limit of a fifth of the cells stopped hold repair of
       ``brk_event`` with 7 ps still missing.
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The PDK's SRAM macros have no layout

``pnr/macro_columns.tcl`` runs after macro placement and moves the macros into
pairs of columns, backs together, so that the pin edge of every macro faces a
routing channel of up to 20 um. The register files have 212 pins on one edge.
Where the macro placer put that edge across a 2 um halo from another macro,
the router ended with a few hundred shorts and spacing faults there. The
columns clear most of these faults but not all of them. With its stores in
14 and 52 register files, ``brk_clutter`` still ended with 1,228 and 4,111
violations at their pin edges. Shifting every pin edge to the middle between
two M5 power straps tripled its faults, so the columns are not aligned to the
straps.

``brk_clutter`` therefore keeps its stores in one-port RAM (``doc/clutter.rst``),
whose pins lie on a pitch of 0.288 um (256x64) or 0.528 um (256x34), against
0.144 um for the register files. A first layout of the small build that still
held the two hop-power banks in register files had 391 violations left after
six router passes, all at the pin edge of the column that held them, while
the four columns of RAM were clean. It was stopped there, and the banks moved
to RAM as well.

``pnr/final_checks.tcl`` runs after the flow's final report, on the extracted
parasitics, and writes ``6_checks.rpt``: the worst setup and hold slack at
each corner, the cells (without fill, tap and decap cells), the macros, the
cell area, the core area and utilization, and the signal nets with two or
more pins that have no wire.

The constraints have no timing exception. Every port but ``clk`` has an input
or output delay of 400 ps for setup and 20 ps for hold against the 1,666 ps
clock, with 40 ps of clock uncertainty.


Equivalence
-----------

The routed netlist of each unit is proved equal to the unit's RTL, read with the
macro branch of the RAM wrappers. The macros are compared at their pins. The
proof lets registers be merged, copied or removed as synthesis does, and
takes the RTL to power up in whatever state serves, so it says nothing about
registers without a reset. A run that ends in no answer, a time-out or a
refused input fails.

For a unit laid out in pieces, ``pnr/join_pieces.py`` turns each routed rest
back into the module it came from. The rest takes that module's name and
ports, the ports that the split added become wires, and the pieces are
instantiated under their own instance names. The cells and macros of the rest
so keep the names that they have in the RTL, by which the check pairs registers
and macros by. With the rest one level further down, as an instance of its
own, the check of ``brk_track`` found no partner for 15,480 registers and the
check of ``brk_stft`` paired its register files by guess, and both ended
without an answer.


Joined timing
-------------

Each layout is timed against the port budgets of the constraints, so a path
that crosses a unit boundary through logic on both sides is only covered by
those budgets. The run start is such a path. The APB select and enable reach
``run_start`` through the write decode of ``brk_regs``, ``brk_ingest`` passes
it on as ``hop_evt_valid`` and selects ``hop_evt_cfg`` with it, and
``brk_track`` loads its start state from both. ``pipeline_busy``, the OR of
the units' busy flags in ``brk_rsp``, feeds the same start. The budgets let
the three units take 1,226, 826 and 1,226 ps of a path that has 1,626 ps, so
every unit can meet timing while the joined block fails.

``make pnr-join BUILD=small`` times every path of the block on the routed
units. It synthesizes ``brk_rsp`` with the nine units kept as instances and
keeps only the top module of that netlist, which holds the glue of the top
(the OR of ``pipeline_busy``). ``pnr/join_units.py`` puts the routed netlist
of each unit under it, joining a unit that was laid out in pieces as for the
equivalence check, and places the extracted parasitics of every layout at its
instance. ``pnr/join_timing.tcl`` then links the block at the slow and the
fast corner, reads those parasitics and the constraints, and times every path
with the clock trees of the units propagated. The clock, its uncertainty and
the port budgets now apply at the ports of ``brk_rsp`` alone. The step fails
when a unit, a piece, a routed netlist or a parasitics file is missing.

The wires between units, and those between the rest of a unit and its pieces,
are not laid out. They are taken as follows:

* Every net that reaches a unit or a piece carries 34.7 fF for setup, a wire
  of 200 um at the platform's estimate for signal wires (0.1733 fF/um). That
  is about half a side of the joined large build, and more than the side of
  every unit layout but the large ``brk_clutter`` (225 um).
* The resistance of these wires, and the buffers that a layout of the top
  would put on them, are not modeled.
* For hold these nets carry their pins alone, which gives the shortest
  delays.
* The nets between two cells of the top's glue carry no wire, and the glue
  cells are timed as synthesized.
* The clock reaches the ``clk`` pin of every unit with no delay, so each
  unit's clock tree keeps its own latency and no tree balances the units.

The synthesis of the top is run again only when the RTL, the synthesis
script or the constraints change. ``build/pnr/join-<build>/join.rpt`` holds
the figures, ``join_paths.rpt`` the 20 worst endpoints of all paths and of the
crossing paths for each corner and check, each with its worst path in full,
and ``timing.log`` the log. A crossing path is one through a top-level net
that reaches a unit. ``make pnr-report`` prints the worst slack of all paths
and of the crossing paths, and the setup slack once more with the pins alone
on the nets between layouts, which shows what the wire estimate costs. Only
the first two rows decide whether the check passes.

The layout figures cover these paths:

.. list-table::
   :header-rows: 1

   * - Figures
     - Paths covered
     - Paths not covered
   * - Rows of each layout (``make pnr-unit``)
     - Every path inside the layout, with 400 ps budgets at its ports
     - Paths across a unit or piece boundary, beyond the budgets
   * - Joined rows (``make pnr-join``)
     - Every path of ``brk_rsp``, on the extracted parasitics of every layout
     - The wires between layouts, which are estimated as above, and the
       placement of the top's glue


Results
-------

The figures below were taken with ``make pnr-unit`` for each unit and printed
by ``make pnr-report``. Slack is in ps. DRC is the router's count of
violations left.

Small build
~~~~~~~~~~~

The small build was laid out with ``make pnr-unit UNIT=<unit> BUILD=small
PNR_CORES=2 SYNTH_THREADS=2`` on the shared eight-core machine, two units at
a time, on the RTL of commit ``d68c101``. A unit took 7 to 50 minutes with
synthesis and the equivalence check. ``brk_track`` is laid out in three
pieces, because its angle piece stays under 40,000 cells after synthesis and
needs no split of its own. Most of the cells that layout adds are hold
buffers (29,120 of the 69,220 cells of ``brk_track_angle``).

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells
     - Macros
     - Area (um2)
     - Util. (%)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Equivalence
   * - ``brk_ingest``
     - 16,677
     - 2
     - 3,328
     - 55.6
     - +65.4
     - +100.6
     - +470.0
     - +24.7
     - 0
     - 0
     - proved
   * - ``brk_rfft: brk_rfft_rest``
     - 3,155
     - 4
     - 1,470
     - 22.2
     - +182.6
     - +63.3
     - +769.8
     - +27.9
     - 0
     - 0
     - proved
   * - ``brk_rfft: brk_fft_sdf``
     - 45,089
     - 1
     - 6,552
     - 58.9
     - +162.6
     - +97.2
     - +818.7
     - +27.0
     - 0
     - 0
     - proved
   * - ``brk_clutter``
     - 22,625
     - 8
     - 7,027
     - 33.2
     - +207.1
     - +39.7
     - +761.3
     - +22.5
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_rest``
     - 5,481
     - 0
     - 590
     - 66.1
     - +79.2
     - +58.2
     - +643.5
     - +29.6
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_angle``
     - 69,220
     - 0
     - 8,749
     - 64.8
     - +21.7
     - +86.7
     - +662.6
     - +21.2
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_cfar``
     - 42,737
     - 0
     - 5,495
     - 60.8
     - +67.3
     - +94.7
     - +699.0
     - +24.4
     - 0
     - 0
     - proved
   * - ``brk_bf``
     - 19,401
     - 2
     - 2,899
     - 53.5
     - +327.3
     - +63.8
     - +808.6
     - +25.2
     - 0
     - 0
     - proved
   * - ``brk_stft: brk_stft_rest``
     - 18,806
     - 5
     - 3,683
     - 37.5
     - +34.9
     - +84.4
     - +666.0
     - +21.0
     - 0
     - 0
     - proved
   * - ``brk_stft: brk_fft_sdf``
     - 41,590
     - 0
     - 5,788
     - 60.1
     - +165.3
     - +100.2
     - +908.8
     - +26.2
     - 0
     - 0
     - proved
   * - ``brk_feat``
     - 23,510
     - 2
     - 3,409
     - 57.5
     - +296.3
     - +63.8
     - +623.8
     - +26.9
     - 0
     - 0
     - proved
   * - ``brk_event``
     - 12,513
     - 1
     - 1,818
     - 67.5
     - +552.1
     - +75.1
     - +784.4
     - +22.9
     - 0
     - 0
     - proved
   * - ``brk_regs``
     - 6,527
     - 0
     - 748
     - 61.1
     - +466.4
     - +101.3
     - +656.6
     - +29.0
     - 0
     - 0
     - proved

Joined timing
~~~~~~~~~~~~~

The routed units of the small build in the table above were timed together
with ``make pnr-join BUILD=small``, which took 81 seconds with the synthesis
of the top already in place. Slack is in ps.

.. list-table::
   :header-rows: 1

   * - Paths
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - All
     - -1,417.9
     - +39.8
     - +183.6
     - +21.3
   * - Crossing a unit boundary
     - -1,417.9
     - +74.7
     - +183.6
     - +36.4
   * - All, pins alone on the nets between layouts
     - -869.1
     -
     - +318.0
     -

The joined block misses setup at the slow corner. The worst path starts at a
busy register of ``brk_track_angle``, passes the OR of the busy flags in
``brk_track`` and ``pipeline_busy`` in the top, the start decode of
``brk_regs``, ``run_start`` into ``brk_ingest`` and its hop event, and ends in
the start state of ``brk_track`` (``g_slot[1].range_reg``). It crosses five
layout boundaries, and six hold buffers at the input of ``brk_ingest`` and
four at the input of ``brk_track`` lie on it. The capture clock of the
``brk_track`` rest arrives 96 ps before the launch clock of
``brk_track_angle``. The next paths end in the band and floor registers of
``brk_feat`` through the same start. The large build has not been joined.

Large build
~~~~~~~~~~~

Every unit of the large build was laid out with ``make pnr-unit
UNIT=<unit> BUILD=large PNR_CORES=2``, one layout at a time on the shared
eight-core machine, on the RTL of commit ``574cc6d``. Synthesis and layout
took 5 to 28 minutes a unit, and an equivalence check 1 to 17 minutes. The
pieces of ``brk_rfft`` and ``brk_track`` were laid out before
``pnr/join_pieces.py`` joined them. Their equivalence was run again with
``make pnr-unit PNR_REDO=``, which lays out no piece, and synthesis gave the
same pieces byte for byte. The RAM wrappers were then changed to read zeros
past their last row (commit ``d4d0f8e``). Synthesis of that RTL gives every
other unit and piece of the large build the same netlist byte for byte, so
only ``brk_stft`` was laid out again, with ``make pnr-unit UNIT=brk_stft
BUILD=large PNR_CORES=3`` and the rest at 30% utilization. ``brk_clutter`` was
laid out on the RTL of commit ``523fc96`` with ``make pnr-unit
UNIT=brk_clutter BUILD=large PNR_CORES=2``, in 15 minutes with synthesis and
the equivalence check, its 26 macros in seven columns.

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells
     - Macros
     - Area (um2)
     - Util. (%)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Equivalence
   * - ``brk_ingest``
     - 20,287
     - 4
     - 5,126
     - 54.1
     - +175.9
     - +95.3
     - +520.2
     - +24.1
     - 0
     - 0
     - proved
   * - ``brk_rfft: brk_rfft_rest``
     - 3,757
     - 8
     - 2,643
     - 21.4
     - +270.4
     - +63.1
     - +769.5
     - +27.6
     - 0
     - 0
     - proved
   * - ``brk_rfft: brk_fft_sdf``
     - 53,898
     - 3
     - 8,296
     - 57.4
     - +125.4
     - +91.2
     - +893.9
     - +23.3
     - 0
     - 0
     - proved
   * - ``brk_clutter``
     - 24,526
     - 26
     - 15,947
     - 31.6
     - +346.7
     - +47.6
     - +828.9
     - +15.4
     - 0
     - 0
     - proved
   * - ``brk_event``
     - 25,215
     - 1
     - 3,373
     - 64.3
     - +516.1
     - +97.1
     - +689.0
     - +21.9
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_rest``
     - 12,105
     - 0
     - 1,378
     - 64.2
     - +126.6
     - +61.3
     - +609.5
     - +27.6
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_angle_rest``
     - 56,214
     - 0
     - 7,005
     - 63.4
     - +14.3
     - +86.4
     - +659.0
     - +25.5
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_square``
     - 15,265
     - 0
     - 1,968
     - 69.3
     - +329.7
     - +99.9
     - +928.2
     - +27.8
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_cfar``
     - 41,580
     - 0
     - 5,416
     - 59.5
     - +104.0
     - +101.7
     - +721.8
     - +24.7
     - 0
     - 0
     - proved
   * - ``brk_bf``
     - 34,367
     - 8
     - 6,231
     - 53.8
     - +63.5
     - +57.9
     - +701.1
     - +26.2
     - 0
     - 0
     - proved
   * - ``brk_stft: brk_stft_rest``
     - 22,018
     - 5
     - 4,052
     - 39.7
     - +14.1
     - +52.6
     - +659.9
     - +20.4
     - 0
     - 0
     - proved
   * - ``brk_stft: brk_fft_sdf``
     - 41,595
     - 0
     - 5,785
     - 60.1
     - +196.6
     - +96.6
     - +925.7
     - +26.0
     - 0
     - 0
     - proved
   * - ``brk_feat``
     - 29,509
     - 8
     - 5,821
     - 53.8
     - +267.8
     - +97.5
     - +754.7
     - +23.3
     - 0
     - 0
     - proved
   * - ``brk_regs``
     - 8,381
     - 0
     - 959
     - 59.7
     - +493.0
     - +103.9
     - +678.4
     - +28.8
     - 0
     - 0
     - proved
