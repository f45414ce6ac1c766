// Bracken-RSP common definitions
//
// Included inside module bodies. Holds only build-independent constants:
// register offsets and fields, hand-off field positions and state codes.
// Build-dependent widths are in brk_params.vh. The hand-off widths come from
// brk_widths.vh, which the port lists use too.

`include "brk_widths.vh"

// Register offsets
localparam [11:0] REG_ID           = 12'h000;
localparam [11:0] REG_BUILD        = 12'h004;
localparam [11:0] REG_VERSION      = 12'h008;
localparam [11:0] REG_CTRL         = 12'h010;
localparam [11:0] REG_STATUS       = 12'h014;
localparam [11:0] REG_HOP          = 12'h018;
localparam [11:0] REG_LAST_HOP     = 12'h01C;
localparam [11:0] REG_IRQ_STATUS   = 12'h020;
localparam [11:0] REG_IRQ_ENABLE   = 12'h024;
localparam [11:0] REG_ERR_STATUS   = 12'h028;
localparam [11:0] REG_ALARM_SLOTS  = 12'h02C;
localparam [11:0] REG_ERR_COUNT0   = 12'h040;
localparam [11:0] REG_RAMP_SPACING = 12'h100;
localparam [11:0] REG_RAMP_TOL     = 12'h104;
localparam [11:0] REG_REANCHOR     = 12'h108;
localparam [11:0] REG_CLUTTER      = 12'h10C;
localparam [11:0] REG_TRACK        = 12'h110;
localparam [11:0] REG_CFAR         = 12'h114;
localparam [11:0] REG_GATE         = 12'h118;
localparam [11:0] REG_BAND         = 12'h11C;
localparam [11:0] REG_FLOOR        = 12'h120;
localparam [11:0] REG_MOTION       = 12'h124;
localparam [11:0] REG_STILL        = 12'h128;
localparam [11:0] REG_FALL         = 12'h12C;
localparam [11:0] REG_STILL_HOPS   = 12'h130;
localparam [11:0] REG_GAP_LIMIT    = 12'h134;
localparam [11:0] REG_DETECT       = 12'h138;
localparam [11:0] REG_SLOT_CFG0    = 12'h200;
localparam [11:0] REG_SLOT_STATE0  = 12'h300;

localparam [31:0] BRK_ID_VALUE      = 32'h4252_4B52;
localparam [31:0] BRK_VERSION_VALUE = 32'h0001_0000;

// Error classes: ERR_STATUS bit and counter index
localparam ERR_MISSING   = 0;
localparam ERR_EARLY     = 1;
localparam ERR_WRONG_TX  = 2;
localparam ERR_CUT_SHORT = 3;
localparam ERR_OVERRUN   = 4;
localparam ERR_STRAY     = 5;
localparam ERR_REANCHOR  = 6;
localparam ERR_PAIR_GAP  = 7;
localparam ERR_CLIP      = 8;
localparam ERR_LATE      = 9;
localparam ERR_EVT_DROP  = 10;
localparam ERR_SPEC_DROP = 11;
localparam NUM_ERR       = `BRK_NUM_ERR;
localparam ING_ERR_W     = `BRK_ING_ERR_W;

// Interrupt status bits
localparam IRQ_HOP_DONE  = 0;
localparam IRQ_ALARM     = 1;
localparam IRQ_CANDIDATE = 2;
localparam IRQ_ERROR     = 3;
localparam NUM_IRQ       = 4;

// Event states
localparam [2:0] EV_MONITOR   = 3'd0;
localparam [2:0] EV_MOTION    = 3'd1;
localparam [2:0] EV_CANDIDATE = 3'd2;
localparam [2:0] EV_STILL     = 3'd3;
localparam [2:0] EV_ALARM     = 3'd4;

// Gap causes carried in the descriptor
localparam [2:0] GAP_NONE      = 3'd0;
localparam [2:0] GAP_MISSING   = 3'd1;
localparam [2:0] GAP_WRONG_TX  = 3'd2;
localparam [2:0] GAP_CUT_SHORT = 3'd3;
localparam [2:0] GAP_OVERRUN   = 3'd4;
localparam [2:0] GAP_REANCHOR  = 3'd5;

// Chirp descriptor
localparam DESC_HOP_LSB     = 0;
localparam DESC_SAMPLE_LSB  = 32;
localparam DESC_TX          = 36;
localparam DESC_GAP         = 37;
localparam DESC_CAUSE_LSB   = 38;
localparam DESC_CLIP_LSB    = 41;
localparam DESC_ALPHA_LSB   = 45;
localparam DESC_FIRST       = 49;
localparam DESC_LAST        = 50;
localparam DESC_SAMPLE_GAP  = 51;
localparam DESC_W           = `BRK_DESC_W;

// Per-chirp configuration (timeline and clutter)
localparam CC_SPACING_LSB   = 0;
localparam CC_SPACING_W     = 20;
localparam CC_TOL_LSB       = 20;
localparam CC_TOL_W         = 16;
localparam CC_REANCHOR_LSB  = 36;
localparam CC_ALPHA_LSB     = 40;
localparam CHIRP_CFG_W      = `BRK_CHIRP_CFG_W;

// Per-hop configuration, common part
localparam HC_TRACK_EN      = 0;
localparam HC_MAX_DET_LSB   = 1;
localparam HC_GUARD_LSB     = 5;
localparam HC_TRAIN_LSB     = 9;
localparam HC_SCALE_LSB     = 13;
localparam HC_GATE_R_LSB    = 21;
localparam HC_GATE_A_LSB    = 29;
localparam HC_BIRTH_LSB     = 33;
localparam HC_DEATH_LSB     = 37;
localparam HC_SPAN_LSB      = 41;
localparam HC_B0_LO_LSB     = 45;
localparam HC_B0_HI_LSB     = 53;
localparam HC_B1_LO_LSB     = 61;
localparam HC_B1_HI_LSB     = 69;
localparam HC_FLOOR_LSB     = 77;
localparam HC_MOT_ON_LSB    = 93;
localparam HC_MOT_OFF_LSB   = 109;
localparam HC_STILL_IN_LSB  = 125;
localparam HC_STILL_OUT_LSB = 141;
localparam HC_SWING_LSB     = 157;
localparam HC_CAND_TO_LSB   = 164;
localparam HC_STILL_N_LSB   = 176;
localparam HC_GAP_LIM_LSB   = 188;
localparam HC_MIN_RANGE_LSB = 196;
localparam HC_PEAK_LSB      = 204;
localparam HC_SECOND_LSB    = 208;
localparam HC_SLOT_LSB      = `BRK_HOP_CFG_COMMON_W;

// Per-slot manual configuration inside the per-hop set
localparam SC_MANUAL        = 0;
localparam SC_RANGE_LSB     = 1;
localparam SC_SPAN_LSB      = 9;
localparam SC_ANGLE_LSB     = 13;
localparam SLOT_CFG_W       = `BRK_SLOT_CFG_W;

// Track table entry
localparam TT_LIVE          = 0;
localparam TT_MANUAL        = 1;
localparam TT_GEN_LSB       = 2;
localparam TT_RANGE_LSB     = 10;
localparam TT_SPAN_LSB      = 18;
localparam TT_ANGLE_LSB     = 22;
localparam TT_W             = `BRK_TT_W;

// Slot information from the beamformer at a hop's end
localparam SI_LIVE          = 0;
localparam SI_MANUAL        = 1;
localparam SI_GEN_LSB       = 2;
localparam SI_RANGE_LSB     = 10;
localparam SI_SPAN_LSB      = 18;
localparam SI_ANGLE_LSB     = 22;
localparam SI_FILL_LSB      = 26;
localparam SLOT_INFO_W      = `BRK_SLOT_INFO_W;

// Column information from the STFT
localparam CI_HOP_LSB       = 0;
localparam CI_SLOT_LSB      = 32;
localparam CI_GEN_LSB       = 36;
localparam CI_LIVE          = 44;
localparam CI_MANUAL        = 45;
localparam CI_VALID         = 46;
localparam CI_SCALE_LSB     = 47;
localparam CI_GAPS_LSB      = 54;
localparam CI_RANGE_LSB     = 62;
localparam CI_ANGLE_LSB     = 70;
localparam CI_SPAN_LSB      = 74;
localparam CI_CLIP_LSB      = 78;
localparam CI_BANK_LSB      = 82;
localparam COL_INFO_W       = `BRK_COL_INFO_W;

// Feature set from brk_feat to brk_event
localparam FT_HOP_LSB       = 0;
localparam FT_SLOT_LSB      = 32;
localparam FT_GEN_LSB       = 36;
localparam FT_LIVE          = 44;
localparam FT_MANUAL        = 45;
localparam FT_VALID         = 46;
localparam FT_FLOOR         = 47;
localparam FT_SCALE_LSB     = 48;
localparam FT_GAPS_LSB      = 55;
localparam FT_RANGE_LSB     = 63;
localparam FT_ANGLE_LSB     = 71;
localparam FT_SPAN_LSB      = 75;
localparam FT_CLIP_LSB      = 79;
localparam FT_ETOT_LSB      = 83;
localparam FT_EB0_LSB       = 99;
localparam FT_EB1_LSB       = 115;
localparam FT_CENT_LSB      = 131;
localparam FT_SPREAD_LSB    = 143;
localparam FT_ENV10_LSB     = 159;
localparam FT_ENV90_LSB     = 167;
localparam FT_SWING_LSB     = 175;
localparam FEAT_W           = `BRK_FEAT_W;

// Stream formats
localparam EVT_BEATS        = 4;
localparam SPEC_BEATS       = 130;
localparam SPEC_HEADER      = 2;
localparam EVT_DATA_W       = `BRK_EVT_DATA_W;
localparam SPEC_DATA_W      = `BRK_SPEC_DATA_W;

// Number formats
localparam ADC_W            = `BRK_ADC_W;
localparam WIN_W            = `BRK_WIN_W;
localparam PROF_W           = `BRK_PROF_W;
localparam RING_W           = `BRK_RING_W;
localparam POWER_W          = `BRK_POWER_W;
localparam BIN_POWER_W      = `BRK_BIN_POWER_W;
localparam COEF_W           = 16;
localparam ENERGY_W         = `BRK_ENERGY_W;
localparam SCALE_W          = `BRK_SCALE_W;
localparam GEN_W            = `BRK_GEN_W;
localparam HOP_W            = `BRK_HOP_W;
localparam CV_TAG_W         = `BRK_CV_TAG_W;
localparam STFT_N           = 128;
localparam STFT_LOG2        = `BRK_STFT_LOG2;
localparam SAMPLES_PER_HOP  = 16;
