// Bracken-RSP hand-off widths

`ifndef BRK_WIDTHS_VH
`define BRK_WIDTHS_VH

// Number formats
`define BRK_ADC_W 12
`define BRK_WIN_W 16
`define BRK_PROF_W 24
`define BRK_RING_W 24
`define BRK_POWER_W 56
`define BRK_BIN_POWER_W 32
`define BRK_HOP_W 32
`define BRK_STFT_LOG2 7
`define BRK_CV_TAG_W 7
`define BRK_ENERGY_W 16
`define BRK_SCALE_W 7
`define BRK_SWING_W 7
`define BRK_SLOT_FIELD_W 4
`define BRK_COL_BANK_W 2
`define BRK_EVT_DATA_W 64
`define BRK_SPEC_DATA_W 32

// Feature pass: column sums, moment shift and moments
`define BRK_COL_SUM_W 39
`define BRK_MOMENT_SHIFT_W 5
`define BRK_MOMENT_S0_W 18
`define BRK_MOMENT_S1_W 24
`define BRK_MOMENT_S2_W 30

// Record widths, checked against their last field in brk_rsp
`define BRK_DESC_W 52
`define BRK_CLUT_DESC_DEPTH 8
`define BRK_CHIRP_CFG_W 44
`define BRK_HOP_CFG_COMMON_W 212
`define BRK_SLOT_CFG_W 17
`define BRK_TT_W 26
`define BRK_SLOT_INFO_W 34
`define BRK_COL_INFO_W 84
`define BRK_FEAT_W 182
`define BRK_EV_STATE_W 3
`define BRK_EV_COUNT_W 12
`define BRK_NUM_ERR 12
`define BRK_ING_ERR_W 9

// Buses built from them
`define BRK_ADC_DATA_W (4 * `BRK_ADC_W)
`define BRK_RD_DATA_W (2 * `BRK_WIN_W)
`define BRK_PROF_DATA_W (2 * `BRK_PROF_W)
`define BRK_RING_DATA_W (2 * `BRK_RING_W + 1)
`define BRK_SPEC_WORD_W (2 * `BRK_SPEC_DATA_W)

// Buses of a build
`define BRK_HOP_CFG_W(slots) (`BRK_HOP_CFG_COMMON_W + `BRK_SLOT_CFG_W * (slots))
`define BRK_TABLE_W(slots) (`BRK_TT_W * (slots))
`define BRK_SLOT_INFO_BUS_W(slots) (`BRK_SLOT_INFO_W * (slots))
`define BRK_SLOT_STATES_W(slots) (`BRK_EV_STATE_W * (slots))
`define BRK_BIN_W(samples) ($clog2(samples) - 1)
`define BRK_CV_AW(tx, samples) ($clog2(4 * (tx)) + $clog2(samples) - 1)
`define BRK_RING_AW(slots) ($clog2(slots) + 7)

// Tracker and beamformer fields
`define BRK_RANGE_W 8
`define BRK_CENTRE_W (`BRK_RANGE_W + 1)
`define BRK_SPAN_W 4
`define BRK_ANGLE_W 4
`define BRK_GEN_W 8
`define BRK_SLOT_NUM_W 4
`define BRK_FILL_W 8
`define BRK_CENTROID_W 8
`define BRK_VELOCITY_W `BRK_STFT_LOG2
`define BRK_CLIP_W 4
`define BRK_COEF_W 16
`define BRK_BEAM_W 48
`define BRK_GUARD_W 4
`define BRK_TRAIN_W 4
`define BRK_CFAR_SCALE_W 8
`define BRK_PEAK_WIDTH_W 4
`define BRK_SECOND_W 4
`define BRK_GATE_RANGE_W 8
`define BRK_GATE_ANGLE_W 4
`define BRK_MAX_PEAKS 8
`define BRK_MAX_DETS (2 * `BRK_MAX_PEAKS)

// Tracker and beamformer buses
`define BRK_SAMPLE_DATA_W (2 * `BRK_RING_W)
`define BRK_COEF_DATA_W (2 * `BRK_COEF_W)
`define BRK_BEAM_POWER_W (2 * `BRK_BEAM_W)
`define BRK_PEAK_BINS_W (`BRK_MAX_PEAKS * `BRK_RANGE_W)
`define BRK_PEAK_ANGLES_W (`BRK_MAX_PEAKS * `BRK_ANGLE_W)
`define BRK_PEAK_POWERS_W (`BRK_MAX_PEAKS * `BRK_POWER_W)
`define BRK_DET_BINS_W (`BRK_MAX_DETS * `BRK_RANGE_W)
`define BRK_DET_ANGLES_W (`BRK_MAX_DETS * `BRK_ANGLE_W)
`define BRK_CH_W(tx) ($clog2(4 * (tx)))
`define BRK_SLOT_W(slots) ($clog2(slots))
`define BRK_SLOT_RANGES_W(slots) (`BRK_RANGE_W * (slots))
`define BRK_SLOT_CENTRES_W(slots) (`BRK_CENTRE_W * (slots))
`define BRK_SLOT_ANGLES_W(slots) (`BRK_ANGLE_W * (slots))
`define BRK_SLOT_GENS_W(slots) (`BRK_GEN_W * (slots))
`define BRK_SLOT_FILLS_W(slots) (`BRK_FILL_W * (slots))

`endif
