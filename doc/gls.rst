Bracken-RSP gate-level simulation
=================================

The synthesized netlist of each build runs one top-level test in the
simulator, with the ASAP7 cell models and the macro models in
``syn/models/``. Every register and every macro word starts unknown (X), and
no random start state is applied. A control register that reset leaves
unknown therefore shows up as X at the ports.


Running it
----------

Run ``make gls-small`` or ``make gls-large``. The target synthesizes the
build first when ``build/synth/<build>/brk_rsp.v`` is older than any RTL
source, the file list, the synthesis script or the constraints, and reuses it
otherwise. It then builds the case with the plant and the model, runs the
netlist and ends with ``PASS gls-<build>`` or ``FAIL gls-<build>``.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``GLS_CASE``
     - ``small_reset`` (small), ``large_pair_gap`` (large)
     - Scenario in ``dv/tests/cases/``
   * - ``SEED``
     - 1
     - Simulator seed (idle ADC lanes and random sink readiness)

The run folder is ``build/gls/<build>/``. It holds the netlist copy, the case
folder with its expected and actual files, and the simulation log
``sim.log``. You need ``FLOW_HOME`` set to the flow installation that holds
the ASAP7 platform, because the cell models are read from there. A missing
cell model, a netlist without the ``brk_rsp`` top or a run that does not end
with the testbench's PASS fails the target.


How the netlist is run
----------------------

The netlist's top module is renamed ``brk_rsp_gates`` in the copy. The shell
``dv/gls/brk_rsp_gls.sv`` takes the name ``brk_rsp`` and the build parameters
and instantiates the netlist, so ``tb_rsp`` and the bound port checker
``brk_rsp_sva`` attach to it unchanged. The cell models run without their
timing paths and checks, so the netlist simulates with zero delay. The unit
checkers of ``rtl/brk_checkers.f`` are left out, because the modules they
bind to are flattened away.

Synthesis removes the observation points (``obs_ring_*``, ``obs_cv_*``,
``obs_hp_*`` and ``chirp_done_*``). The shell drives them idle, in scopes
named like the bound checkers that carry them in the RTL, and the
target empties their expected files in its copy of the case, because the
testbench has no option to turn those scoreboards off. Only the port streams
are compared on the netlist.

.. list-table::
   :header-rows: 1

   * - Check
     - On the netlist
   * - Records, columns and final status against the model
     - Compared
   * - Decision latency of each hop's first record
     - Compared
   * - Port checker (reset quiet, ``a_known``, APB ready, stream holding,
       ``tlast`` placement)
     - Compared
   * - Ring samples, channel vectors, hop power, chirp descriptors and the
       chirp latency
     - Not compared (observation wires removed)

Known control outputs
~~~~~~~~~~~~~~~~~~~~~

``dv/gls/brk_rsp_known.sv`` samples ``s_apb_pready``, ``s_apb_pslverr``,
``m_axis_evt_tvalid``, ``m_axis_evt_tlast``, ``m_axis_spec_tvalid``,
``m_axis_spec_tlast`` and ``irq`` in the middle of every cycle with ``rst_n``
high. It starts with the first cycle after each release of reset, so the
mid-run reset of ``small_reset`` is covered as well. An X or Z on any of them
is an error. At the end it prints, for each output, the cycles in which it was
unknown and the power-on reset edge after which it became known. The target
fails unless the summary line reports every output known.


Results
-------

Both runs were made on commit ``ce6e285``, on the netlists that ``make
synth`` wrote at that commit (``doc/timing.rst``). The small netlist holds 4
``fakeram7_256x34``, 6 ``fakeram_256x64``, 14 ``fakeregfile_128x64`` and 1
``fakeregfile_64x64`` macros, and the large one 16, 14, 32 and 1. Run times
are for the simulation alone on a shared eight-core machine, and they vary
with its load.

.. list-table::
   :header-rows: 1

   * - Case
     - Netlist (cells, registers)
     - Compared on the ports
     - Result
     - Simulation time
     - Measured by
   * - ``small_reset``
     - 206,712 and 51,267
     - 2 records, 1 column, status, decision latency of 1 hop (2,432
       cycles)
     - PASS
     - 149 s
     - ``make gls-small``
   * - ``large_pair_gap``
     - 250,446 and 60,320
     - 24 records, 6 columns, status, decision latency of 3 hops (5,120
       cycles)
     - PASS
     - 286 s
     - ``make gls-large``

In both runs the seven control outputs were known from the first reset edge
on and never unknown in a cycle out of reset (114,384 cycles for
``small_reset`` across both of its resets and 293,802 for
``large_pair_gap``). The ``ID`` read in the first cycle after the mid-run
reset of ``small_reset`` returned the ID value on the netlist.
