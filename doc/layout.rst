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
piece. ``brk_track_angle`` has 48,725 cells in the large build, so its two
exact squares are laid out apart as one layout of ``brk_track_square`` (7,934
cells), which leaves 32,857 cells in ``brk_track_angle_rest``. These are the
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
those budgets. ``run_start`` is such a path. The APB select and enable and
``pipeline_busy``, the OR of the units' busy flags in ``brk_rsp``, reach it
through the start decode of ``brk_regs``, and every unit loads its start state
from it in the same cycle. Each unit on such a path may spend 1,226 ps of
the 1,626 ps, because its budget counts only 400 ps for the other side, so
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

The synthesis of the top is run again only when the RTL, the synthesis script
or the constraints change. It keeps the units that ``PNR_UNITS`` names, so
after a ``make pnr`` of some of the units you must delete
``build/synth/<build>-join`` before ``make pnr-join`` times all nine.
``build/pnr/join-<build>/join.rpt`` holds the figures, ``join_paths.rpt`` the
20 worst endpoints of all paths and of the crossing paths for each corner and
check, each with its worst path in full, and ``timing.log`` the log. A
crossing path is one through a top-level net that reaches a unit. ``make
pnr-report`` prints the worst slack of all paths and of the crossing paths,
and the setup slack once more with the pins alone on the nets between layouts,
which shows what the wire estimate costs. Only the first two rows decide
whether the check passes.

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

The layouts below were made by one run of ``make pnr BUILDS="small large"
PNR_JOBS=3 PNR_CORES=2`` on commit ``0161b08``, on a shared eight-core
machine. It took 55 minutes, counting the synthesis of each unit, its
layout, its equivalence check and the joined timing of both builds. Slack is
in ps. DRC is the router's count of violations left. Every layout routes
every net with no violation, meets setup and hold at both corners against its
port budgets, and is proved equal to its RTL. Most of the cells that layout
adds are hold buffers. The run ends in a failure of ``make pnr-report``,
because the joined timing misses setup at the slow corner (Joined timing
below).

Small build
~~~~~~~~~~~

``brk_track`` is laid out in three pieces, because its angle piece stays
under 40,000 cells after synthesis and needs no split of its own.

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
     - 18,763
     - 2
     - 3,582
     - 56.0
     - +51.9
     - +102.6
     - +467.7
     - +17.4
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
     - 5,700
     - 0
     - 603
     - 66.7
     - +158.4
     - +58.3
     - +569.0
     - +29.8
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_angle``
     - 69,213
     - 0
     - 8,749
     - 64.8
     - +22.4
     - +87.0
     - +663.3
     - +20.6
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_cfar``
     - 41,951
     - 0
     - 5,444
     - 60.1
     - +91.0
     - +90.6
     - +723.3
     - +25.5
     - 0
     - 0
     - proved
   * - ``brk_bf``
     - 19,037
     - 2
     - 2,862
     - 53.7
     - +365.8
     - +60.5
     - +632.1
     - +23.9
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
     - 12,300
     - 1
     - 1,775
     - 67.9
     - +378.3
     - +81.7
     - +617.5
     - +21.9
     - 0
     - 0
     - proved
   * - ``brk_regs``
     - 6,648
     - 0
     - 761
     - 60.6
     - +443.2
     - +79.8
     - +679.3
     - +28.9
     - 0
     - 0
     - proved

Large build
~~~~~~~~~~~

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
     - 22,714
     - 4
     - 5,414
     - 54.1
     - +61.5
     - +102.4
     - +470.4
     - +17.9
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
   * - ``brk_track: brk_track_rest``
     - 13,413
     - 0
     - 1,508
     - 66.5
     - +153.7
     - +58.5
     - +592.1
     - +28.6
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_angle_rest``
     - 55,971
     - 0
     - 6,979
     - 63.2
     - +20.8
     - +86.6
     - +666.0
     - +26.9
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
     - 42,218
     - 0
     - 5,494
     - 60.0
     - +92.9
     - +102.5
     - +711.2
     - +25.8
     - 0
     - 0
     - proved
   * - ``brk_bf``
     - 32,390
     - 8
     - 6,077
     - 52.7
     - +275.0
     - +81.8
     - +737.3
     - +23.1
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
   * - ``brk_event``
     - 25,007
     - 1
     - 3,292
     - 64.2
     - +324.8
     - +86.9
     - +592.2
     - +24.2
     - 0
     - 0
     - proved
   * - ``brk_regs``
     - 8,106
     - 0
     - 932
     - 61.2
     - +451.0
     - +91.9
     - +644.4
     - +29.1
     - 0
     - 0
     - proved

Joined timing
~~~~~~~~~~~~~

The routed units of each build in the tables above were timed together with
``make pnr-join``. Slack is in ps.

.. list-table::
   :header-rows: 1

   * - Build
     - Paths
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - Small
     - All
     - -850.2
     - +39.8
     - +483.2
     - +17.5
   * - Small
     - Crossing a unit boundary
     - -850.2
     - +109.3
     - +483.2
     - +39.0
   * - Small
     - All, pins alone on the nets between layouts
     - -322.4
     -
     - +605.0
     -
   * - Large
     - All
     - -1,172.6
     - +47.7
     - +338.5
     - +15.4
   * - Large
     - Crossing a unit boundary
     - -1,172.6
     - +130.2
     - +338.5
     - +46.1
   * - Large
     - All, pins alone on the nets between layouts
     - -538.3
     -
     - +592.5
     -

Hold is met at both corners and setup at the fast corner, but the joined
block misses setup at the slow corner in both builds
(``doc/known_issues.rst``). In both the worst path starts at a hop-event
register of ``brk_ingest``, which sets ``busy`` of ``brk_track`` in the same
cycle. From there it runs through ``pipeline_busy`` in the top and the start
decode of ``brk_regs`` to ``run_start``. It ends in a unit that loads its
start state from ``run_start`` in the same cycle, which is the parameter FIFO
of ``brk_clutter`` in the small build and the slot information of ``brk_bf``
in the large one. The path passes through four layouts, and hold buffers take
up much of its delay. The small build's path holds 37 of them, 29 in
``brk_clutter``, with 1,194 ps of the 2,551 ps from the launching clock pin to
the endpoint. The large build's path holds 33, 24 in ``brk_bf``, with 1,272 ps
of 2,883 ps. The next endpoints in ``join_paths.rpt`` are the
``hop_evt_cfg_reg`` bits of ``brk_ingest`` in the small build and further bits
of the slot information of ``brk_bf`` in the large one. A one-off timing of
the small build's joined netlist on the layouts of commit ``4d8b10d``, with
the paths through ``run_start`` and ``pipeline_busy`` taken out, still failed
on the hop event through the ``brk_track`` rest into ``brk_track_cfar`` and on
the status bits of ``s_apb_prdata``, so registering the start alone does not
close the block.
