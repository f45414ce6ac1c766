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
     - The tracker may still read the channel vectors of the hop named by
       ``cv_hold_hop`` (hop number modulo 8). Ingest admits no chirp of
       another hop while ``cv_hold`` is set.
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

The widths of these buses are named in ``rtl/brk_widths.vh`` as ``BRK_*``
macros, because a port list comes before the includes of its module body.
Every unit includes that header ahead of its module, and the width
localparams of ``brk_defs.vh`` and ``brk_params.vh`` take their values from
it, so each width is written once. ``brk_rsp`` stops elaboration with the
module name ``brk_rsp_hand_off_width_does_not_match_its_fields`` if a
record width no longer ends at its last field.
