Bracken-RSP design
==================

This guide describes how the units of ``brk_rsp`` divide the work and what
passes between them. The specification (``doc/interface.rst``) fixes what is
seen at the ports and every number format. This page fixes the internal
hand-offs, which you need when you change a unit.

Data path
---------

::

   ADC --> brk_ingest --> brk_rfft --> brk_clutter --> channel vectors --+--> brk_bf --> rings --> brk_stft --> brk_feat --> brk_event --> m_axis_evt, irq
             |  descriptors and hop events                hop power --> brk_track --> track table --+        ^ centroids |              +--> m_axis_spec
   s_apb --> brk_regs: shadow and active sets to brk_ingest, status from every unit

All units run on ``clk`` with the synchronous reset ``rst_n``. No hand-off
has a ready signal. Every consumer is sized and scheduled so that it always
accepts, and ownership of each shared buffer is passed by the pulses below.
The ingest unit holds each chirp back until its channel vectors and
hop-power bank are free, and it holds its timeline while the beamformer's
sample queue could fill, so no later unit has to refuse data.

Hand-offs
---------

.. list-table::
   :header-rows: 1

   * - Signals
     - From, to
     - Contract
   * - ``rd_valid``, ``rd_data``, ``rd_first``, ``rd_frame``, ``rd_last``
     - ingest, rfft
     - One complex point a cycle, ``{im, re}`` of 16 bits each. Frame 0
       (lanes 0 and 1) on N consecutive cycles, then frame 1 (lanes 2 and 3)
       on the next N cycles. ``rd_first`` marks point 0 of each frame,
       ``rd_last`` the last point of frame 1.
   * - ``desc_valid``, ``desc_data``
     - ingest, clutter
     - One descriptor per resolved ramp slot, in slot order. A complete
       chirp's descriptor is sent when the chirp is admitted to read-out, a
       gap's when it is resolved and every earlier slot's descriptor has been
       sent. Field positions are ``DESC_*`` in ``brk_defs.vh``.
   * - ``hop_evt_*``
     - ingest, stft, feat, event
     - From registers. With ``hop_evt_start`` the pulse is the run start,
       in the cycle after ``run_start``, with hop 0 and the run-start set.
       Otherwise it is the hop-end event of hop ``hop_evt_hop`` in cycle
       T_end + 1, with the hop's own per-hop set. Consumers capture the set
       on the pulse.
   * - ``hop_end_*``
     - ingest, track
     - The hop-end event alone, from registers, in cycle T_end + 1: hop
       number, per-hop set and whether the hop has a complete slow-time
       sample. The tracker takes ``run_start`` and the active set
       (``start_cfg``) for the start.
   * - ``prof_*``
     - rfft, clutter
     - For each range bin, lane a then lane b on consecutive cycles, frame 0
       then frame 1, 2N cycles without a break. ``{im, re}`` of 24 bits each.
   * - ``chirp_done_valid``, ``chirp_done_desc``
     - clutter, bf
     - One pulse per descriptor, in order, one cycle after the chirp's last
       channel-vector write, or at the gap's turn.
   * - ``bf_cv_rd_*``, ``trk_cv_rd_*``, ``cv_rd_data``
     - bf and track, clutter
     - Channel-vector reads at address channel x B + bin, data two cycles
       after the request. The beamformer and the tracker never read in the
       same cycle.
   * - ``hp_rd_*``, ``hp_rd_data``, ``hp_done_*``
     - track, clutter
     - Hop-power reads, data two cycles after the request. ``hp_done`` pulses
       once per hop after the chirp-done of the hop's last slot.
   * - ``cv_release``, ``cv_release_tag``
     - track, ingest
     - The channel vectors of the slow-time sample named by the tag (hop
       number modulo 8, sample index) are free. Only the groups taken for
       that sample are freed. For the last sample of a hop with a tracker
       run the release follows the tracker's channel-vector reads.
   * - ``cv_hold``, ``cv_hold_hop``
     - track, ingest
     - The tracker's hold registers: it may still read the channel vectors
       of the hop named by ``cv_hold_hop`` (hop number modulo 8). Ingest adds
       the hop-end cycle itself. The hold in force is ``cv_hold`` or a
       hop-end event of a complete hop with tracking enabled
       (``hop_end_valid & hop_end_complete & hop_end_cfg[HC_TRACK_EN]``), and
       its hop is that of ingest's own hop-end register in that cycle and
       ``cv_hold_hop`` otherwise. Ingest admits no chirp of another hop while
       the hold is in force.
   * - ``hp_bank_busy``
     - track, ingest
     - Bank b still holds a hop the tracker has not read. Ingest admits no
       first chirp of a hop of parity b while it is set.
   * - ``bf_sample_start`` (``sample_started`` of ``brk_bf``)
     - bf, ingest
     - Pulses in the cycle the beamformer takes a slow-time sample from its
       queue. Ingest counts the samples it has resolved and the beamformer
       has not yet started.
   * - ``swap_req``, ``swap_ack``
     - bf, track
     - The beamformer holds ``swap_req`` when it is ready to start the first
       slow-time sample of a hop. ``swap_ack`` pulses when the tracker's
       result is ready, and the sample starts in the ack cycle.
   * - ``track_table``
     - track, bf and event
     - The table in place, from flops. It changes at the end of the ack cycle
       and at the end of the ``run_start`` cycle. The event unit takes the
       live flag and the lowest generation bit of each entry.
   * - ``sample_valid``, ``sample_last``, ``sample_gap``, ``sample_tag``
     - bf, track
     - A slow-time sample has been written to every ring. The tag names the
       sample as ``cv_release_tag`` does.
   * - ``ring_rd_*``, ``ring_rd_data``
     - stft, bf
     - Ring reads at slot x 128 + ring index, ``{gap, im, re}``, data two
       cycles after the request.
   * - ``hop_valid``, ``hop_hop``, ``hop_clip``, ``slot_info``
     - bf, stft
     - After the last slow-time sample of a hop: the hop number, the ORed
       clip flags and per slot the fields ``SI_*`` (live, manual, generation,
       range, span, angle, fill count).
   * - ``read_done``
     - stft, bf
     - Every ring has been read for the hop.
   * - ``col_bin_*``, ``col_done_valid``, ``col_info``
     - stft, feat
     - Each column bin as it is written, at its FFT index. ``col_done``
       follows the column's last bin with the fields ``CI_*``, including the
       column bank.
   * - ``col_rd_*``, ``col_rd_data``, ``col_release``
     - feat, stft
     - Column-buffer reads, data two cycles after the request.
       ``col_release`` frees the oldest bank.
   * - ``feat_valid``, ``feat_data``
     - feat, event
     - One feature set per slot per hop, in slot order, fields ``FT_*``.
   * - ``cen_valid``, ``cen_slot``, ``cen_gen``, ``cen_value``, ``cen_done``
     - feat, bf
     - The centroid of each valid column, then ``cen_done`` once the hop's
       last slot is done.
   * - ``decisions_done``, ``slot_held``
     - event, track
     - Every slot's decision of the hop is made, and the held flags after it.
       ``slot_held`` is the decode of the state registers alone (CANDIDATE,
       STILL_CHECK or ALARM). The tracker applies the renewal mask itself: a
       slot is held while ``slot_held`` is set, its entry is live and the
       lowest generation bit of the entry equals that bit one cycle earlier,
       which the tracker keeps in a register per slot, reset by ``rst_n`` and
       loaded every cycle.
   * - ``slot_state``, ``alarm_slots``
     - event, regs
     - The state and alarm flag of every slot with the renewal mask, so a
       slot that the table renews or leaves not live reads MONITOR from the
       cycle after the swap. The register file decodes the HELD bit of
       ``SLOT_STATE`` from this state.
   * - ``busy`` of every unit (``unit_busy``)
     - every unit, regs
     - One flag per unit, bit 0 ingest, then rfft, clutter, track, bf, stft,
       feat and event at bit 7. The register file ORs them into
       ``pipeline_busy``, and the top level holds no logic. The busy of
       ingest is high in every cycle of ``rd_valid``, so the range transform
       counts only chirps past their last point. In the cycle of a hop-end
       event of a complete hop with tracking enabled, the busy of ingest
       covers the tracker, whose own busy follows from its phase register in
       the next cycle.
   * - ``run_start``
     - regs, ingest, clutter, track, bf, feat, event
     - The start cycle, combinational in the register file. A start comes
       only while ``pipeline_busy`` is low and ``run`` was low. In a unit,
       only the registers whose new value must be visible in the cycle after
       the start load from ``run_start`` directly. These are the state that
       APB can read (the track table, the slot states, counts, alarm and held
       state of ``brk_event``) and the state of ``brk_ingest`` that its
       strobes need in that cycle. Every other register that the start clears
       or loads does so one cycle later, from a registered copy of
       ``run_start`` in its unit (reset by ``rst_n``). A unit that takes an
       input in the cycle after the start, such as the run-start pulse of
       ``hop_evt_*`` or the track table rebuilt in the start cycle, must not
       have that input's work undone by its delayed clear.

The widths of these buses are named in ``rtl/brk_widths.vh`` as ``BRK_*``
macros, because a port list comes before the includes of its module body.
Every unit includes that header ahead of its module, and the width
localparams of ``brk_defs.vh`` and ``brk_params.vh`` take their values from
it, so each width is written once. ``brk_rsp`` stops elaboration with the
module name ``brk_rsp_hand_off_width_does_not_match_its_fields`` if a
record width no longer ends at its last field.

Timing between units
--------------------

The units are laid out apart and timed together, and each sink layout spends
most of a cycle after its inputs. A path between registers of two units should
therefore cross a unit boundary through logic at most once, so the busy flags,
the channel-vector hold and the held flags leave their units from registers,
and each unit loads from ``run_start`` only the state that must change in the
start cycle. Four combinational paths from a unit input to a unit output
remain:

* ``run_start`` and the status read in ``brk_regs``, from the busy flags and
  the APB access phase, which the specification ties to the start cycle,
* ``cfg_load`` in ``brk_ingest``, from the strobe ports and registers,
* ``sample_started`` in ``brk_bf``, one AND-OR with ``swap_ack``,
* ``slot_state`` and ``alarm_slots`` in ``brk_event``, through the renewal
  test on the track table, which ``brk_regs`` registers for reads.

The piece of ``brk_track`` that holds its control also passes its inputs to
its detector and angle pieces and their read ports back out, through buffers
alone.
