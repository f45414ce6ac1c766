/* Register table of the small build for the register testbench */

#include <stdio.h>

#include "brk_rsp_regs.h"

#define SLOTS BRK_SMALL_NUM_SLOTS
#define ANGLE_LOW (-2)
#define ANGLE_HIGH 1

static void reg(const char *kind, unsigned offset, unsigned reset)
{
  printf("reg %s %03x %08x\n", kind, offset, reset);
}

/* A field of a RW register: shift, width, lowest and highest stored value */
static void field(unsigned offset, unsigned shift, unsigned mask, int low, int high, int is_signed)
{
  unsigned bits = 0;
  while (shift + bits < 32u && ((mask >> shift) >> bits & 1u)) bits++;
  printf("field %03x %u %u %d %d %d\n", offset, shift, bits, low, high, is_signed);
}

static void plain(unsigned offset, unsigned shift, unsigned mask)
{
  unsigned bits = 0;
  while (shift + bits < 32u && ((mask >> shift) >> bits & 1u)) bits++;
  field(offset, shift, mask, 0, (int)((1ull << bits) - 1u), 0);
}

int main(void)
{
  unsigned s;
  unsigned e;

  reg("RO", BRK_REG_ID, BRK_ID_VALUE);
  reg("RO", BRK_REG_BUILD,
      BRK_BUILD_VALUE(BRK_SMALL_NUM_TX, BRK_SMALL_SAMPLES_PER_RAMP, BRK_SMALL_NUM_SLOTS));
  reg("RO", BRK_REG_VERSION, BRK_VERSION_VALUE);
  reg("RW", BRK_REG_CTRL, BRK_CTRL_RESET);
  reg("RO", BRK_REG_STATUS, BRK_STATUS_RESET);
  reg("RO", BRK_REG_HOP, BRK_HOP_RESET);
  reg("RO", BRK_REG_LAST_HOP, BRK_LAST_HOP_RESET);
  reg("W1C", BRK_REG_IRQ_STATUS, BRK_IRQ_STATUS_RESET);
  reg("RW", BRK_REG_IRQ_ENABLE, BRK_IRQ_ENABLE_RESET);
  reg("W1C", BRK_REG_ERR_STATUS, BRK_ERR_STATUS_RESET);
  reg("RO", BRK_REG_ALARM_SLOTS, BRK_ALARM_SLOTS_RESET);
  for (e = 0; e < BRK_NUM_ERR; e++) reg("RO", BRK_REG_ERR_COUNT(e), BRK_ERR_COUNT_RESET);
  reg("RW", BRK_REG_RAMP_SPACING, BRK_RAMP_SPACING_RESET_SMALL);
  reg("RW", BRK_REG_RAMP_TOL, BRK_RAMP_TOL_RESET);
  reg("RW", BRK_REG_REANCHOR, BRK_REANCHOR_RESET);
  reg("RW", BRK_REG_CLUTTER, BRK_CLUTTER_RESET);
  reg("RW", BRK_REG_TRACK, BRK_TRACK_RESET);
  reg("RW", BRK_REG_CFAR, BRK_CFAR_RESET);
  reg("RW", BRK_REG_GATE, BRK_GATE_RESET);
  reg("RW", BRK_REG_BAND, BRK_BAND_RESET);
  reg("RW", BRK_REG_FLOOR, BRK_FLOOR_RESET);
  reg("RW", BRK_REG_MOTION, BRK_MOTION_RESET);
  reg("RW", BRK_REG_STILL, BRK_STILL_RESET);
  reg("RW", BRK_REG_FALL, BRK_FALL_RESET);
  reg("RW", BRK_REG_STILL_HOPS, BRK_STILL_HOPS_RESET);
  reg("RW", BRK_REG_GAP_LIMIT, BRK_GAP_LIMIT_RESET);
  reg("RW", BRK_REG_DETECT, BRK_DETECT_RESET);
  for (s = 0; s < SLOTS; s++) reg("RW", BRK_REG_SLOT_CFG(s), BRK_SLOT_CFG_RESET);
  for (s = 0; s < SLOTS; s++) reg("RO", BRK_REG_SLOT_STATE(s), BRK_SLOT_STATE_RESET);

  plain(BRK_REG_IRQ_ENABLE, 0, BRK_IRQ_MASK);
  plain(BRK_REG_RAMP_SPACING, 0, BRK_RAMP_SPACING_MASK);
  plain(BRK_REG_RAMP_TOL, 0, BRK_RAMP_TOL_MASK);
  field(BRK_REG_REANCHOR, 0, BRK_REANCHOR_MASK, BRK_REANCHOR_MIN, BRK_REANCHOR_MAX, 0);
  field(BRK_REG_CLUTTER, 0, BRK_CLUTTER_MASK, BRK_CLUTTER_MIN, BRK_CLUTTER_MAX, 0);
  plain(BRK_REG_TRACK, 0, BRK_TRACK_EN);
  field(BRK_REG_TRACK, BRK_TRACK_MAX_DET_SHIFT, BRK_TRACK_MAX_DET_MASK, BRK_TRACK_MAX_DET_MIN,
        BRK_TRACK_MAX_DET_MAX, 0);
  field(BRK_REG_TRACK, BRK_TRACK_BIRTH_SHIFT, BRK_TRACK_BIRTH_MASK, BRK_TRACK_BIRTH_MIN,
        BRK_TRACK_BIRTH_MAX, 0);
  field(BRK_REG_TRACK, BRK_TRACK_DEATH_SHIFT, BRK_TRACK_DEATH_MASK, BRK_TRACK_DEATH_MIN,
        BRK_TRACK_DEATH_MAX, 0);
  field(BRK_REG_TRACK, BRK_TRACK_SPAN_SHIFT, BRK_TRACK_SPAN_MASK, BRK_TRACK_SPAN_MIN,
        BRK_TRACK_SPAN_MAX, 0);
  field(BRK_REG_CFAR, BRK_CFAR_GUARD_SHIFT, BRK_CFAR_GUARD_MASK, BRK_CFAR_GUARD_MIN,
        BRK_CFAR_GUARD_MAX, 0);
  field(BRK_REG_CFAR, BRK_CFAR_TRAIN_SHIFT, BRK_CFAR_TRAIN_MASK, BRK_CFAR_TRAIN_MIN,
        BRK_CFAR_TRAIN_MAX, 0);
  plain(BRK_REG_CFAR, BRK_CFAR_SCALE_SHIFT, BRK_CFAR_SCALE_MASK);
  plain(BRK_REG_GATE, BRK_GATE_RANGE_SHIFT, BRK_GATE_RANGE_MASK);
  plain(BRK_REG_GATE, BRK_GATE_ANGLE_SHIFT, BRK_GATE_ANGLE_MASK);
  plain(BRK_REG_BAND, 0, 0xFFFFFFFFu);
  plain(BRK_REG_FLOOR, 0, BRK_FLOOR_MASK);
  plain(BRK_REG_MOTION, 0, 0xFFFFFFFFu);
  plain(BRK_REG_STILL, 0, 0xFFFFFFFFu);
  plain(BRK_REG_FALL, BRK_FALL_SWING_SHIFT, BRK_FALL_SWING_MASK);
  plain(BRK_REG_FALL, BRK_FALL_CAND_TIMEOUT_SHIFT, BRK_FALL_CAND_TIMEOUT_MASK);
  plain(BRK_REG_STILL_HOPS, 0, BRK_STILL_HOPS_MASK);
  plain(BRK_REG_GAP_LIMIT, 0, BRK_GAP_LIMIT_MASK);
  plain(BRK_REG_DETECT, BRK_DETECT_MIN_RANGE_SHIFT, BRK_DETECT_MIN_RANGE_MASK);
  field(BRK_REG_DETECT, BRK_DETECT_PEAK_SHIFT, BRK_DETECT_PEAK_MASK, BRK_DETECT_PEAK_MIN,
        BRK_DETECT_PEAK_MAX, 0);
  plain(BRK_REG_DETECT, BRK_DETECT_SECOND_SHIFT, BRK_DETECT_SECOND_MASK);
  for (s = 0; s < SLOTS; s++) {
    plain(BRK_REG_SLOT_CFG(s), 0, BRK_SLOT_CFG_MANUAL);
    plain(BRK_REG_SLOT_CFG(s), BRK_SLOT_CFG_RANGE_SHIFT, BRK_SLOT_CFG_RANGE_MASK);
    field(BRK_REG_SLOT_CFG(s), BRK_SLOT_CFG_SPAN_SHIFT, BRK_SLOT_CFG_SPAN_MASK, BRK_SLOT_CFG_SPAN_MIN,
          BRK_SLOT_CFG_SPAN_MAX, 0);
    field(BRK_REG_SLOT_CFG(s), BRK_SLOT_CFG_ANGLE_SHIFT, BRK_SLOT_CFG_ANGLE_MASK, ANGLE_LOW, ANGLE_HIGH,
          1);
  }
  printf("end\n");
  return 0;
}
