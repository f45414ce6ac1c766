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
     - 45 %, 30 % for ``brk_clutter``, 25 % for ``brk_stft_rest`` and 20 %
       for ``brk_rfft_rest``
     - These three hold many macros beside little logic, and the macro
       columns need the room. The router left violations on M4 at the pin
       edge of the fifth register file of ``brk_stft_rest``, 71 in the small
       build at 45 % and 66 in the large build at 30 %.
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
clock, with 40 ps of clock uncertainty. Every output also carries 34.7 fF for
setup, the wire that the joined timing puts on each net between layouts, so
each layout sizes the driver of every output for that wire.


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
those budgets. Each unit on such a path may spend 1,226 ps of the 1,626 ps,
because its budget counts only 400 ps for the other side, so every unit can
meet timing while the joined block fails. The RTL therefore keeps logic on at
most one side of most boundaries (``doc/design.rst``, Timing between units).
``run_start`` is the main exception: the busy flags of the units and the APB
select and enable reach it through one AND-OR of ``brk_regs``, and
``brk_track`` and ``brk_event`` load their APB-visible state from it in the
same cycle.

``make pnr-join BUILD=small`` times every path of the block on the routed
units. It synthesizes ``brk_rsp`` with the nine units kept as instances and
keeps only the top module of that netlist, which holds the glue of the top
(none at present). ``pnr/join_units.py`` puts the routed netlist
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

The layouts below were made on the RTL of commit ``ce6e285`` and the settings
of commit ``65a58cc``, by ``make pnr-unit`` for each unit and ``make
pnr-join`` for each build, several units at a time on a shared eight-core
machine. No single ``make pnr`` run of that tree was made. The rest piece of
``brk_stft`` was laid out again in both builds at 25 % with ``PNR_REDO``, its
other piece being kept. Slack is in ps. DRC is the router's count of
violations left. Every layout routes every net with no violation, meets setup
and hold at both corners against its port budgets, and is proved equal to its
RTL. Most of the cells that layout adds are hold buffers. ``make pnr-report``
fails, because the joined timing misses setup at the slow corner (Joined
timing below).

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
     - 18,844
     - 2
     - 3,588
     - 54.9
     - +300.8
     - +102.2
     - +593.0
     - +26.6
     - 0
     - 0
     - proved
   * - ``brk_rfft: brk_rfft_rest``
     - 3,264
     - 4
     - 1,482
     - 22.4
     - +219.7
     - +63.0
     - +739.1
     - +27.3
     - 0
     - 0
     - proved
   * - ``brk_rfft: brk_fft_sdf``
     - 45,321
     - 1
     - 6,552
     - 58.9
     - +202.7
     - +97.6
     - +932.7
     - +26.1
     - 0
     - 0
     - proved
   * - ``brk_clutter``
     - 20,522
     - 8
     - 6,834
     - 33.4
     - +439.8
     - +41.1
     - +881.0
     - +22.8
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_rest``
     - 5,757
     - 0
     - 609
     - 67.3
     - +176.3
     - +62.3
     - +732.8
     - +28.6
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_angle``
     - 69,410
     - 0
     - 8,768
     - 65.0
     - +11.4
     - +99.3
     - +662.6
     - +21.6
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_cfar``
     - 41,620
     - 0
     - 5,420
     - 59.8
     - +79.8
     - +93.0
     - +692.7
     - +23.0
     - 0
     - 0
     - proved
   * - ``brk_bf``
     - 18,499
     - 2
     - 2,805
     - 53.3
     - +328.0
     - +62.3
     - +646.9
     - +25.5
     - 0
     - 0
     - proved
   * - ``brk_stft: brk_stft_rest``
     - 18,910
     - 5
     - 3,709
     - 31.4
     - +5.8
     - +50.5
     - +652.1
     - +24.8
     - 0
     - 0
     - proved
   * - ``brk_stft: brk_fft_sdf``
     - 41,632
     - 0
     - 5,794
     - 60.1
     - +203.7
     - +95.4
     - +836.4
     - +25.7
     - 0
     - 0
     - proved
   * - ``brk_feat``
     - 23,056
     - 2
     - 3,359
     - 58.5
     - +242.9
     - +50.5
     - +614.9
     - +25.9
     - 0
     - 0
     - proved
   * - ``brk_event``
     - 12,348
     - 1
     - 1,776
     - 67.9
     - +281.0
     - +102.7
     - +570.8
     - +26.5
     - 0
     - 0
     - proved
   * - ``brk_regs``
     - 6,225
     - 0
     - 732
     - 61.7
     - +461.3
     - +68.8
     - +657.7
     - +28.7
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
     - 22,255
     - 4
     - 5,399
     - 53.7
     - +57.7
     - +98.8
     - +566.7
     - +23.4
     - 0
     - 0
     - proved
   * - ``brk_rfft: brk_rfft_rest``
     - 3,693
     - 8
     - 2,634
     - 21.4
     - +172.4
     - +62.8
     - +739.4
     - +10.9
     - 0
     - 0
     - proved
   * - ``brk_rfft: brk_fft_sdf``
     - 53,792
     - 3
     - 8,284
     - 57.3
     - +128.1
     - +77.6
     - +878.1
     - +24.5
     - 0
     - 0
     - proved
   * - ``brk_clutter``
     - 23,750
     - 26
     - 15,848
     - 31.8
     - +127.7
     - +51.2
     - +730.1
     - +13.8
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_rest``
     - 13,248
     - 0
     - 1,501
     - 66.1
     - +210.6
     - +60.3
     - +611.2
     - +27.5
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_angle_rest``
     - 56,440
     - 0
     - 7,024
     - 63.6
     - +24.0
     - +90.3
     - +662.1
     - +26.7
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_square``
     - 15,233
     - 0
     - 1,966
     - 69.2
     - +322.4
     - +95.4
     - +924.9
     - +27.3
     - 0
     - 0
     - proved
   * - ``brk_track: brk_track_cfar``
     - 42,144
     - 0
     - 5,451
     - 60.2
     - +53.4
     - +99.8
     - +695.8
     - +26.6
     - 0
     - 0
     - proved
   * - ``brk_bf``
     - 31,712
     - 8
     - 5,989
     - 52.6
     - +271.1
     - +56.6
     - +578.3
     - +26.6
     - 0
     - 0
     - proved
   * - ``brk_stft: brk_stft_rest``
     - 21,808
     - 5
     - 4,016
     - 32.8
     - +35.8
     - +64.6
     - +664.8
     - +23.4
     - 0
     - 0
     - proved
   * - ``brk_stft: brk_fft_sdf``
     - 41,760
     - 0
     - 5,800
     - 60.2
     - +199.6
     - +95.8
     - +927.4
     - +25.2
     - 0
     - 0
     - proved
   * - ``brk_feat``
     - 30,638
     - 8
     - 5,868
     - 55.6
     - +222.3
     - +47.4
     - +562.6
     - +22.7
     - 0
     - 0
     - proved
   * - ``brk_event``
     - 24,908
     - 1
     - 3,282
     - 64.9
     - +286.5
     - +102.8
     - +583.4
     - +24.5
     - 0
     - 0
     - proved
   * - ``brk_regs``
     - 7,918
     - 0
     - 926
     - 61.9
     - +361.8
     - +107.0
     - +631.6
     - +28.4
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
     - -251.0
     - +41.2
     - +566.6
     - +22.0
   * - Small
     - Crossing a unit boundary
     - -251.0
     - +67.8
     - +566.6
     - +33.4
   * - Small
     - All, pins alone on the nets between layouts
     - -62.9
     -
     - +574.2
     -
   * - Large
     - All
     - -398.7
     - +47.8
     - +537.9
     - +13.8
   * - Large
     - Crossing a unit boundary
     - -398.7
     - +130.7
     - +537.9
     - +44.2
   * - Large
     - All, pins alone on the nets between layouts
     - -215.4
     -
     - +564.8
     -

Hold is met at both corners and setup at the fast corner, but the joined
block misses setup at the slow corner in both builds
(``doc/known_issues.rst``). A timing of each joined netlist with the failing
classes of paths taken out one at a time (one-off, not part of the flow)
found these paths with negative slack:

.. list-table::
   :header-rows: 1

   * - Path
     - Small
     - Large
   * - Hop-power read data of ``brk_clutter``, through its bank mux, the rest
       of ``brk_track`` (buffers alone) and the threshold compare of
       ``brk_track_cfar``
     - -251.0
     - -398.7
   * - ``busy`` of ``brk_clutter`` (an OR of its stage flags), ``run_start``
       of ``brk_regs`` and the table rebuild of ``brk_track``
     - met
     - -316.8
   * - ``rst_n``, with its 400 ps budget at the port of ``brk_rsp``, through
       the reset buffers of the ``brk_track`` rest into ``brk_track_angle``
     - met
     - -188.7
   * - The same ``busy`` and ``run_start`` into the slot states of
       ``brk_event``
     - met
     - -92.7
   * - ``brk_track_cfar`` through the ``brk_track`` rest into the hop-power
       hold of ``brk_clutter``
     - met
     - -10.0

In the first path the clock of ``brk_clutter`` arrives 100 ps later than that
of ``brk_track_cfar``, the rest adds three buffers that its own hold budget
needs, and ``brk_track_cfar`` spends seven hold buffers and a 15-gate compare
chain after its input. The other paths run through ``run_start``, whose cycle
the specification fixes, or through the synchronous reset.
