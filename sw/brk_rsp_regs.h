/* Bracken-RSP register map */

#ifndef BRK_RSP_REGS_H
#define BRK_RSP_REGS_H

/* Builds */
#define BRK_LARGE_NUM_TX            2u
#define BRK_LARGE_SAMPLES_PER_RAMP  512u
#define BRK_LARGE_NUM_SLOTS         8u
#define BRK_SMALL_NUM_TX            1u
#define BRK_SMALL_SAMPLES_PER_RAMP  256u
#define BRK_SMALL_NUM_SLOTS         2u
#define BRK_MAX_SLOTS               8u

/* Register offsets */
#define BRK_REG_ID                  0x000u
#define BRK_REG_BUILD               0x004u
#define BRK_REG_VERSION             0x008u
#define BRK_REG_CTRL                0x010u
#define BRK_REG_STATUS              0x014u
#define BRK_REG_HOP                 0x018u
#define BRK_REG_LAST_HOP            0x01Cu
#define BRK_REG_IRQ_STATUS          0x020u
#define BRK_REG_IRQ_ENABLE          0x024u
#define BRK_REG_ERR_STATUS          0x028u
#define BRK_REG_ALARM_SLOTS         0x02Cu
#define BRK_REG_ERR_COUNT(e)        (0x040u + 4u * (e))
#define BRK_REG_RAMP_SPACING        0x100u
#define BRK_REG_RAMP_TOL            0x104u
#define BRK_REG_REANCHOR            0x108u
#define BRK_REG_CLUTTER             0x10Cu
#define BRK_REG_TRACK               0x110u
#define BRK_REG_CFAR                0x114u
#define BRK_REG_GATE                0x118u
#define BRK_REG_BAND                0x11Cu
#define BRK_REG_FLOOR               0x120u
#define BRK_REG_MOTION              0x124u
#define BRK_REG_STILL               0x128u
#define BRK_REG_FALL                0x12Cu
#define BRK_REG_STILL_HOPS          0x130u
#define BRK_REG_GAP_LIMIT           0x134u
#define BRK_REG_DETECT              0x138u
#define BRK_REG_SLOT_CFG(s)         (0x200u + 4u * (s))
#define BRK_REG_SLOT_STATE(s)       (0x300u + 4u * (s))

/* Reset values */
#define BRK_ID_VALUE                0x42524B52u
#define BRK_VERSION_VALUE           0x00010000u
#define BRK_CTRL_RESET              0x00000000u
#define BRK_STATUS_RESET            0x00000000u
#define BRK_HOP_RESET               0x00000000u
#define BRK_LAST_HOP_RESET          0x00000000u
#define BRK_IRQ_STATUS_RESET        0x00000000u
#define BRK_IRQ_ENABLE_RESET        0x00000000u
#define BRK_ERR_STATUS_RESET        0x00000000u
#define BRK_ALARM_SLOTS_RESET       0x00000000u
#define BRK_ERR_COUNT_RESET         0x00000000u
#define BRK_RAMP_SPACING_RESET_LARGE 60000u
#define BRK_RAMP_SPACING_RESET_SMALL 120000u
#define BRK_RAMP_TOL_RESET          64u
#define BRK_REANCHOR_RESET          3u
#define BRK_CLUTTER_RESET           5u
#define BRK_TRACK_RESET             0x00088340u
#define BRK_CFAR_RESET              0x00006082u
#define BRK_GATE_RESET              0x0000010Cu
#define BRK_BAND_RESET              0xF0C008F8u
#define BRK_FLOOR_RESET             0x00007000u
#define BRK_MOTION_RESET            0x6E007000u
#define BRK_STILL_RESET             0x70006C00u
#define BRK_FALL_RESET              0x0096000Fu
#define BRK_STILL_HOPS_RESET        3125u
#define BRK_GAP_LIMIT_RESET         16u
#define BRK_DETECT_RESET            0x00004304u
#define BRK_SLOT_CFG_RESET          0x00040000u
#define BRK_SLOT_STATE_RESET        0x00000000u

/* BUILD */
#define BRK_BUILD_NUM_TX_SHIFT      0
#define BRK_BUILD_NUM_TX_MASK       0x000000FFu
#define BRK_BUILD_NUM_SLOTS_SHIFT   8
#define BRK_BUILD_NUM_SLOTS_MASK    0x0000FF00u
#define BRK_BUILD_SAMPLES_SHIFT     16
#define BRK_BUILD_SAMPLES_MASK      0xFFFF0000u
#define BRK_BUILD_VALUE(tx, n, s)   (((n) << 16) | ((s) << 8) | (tx))

/* CTRL */
#define BRK_CTRL_ENABLE             0x00000001u

/* STATUS */
#define BRK_STATUS_RUNNING          0x00000001u
#define BRK_STATUS_BUSY             0x00000002u
#define BRK_STATUS_ANCHORED         0x00000004u
#define BRK_STATUS_START_PENDING    0x00000008u

/* IRQ_STATUS and IRQ_ENABLE */
#define BRK_IRQ_HOP_DONE            0x00000001u
#define BRK_IRQ_ALARM               0x00000002u
#define BRK_IRQ_CANDIDATE           0x00000004u
#define BRK_IRQ_ERROR               0x00000008u
#define BRK_IRQ_MASK                0x0000000Fu

/* ERR_STATUS bits, also the ERR_COUNT index */
#define BRK_ERR_MISSING             0
#define BRK_ERR_EARLY               1
#define BRK_ERR_WRONG_TX            2
#define BRK_ERR_CUT_SHORT           3
#define BRK_ERR_OVERRUN             4
#define BRK_ERR_STRAY               5
#define BRK_ERR_REANCHOR            6
#define BRK_ERR_PAIR_GAP            7
#define BRK_ERR_CLIP                8
#define BRK_ERR_LATE                9
#define BRK_ERR_EVT_DROP            10
#define BRK_ERR_SPEC_DROP           11
#define BRK_NUM_ERR                 12
#define BRK_ERR_STATUS_MASK         0x00000FFFu
#define BRK_ERR_COUNT_MASK          0x0000FFFFu

/* RAMP_SPACING, RAMP_TOL, REANCHOR, CLUTTER */
#define BRK_RAMP_SPACING_MASK       0x000FFFFFu
#define BRK_RAMP_TOL_MASK           0x0000FFFFu
#define BRK_REANCHOR_MASK           0x0000000Fu
#define BRK_REANCHOR_MIN            2u
#define BRK_REANCHOR_MAX            15u
#define BRK_CLUTTER_MASK            0x0000000Fu
#define BRK_CLUTTER_MIN             4u
#define BRK_CLUTTER_MAX             10u

/* TRACK */
#define BRK_TRACK_EN                0x00000001u
#define BRK_TRACK_MAX_DET_SHIFT     4
#define BRK_TRACK_MAX_DET_MASK      0x000000F0u
#define BRK_TRACK_MAX_DET_MIN       1u
#define BRK_TRACK_MAX_DET_MAX       8u
#define BRK_TRACK_BIRTH_SHIFT       8
#define BRK_TRACK_BIRTH_MASK        0x00000F00u
#define BRK_TRACK_BIRTH_MIN         1u
#define BRK_TRACK_BIRTH_MAX         15u
#define BRK_TRACK_DEATH_SHIFT       12
#define BRK_TRACK_DEATH_MASK        0x0000F000u
#define BRK_TRACK_DEATH_MIN         1u
#define BRK_TRACK_DEATH_MAX         15u
#define BRK_TRACK_SPAN_SHIFT        16
#define BRK_TRACK_SPAN_MASK         0x000F0000u
#define BRK_TRACK_SPAN_MIN          1u
#define BRK_TRACK_SPAN_MAX          8u

/* CFAR */
#define BRK_CFAR_GUARD_SHIFT        0
#define BRK_CFAR_GUARD_MASK         0x0000000Fu
#define BRK_CFAR_GUARD_MIN          0u
#define BRK_CFAR_GUARD_MAX          7u
#define BRK_CFAR_TRAIN_SHIFT        4
#define BRK_CFAR_TRAIN_MASK         0x000000F0u
#define BRK_CFAR_TRAIN_MIN          1u
#define BRK_CFAR_TRAIN_MAX          15u
#define BRK_CFAR_SCALE_SHIFT        8
#define BRK_CFAR_SCALE_MASK         0x0000FF00u

/* GATE */
#define BRK_GATE_RANGE_SHIFT        0
#define BRK_GATE_RANGE_MASK         0x000000FFu
#define BRK_GATE_ANGLE_SHIFT        8
#define BRK_GATE_ANGLE_MASK         0x00000F00u

/* BAND, signed velocity bins */
#define BRK_BAND_B0_LO_SHIFT        0
#define BRK_BAND_B0_HI_SHIFT        8
#define BRK_BAND_B1_LO_SHIFT        16
#define BRK_BAND_B1_HI_SHIFT        24
#define BRK_BAND_EDGE_MASK          0x000000FFu

/* FLOOR, MOTION, STILL, energy codes */
#define BRK_FLOOR_MASK              0x0000FFFFu
#define BRK_MOTION_ON_SHIFT         0
#define BRK_MOTION_ON_MASK          0x0000FFFFu
#define BRK_MOTION_OFF_SHIFT        16
#define BRK_MOTION_OFF_MASK         0xFFFF0000u
#define BRK_STILL_ENTER_SHIFT       0
#define BRK_STILL_ENTER_MASK        0x0000FFFFu
#define BRK_STILL_EXIT_SHIFT        16
#define BRK_STILL_EXIT_MASK         0xFFFF0000u

/* FALL, STILL_HOPS, GAP_LIMIT */
#define BRK_FALL_SWING_SHIFT        0
#define BRK_FALL_SWING_MASK         0x0000007Fu
#define BRK_FALL_CAND_TIMEOUT_SHIFT 16
#define BRK_FALL_CAND_TIMEOUT_MASK  0x0FFF0000u
#define BRK_STILL_HOPS_MASK         0x00000FFFu
#define BRK_GAP_LIMIT_MASK          0x000000FFu

/* DETECT */
#define BRK_DETECT_MIN_RANGE_SHIFT  0
#define BRK_DETECT_MIN_RANGE_MASK   0x000000FFu
#define BRK_DETECT_PEAK_SHIFT       8
#define BRK_DETECT_PEAK_MASK        0x00000F00u
#define BRK_DETECT_PEAK_MIN         1u
#define BRK_DETECT_PEAK_MAX         7u
#define BRK_DETECT_SECOND_SHIFT     12
#define BRK_DETECT_SECOND_MASK      0x0000F000u

/* SLOT_CFG */
#define BRK_SLOT_CFG_MANUAL         0x00000001u
#define BRK_SLOT_CFG_RANGE_SHIFT    8
#define BRK_SLOT_CFG_RANGE_MASK     0x0000FF00u
#define BRK_SLOT_CFG_SPAN_SHIFT     16
#define BRK_SLOT_CFG_SPAN_MASK      0x000F0000u
#define BRK_SLOT_CFG_SPAN_MIN       1u
#define BRK_SLOT_CFG_SPAN_MAX       8u
#define BRK_SLOT_CFG_ANGLE_SHIFT    24
#define BRK_SLOT_CFG_ANGLE_MASK     0x0F000000u

/* SLOT_STATE */
#define BRK_SLOT_STATE_LIVE         0x00000001u
#define BRK_SLOT_STATE_MANUAL       0x00000002u
#define BRK_SLOT_STATE_HELD         0x00000004u
#define BRK_SLOT_STATE_EVENT_SHIFT  4
#define BRK_SLOT_STATE_EVENT_MASK   0x00000070u
#define BRK_SLOT_STATE_GEN_SHIFT    8
#define BRK_SLOT_STATE_GEN_MASK     0x0000FF00u
#define BRK_SLOT_STATE_RANGE_SHIFT  16
#define BRK_SLOT_STATE_RANGE_MASK   0x00FF0000u
#define BRK_SLOT_STATE_ANGLE_SHIFT  24
#define BRK_SLOT_STATE_ANGLE_MASK   0x0F000000u
#define BRK_SLOT_STATE_SPAN_SHIFT   28
#define BRK_SLOT_STATE_SPAN_MASK    0xF0000000u

/* Event states */
#define BRK_EV_MONITOR              0u
#define BRK_EV_MOTION               1u
#define BRK_EV_CANDIDATE            2u
#define BRK_EV_STILL_CHECK          3u
#define BRK_EV_ALARM                4u

/* Event record, four 64-bit beats: field shift within its beat and width */
#define BRK_EVT_BEATS               4u
#define BRK_EVT0_HOP_SHIFT          0
#define BRK_EVT0_HOP_BITS           32
#define BRK_EVT0_SLOT_SHIFT         32
#define BRK_EVT0_SLOT_BITS          4
#define BRK_EVT0_GEN_SHIFT          36
#define BRK_EVT0_GEN_BITS           8
#define BRK_EVT0_STATE_SHIFT        44
#define BRK_EVT0_STATE_BITS         3
#define BRK_EVT0_LIVE_SHIFT         47
#define BRK_EVT0_VALID_SHIFT        48
#define BRK_EVT0_FLOOR_SHIFT        49
#define BRK_EVT0_ALARM_SHIFT        50
#define BRK_EVT0_CANDIDATE_SHIFT    51
#define BRK_EVT0_LATE_SHIFT         52
#define BRK_EVT0_MANUAL_SHIFT       53
#define BRK_EVT0_RANGE_SHIFT        56
#define BRK_EVT0_RANGE_BITS         8
#define BRK_EVT1_ETOT_SHIFT         0
#define BRK_EVT1_EB0_SHIFT          16
#define BRK_EVT1_EB1_SHIFT          32
#define BRK_EVT1_ENERGY_BITS        16
#define BRK_EVT1_EXP_SHIFT          48
#define BRK_EVT1_EXP_BITS           7
#define BRK_EVT1_GAPS_SHIFT         56
#define BRK_EVT1_GAPS_BITS          8
#define BRK_EVT2_CENT_SHIFT         0
#define BRK_EVT2_CENT_BITS          12
#define BRK_EVT2_SPREAD_SHIFT       16
#define BRK_EVT2_SPREAD_BITS        16
#define BRK_EVT2_ENV10_SHIFT        32
#define BRK_EVT2_ENV90_SHIFT        40
#define BRK_EVT2_ENV_BITS           8
#define BRK_EVT2_SWING_SHIFT        48
#define BRK_EVT2_SWING_BITS         7
#define BRK_EVT2_ANGLE_SHIFT        56
#define BRK_EVT2_ANGLE_BITS         4
#define BRK_EVT2_SPAN_SHIFT         60
#define BRK_EVT2_SPAN_BITS          4
#define BRK_EVT3_COUNT_SHIFT        0
#define BRK_EVT3_COUNT_BITS         12
#define BRK_EVT3_CLIP_SHIFT         12
#define BRK_EVT3_CLIP_BITS          4

/* Spectrogram column, 130 beats of 32 bits */
#define BRK_SPEC_BEATS              130u
#define BRK_SPEC_HEADER_BEATS       2u
#define BRK_SPEC_BINS               128u
#define BRK_SPEC1_SLOT_SHIFT        0
#define BRK_SPEC1_SLOT_BITS         4
#define BRK_SPEC1_GEN_SHIFT         4
#define BRK_SPEC1_GEN_BITS          8
#define BRK_SPEC1_LIVE_SHIFT        12
#define BRK_SPEC1_VALID_SHIFT       13
#define BRK_SPEC1_EXP_SHIFT         16
#define BRK_SPEC1_EXP_BITS          7
#define BRK_SPEC1_GAPS_SHIFT        24
#define BRK_SPEC1_GAPS_BITS         8

/* Field access */
#define BRK_FIELD(value, shift, bits) \
  (((value) >> (shift)) & ((1ull << (bits)) - 1ull))

#endif /* BRK_RSP_REGS_H */
