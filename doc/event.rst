Event unit and record release
=============================

``brk_event`` turns the feature sets of each hop into decisions and event
records, and releases the records of hop h at a fixed count after its hop-end
event. This page describes the internal timing that you need when you change
the unit or its neighbours. The state table, the record layout and the release
time are given in the specification (Events, Output streams and Timing).

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``brk_event``
     - Pending hops, threshold compares, staged records, release engine,
       event pulses
   * - ``brk_event_state``
     - Event state and counter of every slot, their renewal at the swap, the
       next state of the deciding slot, ``slot_state``, ``slot_held`` and
       ``alarm_slots``
   * - ``brk_fifo``
     - Record FIFO of 64 beats

Pending hops
------------

Each hop-end event (``hop_evt_valid`` with ``hop_evt_start`` low) opens an
entry in a queue of two pending hops. The event comes from the registers of
the ingest unit in T_end + 1, and the entry is opened at the end of that
cycle. The entry holds the hop number, the event thresholds of the hop's own
per-hop set (``HC_*`` fields of ``hop_evt_cfg``) and a deadline counter
loaded with L_DEC - 5, which reaches zero in T_end + L_DEC - 3. A feature
set is matched to the entry whose hop number equals its ``FT_HOP`` field, so
every decision uses the thresholds of its own hop, whatever has been written
to the registers since.

Decisions
---------

A feature set passes three registered stages:

#. The pending entry is found.
#. The energy code and the swing are compared with the entry's thresholds.
   The timer limits are kept as CAND_TIMEOUT - 1 and STILL_HOPS - 1 with a
   flag for a zero limit, so that stage 3 needs a single 12-bit compare.
#. The slot's state and counter are read and written in the same cycle, and
   the record fields are staged.

The slot state lives in flops. Because the read and the write of a slot are
in one stage, feature sets may arrive on consecutive cycles.
``decisions_done`` pulses the cycle after the last slot of a hop is written,
so ``slot_held`` is already up to date when the tracker sees it.
``alarm_event`` and ``candidate_event`` pulse the cycle after a slot enters
ALARM or CANDIDATE.

Slot state at the swap
----------------------

``brk_event_state`` takes the live flag and the lowest generation bit of each
track-table entry from ``track_table`` and keeps a copy of the bit from the
cycle before. A swap advances a generation by one at most, so in cycle b + 1
after a swap in cycle b a slot is renewed when the two bits differ or when it
is not live. A renewed slot reads as MONITOR with a zero counter in that
cycle, and its flops clear at the end of it. A slot that is not live is
cleared in every cycle.

``slot_state`` and ``alarm_slots`` show the slot as renewed from cycle b + 1.
``slot_held`` is decoded from the state flops alone, so it still shows the
old state in cycle b + 1 and falls at its end. The tracker masks it with its
own table: a slot counts as held only while it is live and the lowest bit of
its generation equals that bit of the cycle before, which is the same test
as above. This keeps the table off the path from this unit into the
tracker's association.

The decision stage reads the state as the outputs show it and makes no
generation compare of its own. This relies on two rules that the bound
checker asserts in the event unit test and in every top-level test:

* every decision carries the generation and live flag of the table in place
  (``a_update_table``), because the swap of hop h comes after every decision
  of hop h - 1, and
* a table generation moves by at most one from one cycle to the next
  (``a_gen_step``).

The checker also asserts that a renewed slot reads as MONITOR with its
alarm bit clear and its held flag masked as the tracker masks it
(``a_renewed_monitor``), that ``slot_held`` matches the state flops and,
once masked, the state as read (``a_flags``), and that both pending-hop
entries are free and ``busy`` is low in the cycle of a run start
(``a_start_idle``).

A run start clears the slot state and counters at once, because a register
read in the cycle after the start must see them cleared. It does not touch
the entries, because a run starts only while ``STATUS.BUSY`` is low, and
``busy`` is high while an entry is pending. The valid flags of decision
stages 1 and 2 clear from a registered copy of ``run_start`` at the end of
the cycle after the start. The stages are empty at a start, since ``busy``
covers them, and in the cycle after it no feature set can match an entry,
because the ingest unit shows the start event (``hop_evt_start`` high) in
that cycle and an entry opens only at a hop end. The late clear is therefore
exact.

``slot_state`` and ``alarm_slots`` are combinational from the table entries,
so a path runs from the tracker's table flops through one compare and one
select in this unit into the register read select, which registers it.
``slot_held`` starts at the state flops. The unit's latest path in ``make
synth-unit UNIT=brk_event BUILD=large`` runs from the table entries through
the renewal test and the next-state logic of stage 3 into the staged
records, with a worst slack of +598.5 ps at 600 MHz.

Release
-------

The staged records of two hops are held in flops (163 bits per slot). When the
head entry's counter reaches zero and all of its decisions are made, the
release engine reads one beat a cycle. Each beat is registered once and then
written to the record FIFO, a ``brk_fifo`` of 64 beats that synthesis maps to
one register file macro with the head kept in flops.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - T_end + 1
     - Hop-end event on ``hop_evt_valid``, entry opened
   * - T_end + L_DEC - 3
     - Release starts, ``last_hop`` loads
   * - T_end + L_DEC - 2
     - First beat formed, ``hop_done_event`` and ``late_event`` pulse
   * - T_end + L_DEC - 1
     - First beat written to the FIFO, drop decision
   * - T_end + L_DEC
     - First beat shown on ``m_axis_evt`` if the FIFO was empty

A hop whose decisions are not complete when its counter reaches zero is marked
late and starts as soon as they are. Its records carry the late flag, and
``late_event`` pulses once for the hop.

A record is dropped when the FIFO count at the start of the cycle in which its
first beat would be written is above 60. The count is taken before the read
of that cycle. ``evt_drop`` pulses once for each dropped record. Because only
whole records enter the FIFO, ``tlast`` comes from a count of transferred beats.

Overload
--------

Below the minimum ramp spacing hop-end events can arrive faster than their
records leave. A hop-end event that finds both entries in use is not queued,
``evt_drop`` pulses once, and the feature sets of that hop are discarded
without changing any state. Such a hop has no records and no
``decisions_done`` pulse. Feature sets with a hop number that matches no
pending entry are discarded in the same way.

``busy`` is high while an entry is pending, a release is in progress or a
feature set is in the decision stages.

Verification
------------

``make test-event_small`` and ``make test-event_large`` drive feature sets,
hop-end events and track-table swaps directly and compare every record beat,
the release cycle of every hop whose FIFO was empty, late hops, two pending
hops, drops with a stalled sink and a run restart against a reference of the
state table in the testbench. At every swap a slot gets a new generation with
a probability of 4% and is left not live with 8%. The slot outputs are
compared in the cycle after each swap, four cycles later and after each hop's
decisions. ``slot_held`` is compared twice: masked as the tracker masks it
against the reference state, and bare against the state before the swap in
the cycle after a swap and against the reference state otherwise. Before each run start the test checks that both pending-hop
entries are free. The test fails if any row of the table, the hold case, a
generation change, a swap that renews or frees a held slot, a slot that is
not live or an invalid column is never reached. The bound checker
(``rtl/brk_event_checker.sv``) asserts that no slot enters ALARM without
CANDIDATE and then STILL_CHECK in the same generation, the stream holding
rules and that records enter the FIFO whole.
