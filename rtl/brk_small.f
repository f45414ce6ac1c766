+incdir+rtl
-GNUM_TX=1
-GSAMPLES_PER_RAMP=256
-GNUM_SLOTS=2
rtl/brk_ram_1p.v
rtl/brk_ram_1r1w.v
rtl/brk_rom_window.v
rtl/brk_rom_hann.v
rtl/brk_rom_twiddle.v
rtl/brk_rom_steer.v
rtl/brk_rom_corr.v
rtl/brk_fifo.v
rtl/brk_divider.v
rtl/brk_regs.v
rtl/brk_ingest_hop_incr.v
rtl/brk_ingest_timeline.v
rtl/brk_ingest_acq.v
rtl/brk_ingest_desc.v
rtl/brk_ingest_readout.v
rtl/brk_ingest.v
rtl/brk_fft_tag.v
rtl/brk_fft_bf.v
rtl/brk_fft_twiddle.v
rtl/brk_fft_sdf.v
rtl/brk_rfft.v
rtl/brk_clutter_power.v
rtl/brk_clutter_store.v
rtl/brk_clutter.v
rtl/brk_track_add.v
rtl/brk_track_square.v
rtl/brk_track_cfar.v
rtl/brk_track_angle.v
rtl/brk_track_assoc.v
rtl/brk_track.v
rtl/brk_bf_queue.v
rtl/brk_bf_coef.v
rtl/brk_bf_mac.v
rtl/brk_bf_state.v
rtl/brk_bf.v
rtl/brk_stft_product.v
rtl/brk_stft_peak.v
rtl/brk_stft_scale.v
rtl/brk_stft_energy.v
rtl/brk_stft_power.v
rtl/brk_stft.v
rtl/brk_feat_code.v
rtl/brk_feat_moments.v
rtl/brk_feat_history.v
rtl/brk_feat_stream.v
rtl/brk_feat.v
rtl/brk_event_state.v
rtl/brk_event.v
rtl/brk_rsp.v
