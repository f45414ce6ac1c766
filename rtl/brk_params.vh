// Bracken-RSP derived build parameters
//
// Included inside a module body after its NUM_TX, SAMPLES_PER_RAMP and
// NUM_SLOTS parameters.

localparam NUM_CH         = 4 * NUM_TX;
localparam NUM_BINS       = SAMPLES_PER_RAMP / 2;
localparam LOG2_N         = $clog2(SAMPLES_PER_RAMP);
localparam BIN_W          = `BRK_BIN_W(SAMPLES_PER_RAMP);
localparam CH_W           = $clog2(NUM_CH);
localparam SLOT_W         = $clog2(NUM_SLOTS);
localparam RAMPS_PER_HOP  = 16 * NUM_TX;
localparam ANGLE_W        = CH_W;
localparam CV_AW          = `BRK_CV_AW(NUM_TX, SAMPLES_PER_RAMP);
localparam RING_AW        = `BRK_RING_AW(NUM_SLOTS);
localparam HOP_CFG_W      = `BRK_HOP_CFG_W(NUM_SLOTS);
localparam TABLE_W        = `BRK_TABLE_W(NUM_SLOTS);
localparam SLOT_INFO_BUS_W = `BRK_SLOT_INFO_BUS_W(NUM_SLOTS);
localparam BF_SLOT_CYCLES = 8 * NUM_CH + 8;

// Latency contract, cycles after the hop-end event
localparam L_DEC          = 6 * SAMPLES_PER_RAMP + 192 * NUM_SLOTS + 512;
