Register file and memories
==========================

``brk_regs`` is the APB4 slave of the block. The register map, the reset
values and the field limits are those of the specification (Registers, Run
control, Status and errors). The C header ``sw/brk_rsp_regs.h`` gives every
offset, field mask, reset value, state code, error bit and stream field
position. This page covers the points that the specification leaves to the
design.

APB timing
----------

``s_apb_pready`` is ``rst_n``, so every transfer completes without wait
states outside reset. The read data and the decode of an unmapped address are
registered in the setup phase, so a read returns the register as it stood in
the setup cycle. A write takes effect at the end of its access phase.
``s_apb_pslverr`` is high only in the access phase of a transfer to an
unmapped address, or of a transfer whose setup phase the block did not see.

A flag register records that the cycle before was a setup phase outside
reset. An access phase without it, which can only be one held through a
reset, raises ``s_apb_pslverr`` and masks the write enable of every register.
The setup-phase registers (read data, unmapped decode and the decoded
``CTRL.ENABLE`` writes) are cleared by the reset, so the read data is already
0 and a held write to ``CTRL`` neither starts nor stops the run. The flag gates neither ``run_start`` nor the
read data, so it adds nothing to the run-start path. After a reset with an
access outstanding, software sees the error and must repeat the access.

Byte strobes are merged with the current value before the field limits are
applied, so a partial write of a clamped field is clamped as a whole.

The reset values of the ``DETECT`` fields are the localparams
``DETECT_MIN_RANGE_RESET``, ``DETECT_PEAK_RESET`` and ``DETECT_SECOND_RESET``
of ``brk_regs``, so a tuned value changes one line. The C header's
``BRK_DETECT_RESET`` and the specification must change with them.

Run control
-----------

``brk_regs`` takes the busy flags of the eight units as the vector
``unit_busy`` (bit 0 ingest, then rfft, clutter, track, bf, stft, feat and
event at bit 7) and forms ``pipeline_busy``, their OR, itself, so the top
level holds no logic.

The run starts in the first cycle with ``CTRL.ENABLE`` set, no run,
``pipeline_busy`` low and no write of 0 to ``CTRL.ENABLE`` completing. That
cycle is the start cycle, in which ``run_start`` pulses and every unit starts.
``run`` rises in the cycle after the start cycle. A write of 1 with its access
phase in cycle w therefore starts an idle block in w + 1, and a start that
waits for ``BUSY`` starts in the cycle in which ``pipeline_busy`` falls.
Nothing predicts that fall, so ``run_start`` is formed from ``pipeline_busy``
and the APB write of the same cycle rather than from a register. A write of 0
to ``CTRL.ENABLE`` whose access phase is the start cycle gates ``run_start``
off, so the start is cancelled and nothing in the block starts. Writing 0
clears ``run`` in the cycle after the access phase.

To keep that path short, a write of 1 and a write of 0 to ``CTRL.ENABLE``
(address, direction, ``s_apb_pstrb[0]`` and ``s_apb_pwdata[0]``) are decoded
in the setup phase and registered. ``run_start`` is then one AND-OR of
``CTRL.ENABLE``, ``run``, the registered write of 0, ``s_apb_psel``,
``s_apb_penable`` and the OR of ``unit_busy``. This relies on the APB4 rule
that the requester holds the address and direction of every transfer, and the
data and strobes of a write, from the setup phase through the access phase.
The checker of ``brk_regs`` asserts the rule (``a_transfer_held`` and
``a_write_held``), and the proof assumes it.

A ``STATUS`` read returns BUSY as ``pipeline_busy`` stood in its setup cycle.
RUNNING and START_PENDING are added to the registered read data in the access
phase, from ``run``, ``CTRL.ENABLE`` and ``pipeline_busy`` of that cycle, so
these two bits of ``s_apb_prdata`` come from logic rather than a register. A
read whose access phase is the start cycle therefore returns RUNNING, and no
read returns START_PENDING without BUSY. The next read, with its setup phase in
the cycle after the start cycle, already sees the rebuilt track table.
``CTRL.ENABLE`` is sampled with the STATUS decode in the setup phase. No write
completes in a setup phase, so that copy equals ``CTRL.ENABLE`` in the access
phase, and only ``run`` and ``pipeline_busy`` are read there.

The HELD bit of ``SLOT_STATE`` is decoded from the slot's state in
``slot_event_state`` (CANDIDATE, STILL_CHECK or ALARM). That state carries the
renewal mask of ``brk_event``, so a slot renewed by a swap reads MONITOR with
HELD 0 from the cycle after the swap.

Shadow and active sets
----------------------

The shadow set is held in the packed layouts of ``chirp_cfg`` (``CC_*``
fields) and ``hop_cfg`` (``HC_*`` and ``SC_*`` fields), and the active set is
a second copy of the same registers. The active set loads at the end of every
cycle in which ``cfg_load`` is high, from the shadow as it stood before a
write completing in that cycle. A unit that samples ``chirp_cfg`` or
``hop_cfg`` in the load cycle therefore sees the set in force before the load,
and the new set is visible from the next cycle. While a start is requested and
the run is stopped, the active set loads in every cycle from the shadow
including that cycle's write, so in the start cycle it equals the shadow as it
stands there and is in place for the units that capture it. The start cycle
itself does not load, so a write completing there joins the next load. After a
stop only ``brk_ingest`` reads the active set, and only up to the cycle after
the stop, and ``CTRL.ENABLE`` cannot be written again before the cycle after
that, so the loads while a start waits never change a set that the draining
work uses.

Interrupt and errors
--------------------

``err_event`` bit e is a one-cycle pulse of error class e. The sticky bit, the
counter and ``IRQ_STATUS.ERROR`` follow the set-wins rule of the
specification. ``irq`` is a register of the OR of ``IRQ_STATUS & IRQ_ENABLE``,
gated low during reset.

RAM mapping
-----------

``brk_ram_1p`` and ``brk_ram_1r1w`` keep their behavioural arrays unless
``BRK_MACROS`` is defined, as it is for synthesis. With it, an array of 4,096
bits or more is tiled from ASAP7 macros, and a smaller one stays in flops. The
wrapper picks the macro whose tiling takes the least area including a 2 um
placement halo, selects the row with the registered upper address bits after
the macro and registers the result, so read data is valid exactly two cycles
after the request in both forms.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macros
   * - ``brk_ram_1p``
     - ``fakeram_256x64``, ``fakeram7_256x32``, ``fakeram7_128x64``,
       ``fakeram7_2048x39``, ``fakeram_32x46``
   * - ``brk_ram_1r1w``
     - ``fakeregfile_128x64``, ``fakeregfile_64x64``, ``fakeregfile_32x46``

Unused macro bits are written with zero and the write mask of the register
files is tied high. Simulation models of these macros are in ``syn/models``
(``syn/models/macros.f``). The register file model returns unknown data when a
word is read and written in one cycle, which the wrappers' users must avoid.

``brk_fifo`` keeps less than 4,096 bits in flops. A FIFO of 4,096 bits or
more stores its words in ``brk_ram_1r1w`` and keeps the head in a queue of four
words in flops. A word written while the RAM is empty and the queue has room
goes straight into the queue, and while the RAM holds words it keeps at least
three of them queued, which covers the two reads in flight. Both forms
therefore behave alike at their ports: ``empty`` is low exactly when ``count``
is above zero, ``rd_data`` shows the head in the cycle after its write, and
one read a cycle is sustained. The record FIFO of ``brk_event`` (64 x 64
bits) is mapped to one ``fakeregfile_64x64`` in this way.

``make test-mem`` and ``make test-mem_macros`` check both wrappers and the
FIFO at the array sizes of both builds, behavioural and macro-mapped, and a
FIFO of 16 words in its flop form. The FIFOs go through fill and drain phases,
in which every FIFO but the one of 2,048 words runs full, and ``count``,
``empty`` and ``full`` are compared with a queue model in every cycle.
