`verilator_config
// The shared includes define constants that each module uses only in part
lint_off -rule UNUSEDPARAM -file "*rtl/brk_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*rtl/brk_params.vh" -match "*"
// RAM wrappers with BRK_MACROS: address, data and read lines are padded to whole macros
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_ram_1*.v" -match "*_wide'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_ram_1*.v" -match "*'data_pad'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_ram_1*.v" -match "*'line_out'*"

// The windowed sample lies in 16 bits by the ingest arithmetic, so the two
// upper bits of the rounded product are sign copies and are dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_ingest_readout.v" -match "*rounded_*"

// The scaled column sample lies in 16 bits, so the coarse shift keeps only
// the word, its guard byte and the sign copies just above them
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_stft_scale.v" -match "*'coarse'*"

// Each unit takes only its own fields of the per-hop set
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_stft.v" -match "*'hop_evt_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_feat.v" -match "*'hop_evt_cfg'*"
// The spread subtracts floor(c16^2 / 16), so the four low bits of the square are dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_feat.v" -match "*'square_reg'*"

// The tracker names the held hop by the low bits of the hop-end event's hop
// and needs only the parity of the hop-power done. The gap flags repeat what
// the hop-end event tells, and the bound checker compares them with it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_track.v" -match "*'hop_end_hop'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_track.v" -match "*'hp_done_hop'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_track.v" -match "*'hp_done_last_gap'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_track.v" -match "*'bf_sample_gap'*"
// The busy flags of the tracker's pieces feed only the bound checker, which
// asserts that they are high only in the working phases
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_track.v" -match "*'core_busy'*"
// Each adder stage passes the whole operands on and adds only its own chunk
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_track_add.v" -match "*'a_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_track_add.v" -match "*'b_*'*"
// Carry-outs that the value ranges keep at zero: |Re|, |Im| < 2^44 and D < 2^89
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_track_square.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_track_angle.v" -match "*'beam_*'*"
// SECOND D(a1) lies below 2^100, so the carry-out of its sum is zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_track_angle.v" -match "*'scaled_first'*"
// After the shift by sh every bin lies in 17 bits, so the upper bits of the
// shifter are zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_feat_moments.v" -match "*'shifted'*"
// The mantissa is the nine bits below the leading one, the low bits of the shift
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_feat_code.v" -match "*'normal'*"

// The twiddle's top piece keeps only the product bits below the full width,
// so the upper bits of its high-byte products are dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_fft_twiddle.v" -match "*_high_reg'*"

// The event unit takes only the live flag and the lowest generation bit of
// each track-table entry
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_event.v" -match "*'track_table'*"
