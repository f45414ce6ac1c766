rtl/brk_bf_checker.sv
rtl/brk_clutter_checker.sv
rtl/brk_event_checker.sv
rtl/brk_feat_checker.sv
rtl/brk_fft_checker.sv
rtl/brk_fifo_checker.sv
rtl/brk_ingest_checker.sv
rtl/brk_regs_checker.sv
rtl/brk_rfft_checker.sv
rtl/brk_stft_checker.sv
rtl/brk_track_checker.sv
rtl/brk_rsp_checker.sv
