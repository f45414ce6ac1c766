// Bracken-RSP register file

`include "brk_widths.vh"

module brk_regs #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire [                             11:0] s_apb_paddr,
    input  wire                                     s_apb_psel,
    input  wire                                     s_apb_penable,
    input  wire                                     s_apb_pwrite,
    input  wire [                             31:0] s_apb_pwdata,
    input  wire [                              3:0] s_apb_pstrb,
    input  wire [                              2:0] s_apb_pprot,
    output wire [                             31:0] s_apb_prdata,
    output wire                                     s_apb_pready,
    output wire                                     s_apb_pslverr,
    output wire                                     run,
    output wire                                     run_start,
    output wire [             `BRK_CHIRP_CFG_W-1:0] chirp_cfg,
    output wire [    `BRK_HOP_CFG_W(NUM_SLOTS)-1:0] hop_cfg,
    input  wire                                     cfg_load,
    input  wire [                              7:0] unit_busy,
    input  wire [                   `BRK_HOP_W-1:0] hop_number,
    input  wire                                     anchored,
    input  wire [                   `BRK_HOP_W-1:0] last_hop,
    input  wire [                 `BRK_NUM_ERR-1:0] err_event,
    input  wire                                     hop_done_event,
    input  wire                                     alarm_event,
    input  wire                                     candidate_event,
    input  wire [                    NUM_SLOTS-1:0] alarm_slots,
    input  wire [      `BRK_TABLE_W(NUM_SLOTS)-1:0] track_table,
    input  wire [`BRK_SLOT_STATES_W(NUM_SLOTS)-1:0] slot_event_state,
    output wire                                     irq
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam WORD_W = 10;
  localparam COUNT_W = 16;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // Word addresses
  localparam [WORD_W-1:0] W_ID = REG_ID[11:2];
  localparam [WORD_W-1:0] W_BUILD = REG_BUILD[11:2];
  localparam [WORD_W-1:0] W_VERSION = REG_VERSION[11:2];
  localparam [WORD_W-1:0] W_CTRL = REG_CTRL[11:2];
  localparam [WORD_W-1:0] W_STATUS = REG_STATUS[11:2];
  localparam [WORD_W-1:0] W_HOP = REG_HOP[11:2];
  localparam [WORD_W-1:0] W_LAST_HOP = REG_LAST_HOP[11:2];
  localparam [WORD_W-1:0] W_IRQ_STATUS = REG_IRQ_STATUS[11:2];
  localparam [WORD_W-1:0] W_IRQ_ENABLE = REG_IRQ_ENABLE[11:2];
  localparam [WORD_W-1:0] W_ERR_STATUS = REG_ERR_STATUS[11:2];
  localparam [WORD_W-1:0] W_ALARM_SLOTS = REG_ALARM_SLOTS[11:2];
  localparam [WORD_W-1:0] W_ERR_COUNT0 = REG_ERR_COUNT0[11:2];
  localparam [WORD_W-1:0] W_RAMP_SPACING = REG_RAMP_SPACING[11:2];
  localparam [WORD_W-1:0] W_RAMP_TOL = REG_RAMP_TOL[11:2];
  localparam [WORD_W-1:0] W_REANCHOR = REG_REANCHOR[11:2];
  localparam [WORD_W-1:0] W_CLUTTER = REG_CLUTTER[11:2];
  localparam [WORD_W-1:0] W_TRACK = REG_TRACK[11:2];
  localparam [WORD_W-1:0] W_CFAR = REG_CFAR[11:2];
  localparam [WORD_W-1:0] W_GATE = REG_GATE[11:2];
  localparam [WORD_W-1:0] W_BAND = REG_BAND[11:2];
  localparam [WORD_W-1:0] W_FLOOR = REG_FLOOR[11:2];
  localparam [WORD_W-1:0] W_MOTION = REG_MOTION[11:2];
  localparam [WORD_W-1:0] W_STILL = REG_STILL[11:2];
  localparam [WORD_W-1:0] W_FALL = REG_FALL[11:2];
  localparam [WORD_W-1:0] W_STILL_HOPS = REG_STILL_HOPS[11:2];
  localparam [WORD_W-1:0] W_GAP_LIMIT = REG_GAP_LIMIT[11:2];
  localparam [WORD_W-1:0] W_DETECT = REG_DETECT[11:2];
  localparam [WORD_W-1:0] W_SLOT_CFG0 = REG_SLOT_CFG0[11:2];
  localparam [WORD_W-1:0] W_SLOT_STATE0 = REG_SLOT_STATE0[11:2];

  localparam [WORD_W-1:0] W_ERR_COUNT_END = W_ERR_COUNT0 + NUM_ERR[WORD_W-1:0];
  localparam [WORD_W-1:0] W_SLOT_CFG_END = W_SLOT_CFG0 + NUM_SLOTS[WORD_W-1:0];
  localparam [WORD_W-1:0] W_SLOT_STATE_END = W_SLOT_STATE0 + NUM_SLOTS[WORD_W-1:0];

  // Reset values
  localparam [31:0] SPACING_RESET = 120000 / NUM_TX;
  localparam [31:0] BUILD_VALUE = {SAMPLES_PER_RAMP[15:0], NUM_SLOTS[7:0], NUM_TX[7:0]};
  localparam [31:0] ANGLE_LOW = -(NUM_CH / 2);
  localparam [31:0] ANGLE_HIGH = NUM_CH / 2 - 1;
  localparam signed [3:0] ANGLE_MIN = $signed(ANGLE_LOW[3:0]);
  localparam signed [3:0] ANGLE_MAX = $signed(ANGLE_HIGH[3:0]);
  localparam [7:0] DETECT_MIN_RANGE_RESET = 8'd4;
  localparam [3:0] DETECT_PEAK_RESET = 4'd3;
  localparam [3:0] DETECT_SECOND_RESET = 4'd4;

  function [CHIRP_CFG_W-1:0] chirp_reset;
    input [CC_SPACING_W-1:0] spacing;
    begin
      chirp_reset                               = {CHIRP_CFG_W{1'b0}};
      chirp_reset[CC_SPACING_LSB+:CC_SPACING_W] = spacing;
      chirp_reset[CC_TOL_LSB+:CC_TOL_W]         = 16'd64;
      chirp_reset[CC_REANCHOR_LSB+:4]           = 4'd3;
      chirp_reset[CC_ALPHA_LSB+:4]              = 4'd5;
    end
  endfunction

  function [HOP_CFG_W-1:0] hop_reset;
    input integer slots;
    integer slot;
    begin
      hop_reset                       = {HOP_CFG_W{1'b0}};
      hop_reset[HC_MAX_DET_LSB+:4]    = 4'd4;
      hop_reset[HC_GUARD_LSB+:4]      = 4'd2;
      hop_reset[HC_TRAIN_LSB+:4]      = 4'd8;
      hop_reset[HC_SCALE_LSB+:8]      = 8'h60;
      hop_reset[HC_GATE_R_LSB+:8]     = 8'd12;
      hop_reset[HC_GATE_A_LSB+:4]     = 4'd1;
      hop_reset[HC_BIRTH_LSB+:4]      = 4'd3;
      hop_reset[HC_DEATH_LSB+:4]      = 4'd8;
      hop_reset[HC_SPAN_LSB+:4]       = 4'd8;
      hop_reset[HC_B0_LO_LSB+:8]      = 8'hF8;
      hop_reset[HC_B0_HI_LSB+:8]      = 8'h08;
      hop_reset[HC_B1_LO_LSB+:8]      = 8'hC0;
      hop_reset[HC_B1_HI_LSB+:8]      = 8'hF0;
      hop_reset[HC_FLOOR_LSB+:16]     = 16'h7000;
      hop_reset[HC_MOT_ON_LSB+:16]    = 16'h7000;
      hop_reset[HC_MOT_OFF_LSB+:16]   = 16'h6E00;
      hop_reset[HC_STILL_IN_LSB+:16]  = 16'h6C00;
      hop_reset[HC_STILL_OUT_LSB+:16] = 16'h7000;
      hop_reset[HC_SWING_LSB+:7]      = 7'd15;
      hop_reset[HC_CAND_TO_LSB+:12]   = 12'd150;
      hop_reset[HC_STILL_N_LSB+:12]   = 12'd3125;
      hop_reset[HC_GAP_LIM_LSB+:8]    = 8'd16;
      hop_reset[HC_MIN_RANGE_LSB+:8]  = DETECT_MIN_RANGE_RESET;
      hop_reset[HC_PEAK_LSB+:4]       = DETECT_PEAK_RESET;
      hop_reset[HC_SECOND_LSB+:4]     = DETECT_SECOND_RESET;
      for (slot = 0; slot < slots; slot = slot + 1) begin
        hop_reset[HC_SLOT_LSB+SLOT_CFG_W*slot+SC_SPAN_LSB+:4] = 4'd4;
      end
    end
  endfunction

  localparam [CHIRP_CFG_W-1:0] CHIRP_RESET = chirp_reset(SPACING_RESET[CC_SPACING_W-1:0]);
  localparam [HOP_CFG_W-1:0] HOP_RESET = hop_reset(NUM_SLOTS);

  // Byte lanes of a write
  function [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [3:0] strb;
    integer lane;
    begin
      merge = old;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        merge[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
      end
    end
  endfunction

  function [3:0] clamp;
    input [3:0] value;
    input [3:0] low;
    input [3:0] high;
    begin
      if (value < low) clamp = low;
      else if (value > high) clamp = high;
      else clamp = value;
    end
  endfunction

  function [3:0] clamp_angle;
    input [3:0] value;
    begin
      if ($signed(value) < ANGLE_MIN) clamp_angle = ANGLE_MIN;
      else if ($signed(value) > ANGLE_MAX) clamp_angle = ANGLE_MAX;
      else clamp_angle = value;
    end
  endfunction

  reg  [           31:0] rdata_reg;
  reg                    slverr_reg;
  reg                    setup_seen_reg;
  reg                    enable_reg;
  reg                    run_reg;
  reg                    status_read_reg;
  reg                    status_enable_reg;
  reg                    enable_set_reg;
  reg                    enable_clear_reg;
  reg  [CHIRP_CFG_W-1:0] shadow_cc_reg;
  reg  [  HOP_CFG_W-1:0] shadow_hc_reg;
  reg  [CHIRP_CFG_W-1:0] shadow_cc_next;
  reg  [  HOP_CFG_W-1:0] shadow_hc_next;
  reg  [CHIRP_CFG_W-1:0] active_cc_reg;
  reg  [  HOP_CFG_W-1:0] active_hc_reg;
  reg  [    NUM_IRQ-1:0] irq_status_reg;
  reg  [    NUM_IRQ-1:0] irq_enable_reg;
  reg                    irq_reg;
  reg  [    NUM_ERR-1:0] err_status_reg;
  wire [    COUNT_W-1:0] err_counts      [0:NUM_ERR-1];

  wire [     WORD_W-1:0] word;
  wire                   setup;
  wire                   access;
  wire                   held;
  wire                   write;
  reg  [           31:0] read_value;
  reg                    mapped;
  wire [           31:0] wdata;
  wire [    NUM_ERR-1:0] strb_mask;
  wire                   status_setup;
  wire                   ctrl_setup;
  wire                   stop;
  wire                   start;
  wire                   running;
  wire                   start_pending;
  wire                   enable_next;
  wire                   track_shadow;
  wire [    NUM_IRQ-1:0] irq_set;
  wire [    NUM_IRQ-1:0] irq_clear;
  wire [    NUM_ERR-1:0] err_clear;
  wire [           31:0] status_value;
  wire                   pipeline_busy;
  wire                   unused_ok;

  // Combine the busy flags, ingest at bit 0 and event at bit 7
  assign pipeline_busy = |unit_busy;

  assign word = s_apb_paddr[11:2];
  assign setup = s_apb_psel & ~s_apb_penable;
  assign access = s_apb_psel & s_apb_penable;
  assign write = access & s_apb_pwrite & setup_seen_reg;
  assign wdata = merge(read_value, s_apb_pwdata, s_apb_pstrb);
  assign strb_mask = {{4{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}};
  assign unused_ok = &{1'b0, s_apb_pprot, s_apb_paddr[1:0]};

  // APB response. An access phase held through a reset has no setup phase
  // since the reset, so it fails and writes nothing. The cleared setup-phase
  // registers already give read data 0 and block the CTRL write.
  assign held = ~setup_seen_reg;
  assign s_apb_pready = rst_n;
  assign s_apb_prdata = rdata_reg | {28'd0, start_pending, 2'b00, running};
  assign s_apb_pslverr = (slverr_reg | held) & access & rst_n;

  // Per-slot words
  wire [31:0] slot_cfg_words[0:NUM_SLOTS-1];
  wire [31:0] slot_state_words[0:NUM_SLOTS-1];
  wire [SLOT_W-1:0] slot_index;
  wire [3:0] err_index;

  // Both tables start on an aligned word, so the low address bits index them
  assign slot_index = word[SLOT_W-1:0];
  assign err_index  = word[3:0];

  // Select an error counter by compare, because the index reaches past the last class
  reg     [COUNT_W-1:0] err_count_read;
  integer               err_class;

  always @(*) begin
    err_count_read = {COUNT_W{1'b0}};
    for (err_class = 0; err_class < NUM_ERR; err_class = err_class + 1) begin
      if (err_index == err_class[3:0]) err_count_read = err_counts[err_class];
    end
  end

  genvar s;
  generate
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin : g_slot
      wire [SLOT_CFG_W-1:0] cfg;
      wire [TT_W-1:0] entry;
      wire [2:0] state;
      wire held_state;
      assign cfg = shadow_hc_reg[HC_SLOT_LSB+SLOT_CFG_W*s+:SLOT_CFG_W];
      assign entry = track_table[TT_W*s+:TT_W];
      assign state = slot_event_state[3*s+:3];
      assign held_state = (state == EV_CANDIDATE) | (state == EV_STILL) | (state == EV_ALARM);
      assign slot_cfg_words[s] = {
        4'd0,
        cfg[SC_ANGLE_LSB+:4],
        4'd0,
        cfg[SC_SPAN_LSB+:4],
        cfg[SC_RANGE_LSB+:8],
        7'd0,
        cfg[SC_MANUAL]
      };
      assign slot_state_words[s] = {
        entry[TT_SPAN_LSB+:4],
        entry[TT_ANGLE_LSB+:4],
        entry[TT_RANGE_LSB+:8],
        entry[TT_GEN_LSB+:8],
        1'b0,
        state,
        1'b0,
        held_state,
        entry[TT_MANUAL],
        entry[TT_LIVE]
      };
    end
  endgenerate

  // Read data and decode, registered in the setup phase. RUNNING and
  // START_PENDING of STATUS are added in the access phase from the run state
  // of that cycle, so a read whose access phase is the start cycle returns
  // RUNNING. The timeline clears its anchor and hop number one cycle after
  // the run stops, so mask both with run to keep a read right after the stop
  // from showing them.
  assign status_value = {28'd0, 1'b0, anchored & run_reg, pipeline_busy, 1'b0};

  always @* begin
    read_value = 32'd0;
    mapped     = 1'b1;
    case (word)
      W_ID: read_value = BRK_ID_VALUE;
      W_BUILD: read_value = BUILD_VALUE;
      W_VERSION: read_value = BRK_VERSION_VALUE;
      W_CTRL: read_value = {31'd0, enable_reg};
      W_STATUS: read_value = status_value;
      W_HOP: read_value = run_reg ? hop_number : 32'd0;
      W_LAST_HOP: read_value = last_hop;
      W_IRQ_STATUS: read_value = {{(32 - NUM_IRQ) {1'b0}}, irq_status_reg};
      W_IRQ_ENABLE: read_value = {{(32 - NUM_IRQ) {1'b0}}, irq_enable_reg};
      W_ERR_STATUS: read_value = {{(32 - NUM_ERR) {1'b0}}, err_status_reg};
      W_ALARM_SLOTS: read_value = {{(32 - NUM_SLOTS) {1'b0}}, alarm_slots};
      W_RAMP_SPACING: read_value = {12'd0, shadow_cc_reg[CC_SPACING_LSB+:CC_SPACING_W]};
      W_RAMP_TOL: read_value = {16'd0, shadow_cc_reg[CC_TOL_LSB+:CC_TOL_W]};
      W_REANCHOR: read_value = {28'd0, shadow_cc_reg[CC_REANCHOR_LSB+:4]};
      W_CLUTTER: read_value = {28'd0, shadow_cc_reg[CC_ALPHA_LSB+:4]};
      W_TRACK: begin
        read_value = {
          12'd0,
          shadow_hc_reg[HC_SPAN_LSB+:4],
          shadow_hc_reg[HC_DEATH_LSB+:4],
          shadow_hc_reg[HC_BIRTH_LSB+:4],
          shadow_hc_reg[HC_MAX_DET_LSB+:4],
          3'd0,
          shadow_hc_reg[HC_TRACK_EN]
        };
      end
      W_CFAR: begin
        read_value = {
          16'd0,
          shadow_hc_reg[HC_SCALE_LSB+:8],
          shadow_hc_reg[HC_TRAIN_LSB+:4],
          shadow_hc_reg[HC_GUARD_LSB+:4]
        };
      end
      W_GATE:
      read_value = {20'd0, shadow_hc_reg[HC_GATE_A_LSB+:4], shadow_hc_reg[HC_GATE_R_LSB+:8]};
      W_BAND: begin
        read_value = {
          shadow_hc_reg[HC_B1_HI_LSB+:8],
          shadow_hc_reg[HC_B1_LO_LSB+:8],
          shadow_hc_reg[HC_B0_HI_LSB+:8],
          shadow_hc_reg[HC_B0_LO_LSB+:8]
        };
      end
      W_FLOOR: read_value = {16'd0, shadow_hc_reg[HC_FLOOR_LSB+:16]};
      W_MOTION: read_value = {shadow_hc_reg[HC_MOT_OFF_LSB+:16], shadow_hc_reg[HC_MOT_ON_LSB+:16]};
      W_STILL:
      read_value = {shadow_hc_reg[HC_STILL_OUT_LSB+:16], shadow_hc_reg[HC_STILL_IN_LSB+:16]};
      W_FALL: begin
        read_value = {
          4'd0, shadow_hc_reg[HC_CAND_TO_LSB+:12], 9'd0, shadow_hc_reg[HC_SWING_LSB+:7]
        };
      end
      W_STILL_HOPS: read_value = {20'd0, shadow_hc_reg[HC_STILL_N_LSB+:12]};
      W_GAP_LIMIT: read_value = {24'd0, shadow_hc_reg[HC_GAP_LIM_LSB+:8]};
      W_DETECT: begin
        read_value = {
          16'd0,
          shadow_hc_reg[HC_SECOND_LSB+:4],
          shadow_hc_reg[HC_PEAK_LSB+:4],
          shadow_hc_reg[HC_MIN_RANGE_LSB+:8]
        };
      end
      default: mapped = 1'b0;
    endcase
    if (word >= W_ERR_COUNT0 && word < W_ERR_COUNT_END) begin
      mapped     = 1'b1;
      read_value = {16'd0, err_count_read};
    end
    if (word >= W_SLOT_CFG0 && word < W_SLOT_CFG_END) begin
      mapped     = 1'b1;
      read_value = slot_cfg_words[slot_index];
    end
    if (word >= W_SLOT_STATE0 && word < W_SLOT_STATE_END) begin
      mapped     = 1'b1;
      read_value = slot_state_words[slot_index];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg       <= 32'd0;
      slverr_reg      <= 1'b0;
      setup_seen_reg  <= 1'b0;
      status_read_reg   <= 1'b0;
      status_enable_reg <= 1'b0;
      enable_set_reg    <= 1'b0;
      enable_clear_reg  <= 1'b0;
    end else begin
      rdata_reg         <= setup & ~s_apb_pwrite ? read_value : 32'd0;
      slverr_reg        <= setup & ~mapped;
      setup_seen_reg    <= setup;
      status_read_reg   <= status_setup;
      status_enable_reg <= status_setup & enable_reg;
      enable_set_reg    <= ctrl_setup & s_apb_pwdata[0];
      enable_clear_reg  <= ctrl_setup & ~s_apb_pwdata[0];
    end
  end

  // Decode the STATUS read and the ENABLE write in the setup phase
  assign status_setup = setup & ~s_apb_pwrite & (word == W_STATUS);
  assign ctrl_setup = setup & s_apb_pwrite & (word == W_CTRL) & s_apb_pstrb[0];

  // Run control. The run starts in the first cycle with the request present
  // and pipeline_busy low, so the start cannot be registered ahead of it. A
  // write of 0 to ENABLE in that cycle cancels the start. The ENABLE write
  // is decoded in the setup phase, where APB already holds the address,
  // direction, data and strobes of the access, so the access phase adds
  // only psel and penable to the run_start path.
  assign stop = enable_clear_reg & access;
  assign start = enable_reg & ~run_reg & ~pipeline_busy & ~stop;
  assign enable_next = (enable_reg | enable_set_reg & access) & ~stop;

  // Run state of a STATUS access phase. No write completes in a setup
  // phase, so ENABLE there equals ENABLE in the access phase that follows.
  // That access is a read, so it cannot cancel the start.
  assign running = status_read_reg & run_reg | status_enable_reg & ~pipeline_busy;
  assign start_pending = status_enable_reg & ~run_reg & pipeline_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
      run_reg    <= 1'b0;
    end else begin
      enable_reg <= enable_next;
      if (stop) run_reg <= 1'b0;
      else if (start) run_reg <= 1'b1;
    end
  end

  assign run       = run_reg;
  assign run_start = start;

  // Shadow set
  always @* begin
    shadow_cc_next = shadow_cc_reg;
    shadow_hc_next = shadow_hc_reg;
    if (write) begin
      case (word)
        W_RAMP_SPACING: shadow_cc_next[CC_SPACING_LSB+:CC_SPACING_W] = wdata[19:0];
        W_RAMP_TOL:     shadow_cc_next[CC_TOL_LSB+:CC_TOL_W] = wdata[15:0];
        W_REANCHOR:     shadow_cc_next[CC_REANCHOR_LSB+:4] = clamp(wdata[3:0], 4'd2, 4'd15);
        W_CLUTTER:      shadow_cc_next[CC_ALPHA_LSB+:4] = clamp(wdata[3:0], 4'd4, 4'd10);
        W_TRACK: begin
          shadow_hc_next[HC_TRACK_EN]       = wdata[0];
          shadow_hc_next[HC_MAX_DET_LSB+:4] = clamp(wdata[7:4], 4'd1, 4'd8);
          shadow_hc_next[HC_BIRTH_LSB+:4]   = clamp(wdata[11:8], 4'd1, 4'd15);
          shadow_hc_next[HC_DEATH_LSB+:4]   = clamp(wdata[15:12], 4'd1, 4'd15);
          shadow_hc_next[HC_SPAN_LSB+:4]    = clamp(wdata[19:16], 4'd1, 4'd8);
        end
        W_CFAR: begin
          shadow_hc_next[HC_GUARD_LSB+:4] = clamp(wdata[3:0], 4'd0, 4'd7);
          shadow_hc_next[HC_TRAIN_LSB+:4] = clamp(wdata[7:4], 4'd1, 4'd15);
          shadow_hc_next[HC_SCALE_LSB+:8] = wdata[15:8];
        end
        W_GATE: begin
          shadow_hc_next[HC_GATE_R_LSB+:8] = wdata[7:0];
          shadow_hc_next[HC_GATE_A_LSB+:4] = wdata[11:8];
        end
        W_BAND: begin
          shadow_hc_next[HC_B0_LO_LSB+:8] = wdata[7:0];
          shadow_hc_next[HC_B0_HI_LSB+:8] = wdata[15:8];
          shadow_hc_next[HC_B1_LO_LSB+:8] = wdata[23:16];
          shadow_hc_next[HC_B1_HI_LSB+:8] = wdata[31:24];
        end
        W_FLOOR:        shadow_hc_next[HC_FLOOR_LSB+:16] = wdata[15:0];
        W_MOTION: begin
          shadow_hc_next[HC_MOT_ON_LSB+:16]  = wdata[15:0];
          shadow_hc_next[HC_MOT_OFF_LSB+:16] = wdata[31:16];
        end
        W_STILL: begin
          shadow_hc_next[HC_STILL_IN_LSB+:16]  = wdata[15:0];
          shadow_hc_next[HC_STILL_OUT_LSB+:16] = wdata[31:16];
        end
        W_FALL: begin
          shadow_hc_next[HC_SWING_LSB+:7]    = wdata[6:0];
          shadow_hc_next[HC_CAND_TO_LSB+:12] = wdata[27:16];
        end
        W_STILL_HOPS:   shadow_hc_next[HC_STILL_N_LSB+:12] = wdata[11:0];
        W_GAP_LIMIT:    shadow_hc_next[HC_GAP_LIM_LSB+:8] = wdata[7:0];
        W_DETECT: begin
          shadow_hc_next[HC_MIN_RANGE_LSB+:8] = wdata[7:0];
          shadow_hc_next[HC_PEAK_LSB+:4]      = clamp(wdata[11:8], 4'd1, 4'd7);
          shadow_hc_next[HC_SECOND_LSB+:4]    = wdata[15:12];
        end
        default: begin
          if (word >= W_SLOT_CFG0 && word < W_SLOT_CFG_END) begin
            shadow_hc_next[HC_SLOT_LSB+SLOT_CFG_W*slot_index+:SLOT_CFG_W] = {
              clamp_angle(wdata[27:24]), clamp(wdata[19:16], 4'd1, 4'd8), wdata[15:8], wdata[0]
            };
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_cc_reg <= CHIRP_RESET;
      shadow_hc_reg <= HOP_RESET;
    end else begin
      shadow_cc_reg <= shadow_cc_next;
      shadow_hc_reg <= shadow_hc_next;
    end
  end

  // Active set. A hop load takes the shadow as it stood before this cycle's
  // write. While a start is requested and the run is stopped, the active set
  // follows the shadow including each cycle's write, so the start cycle finds
  // the shadow as it stands in that cycle. The start cycle itself keeps it,
  // because a write there joins the next load. After a stop, ingest reads the
  // active set only up to the next cycle, before ENABLE can be written again,
  // so the follow never changes a set that draining work uses.
  assign track_shadow = enable_next & ~run_reg & ~start;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_cc_reg <= CHIRP_RESET;
      active_hc_reg <= HOP_RESET;
    end else if (track_shadow) begin
      active_cc_reg <= shadow_cc_next;
      active_hc_reg <= shadow_hc_next;
    end else if (cfg_load) begin
      active_cc_reg <= shadow_cc_reg;
      active_hc_reg <= shadow_hc_reg;
    end
  end

  assign chirp_cfg = active_cc_reg;
  assign hop_cfg = active_hc_reg;

  // Interrupt status and enable
  assign irq_set[IRQ_HOP_DONE] = hop_done_event;
  assign irq_set[IRQ_ALARM] = alarm_event;
  assign irq_set[IRQ_CANDIDATE] = candidate_event;
  assign irq_set[IRQ_ERROR] = |(err_event & ~(12'd1 << ERR_CLIP));
  assign irq_clear = (write && word == W_IRQ_STATUS) ? s_apb_pwdata[NUM_IRQ-1:0] & strb_mask[NUM_IRQ-1:0] :
      {NUM_IRQ{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {NUM_IRQ{1'b0}};
      irq_enable_reg <= {NUM_IRQ{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      if (write && word == W_IRQ_ENABLE) irq_enable_reg <= wdata[NUM_IRQ-1:0];
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  assign irq = irq_reg & rst_n;

  // Sticky errors and counters
  assign err_clear = (write && word == W_ERR_STATUS) ? s_apb_pwdata[NUM_ERR-1:0] & strb_mask[NUM_ERR-1:0] :
      {NUM_ERR{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      err_status_reg <= {NUM_ERR{1'b0}};
    end else begin
      err_status_reg <= (err_status_reg & ~err_clear) | err_event;
    end
  end

  genvar e;
  generate
    for (e = 0; e < NUM_ERR; e = e + 1) begin : g_count
      reg [COUNT_W-1:0] count_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {COUNT_W{1'b0}};
        end else if (err_clear[e]) begin
          count_reg <= {{(COUNT_W - 1) {1'b0}}, err_event[e]};
        end else if (err_event[e] && count_reg != COUNT_MAX) begin
          count_reg <= count_reg + 1'b1;
        end
      end
      assign err_counts[e] = count_reg;
    end
  endgenerate

endmodule
