// Bracken-RSP clutter filter

`include "brk_widths.vh"

module brk_clutter #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                            clk,
    input  wire                                            rst_n,
    input  wire                                            run_start,
    input  wire                                            desc_valid,
    input  wire [                         `BRK_DESC_W-1:0] desc_data,
    input  wire                                            prof_valid,
    input  wire [                    `BRK_PROF_DATA_W-1:0] prof_data,
    input  wire [        `BRK_BIN_W(SAMPLES_PER_RAMP)-1:0] prof_bin,
    input  wire                                            prof_lane,
    input  wire                                            prof_frame,
    input  wire                                            prof_first,
    input  wire                                            prof_last,
    output wire                                            chirp_done_valid,
    output wire [                         `BRK_DESC_W-1:0] chirp_done_desc,
    input  wire                                            bf_cv_rd_en,
    input  wire [`BRK_CV_AW(NUM_TX, SAMPLES_PER_RAMP)-1:0] bf_cv_rd_addr,
    input  wire                                            trk_cv_rd_en,
    input  wire [`BRK_CV_AW(NUM_TX, SAMPLES_PER_RAMP)-1:0] trk_cv_rd_addr,
    output wire [                    `BRK_PROF_DATA_W-1:0] cv_rd_data,
    input  wire                                            hp_rd_en,
    input  wire                                            hp_rd_bank,
    input  wire [        `BRK_BIN_W(SAMPLES_PER_RAMP)-1:0] hp_rd_addr,
    output wire [                        `BRK_POWER_W-1:0] hp_rd_data,
    output wire                                            hp_done_valid,
    output wire [                          `BRK_HOP_W-1:0] hp_done_hop,
    output wire                                            hp_done_last_gap,
    output wire                                            busy
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam DESC_DEPTH = `BRK_CLUT_DESC_DEPTH;
  localparam DESC_PTR_W = $clog2(DESC_DEPTH);
  localparam PARAM_DEPTH = 4;
  localparam PARAM_PTR_W = 2;

  localparam BG_W = 34;
  localparam BG_FRAC = 10;
  localparam BG_HIGH_W = BG_W - BG_FRAC;
  localparam BG_SPLIT = 17;
  localparam SHIFT_MIN = 4;
  localparam SHIFT_W = 4;
  localparam [SHIFT_W-1:0] SHIFT_BASE = SHIFT_MIN;
  localparam DIFF_W = BG_W + 1 - SHIFT_MIN;
  localparam DIFF_LOW_W = BG_FRAC - SHIFT_MIN;
  localparam ERR_W = PROF_W + 1;

  // Background words hold both lanes of a bin
  localparam WORD_AW = CV_AW - 1;
  localparam WORD_W = 4 * BG_W;
  localparam WORD_DEPTH = NUM_CH * NUM_BINS / 2;

  // Per-chirp parameters, in admission order
  localparam PF_SHIFT_LSB = 0;
  localparam PF_TX = SHIFT_W;
  localparam PF_BANK = SHIFT_W + 1;
  localparam PF_HOP_START = SHIFT_W + 2;
  localparam PF_SEED = SHIFT_W + 3;
  localparam PF_W = SHIFT_W + 4;

  // Per-point tag carried down the pipeline
  localparam TG_ADDR_LSB = 0;
  localparam TG_SHIFT_LSB = CV_AW;
  localparam TG_SEED = CV_AW + SHIFT_W;
  localparam TG_BANK = CV_AW + SHIFT_W + 1;
  localparam TG_FRESH = CV_AW + SHIFT_W + 2;
  localparam TG_LANE = CV_AW + SHIFT_W + 3;
  localparam TG_LAST = CV_AW + SHIFT_W + 4;
  localparam TAG_W = CV_AW + SHIFT_W + 5;

  // Descriptor FIFO
  reg  [    DESC_W-1:0] desc_mem        [0:DESC_DEPTH-1];
  reg  [DESC_PTR_W-1:0] desc_wr_ptr_reg;
  reg  [DESC_PTR_W-1:0] desc_rd_ptr_reg;
  reg  [  DESC_PTR_W:0] desc_count_reg;
  wire                  head_valid;
  wire [    DESC_W-1:0] head_desc;
  wire                  head_gap;
  wire                  cv_done;
  wire                  desc_pop;

  assign head_valid = desc_count_reg != {(DESC_PTR_W + 1) {1'b0}};
  assign head_desc  = desc_mem[desc_rd_ptr_reg];
  assign head_gap   = head_desc[DESC_GAP];
  assign desc_pop   = head_valid & (head_gap | cv_done);

  always @(posedge clk) begin
    if (desc_valid) desc_mem[desc_wr_ptr_reg] <= desc_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_wr_ptr_reg <= {DESC_PTR_W{1'b0}};
      desc_rd_ptr_reg <= {DESC_PTR_W{1'b0}};
      desc_count_reg  <= {(DESC_PTR_W + 1) {1'b0}};
    end else begin
      if (desc_valid) desc_wr_ptr_reg <= desc_wr_ptr_reg + 1'b1;
      if (desc_pop) desc_rd_ptr_reg <= desc_rd_ptr_reg + 1'b1;
      if (desc_valid & ~desc_pop) desc_count_reg <= desc_count_reg + 1'b1;
      else if (~desc_valid & desc_pop) desc_count_reg <= desc_count_reg - 1'b1;
    end
  end

  // Seed and hop-start decisions, taken in admission order
  reg                start_reg;
  reg  [ NUM_TX-1:0] seeded_reg;
  reg                hop_seen_reg;
  reg  [  HOP_W-1:0] last_hop_reg;
  wire               param_push;
  wire [SHIFT_W-1:0] push_shift;
  wire               push_tx;
  wire               push_seed;
  wire               push_hop_start;
  wire [ NUM_TX-1:0] seeded_base;
  wire [ NUM_TX-1:0] seeded_mark;
  wire [   PF_W-1:0] push_param;

  assign param_push  = desc_valid & ~desc_data[DESC_GAP];
  assign push_shift  = desc_data[DESC_ALPHA_LSB+:SHIFT_W] - SHIFT_BASE;
  assign seeded_base = start_reg ? {NUM_TX{1'b0}} : seeded_reg;

  generate
    if (NUM_TX == 2) begin : g_two_tx_seed
      assign push_tx = desc_data[DESC_TX];
      assign push_seed = ~seeded_base[push_tx];
      assign seeded_mark = push_tx ? 2'b10 : 2'b01;
    end else begin : g_one_tx_seed
      assign push_tx = 1'b0;
      assign push_seed = ~seeded_base[0];
      assign seeded_mark = 1'b1;
    end
  endgenerate

  assign push_hop_start = start_reg | ~hop_seen_reg |
      (desc_data[DESC_HOP_LSB+:HOP_W] != last_hop_reg);
  assign push_param = {push_seed, push_hop_start, desc_data[DESC_HOP_LSB], push_tx, push_shift};

  // Register the run start. No descriptor arrives in the start cycle, and
  // one in the next cycle sees start_reg, so the decisions are those of a
  // clear in the start cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg <= 1'b0;
    end else begin
      start_reg <= run_start;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seeded_reg   <= {NUM_TX{1'b0}};
      hop_seen_reg <= 1'b0;
    end else if (param_push) begin
      seeded_reg   <= seeded_base | seeded_mark;
      hop_seen_reg <= 1'b1;
    end else if (start_reg) begin
      seeded_reg   <= {NUM_TX{1'b0}};
      hop_seen_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (param_push) last_hop_reg <= desc_data[DESC_HOP_LSB+:HOP_W];
  end

  // Parameter FIFO, popped at the first point of each chirp
  reg  [       PF_W-1:0] param_mem        [0:PARAM_DEPTH-1];
  reg  [PARAM_PTR_W-1:0] param_wr_ptr_reg;
  reg  [PARAM_PTR_W-1:0] param_rd_ptr_reg;
  reg  [  PARAM_PTR_W:0] param_count_reg;
  reg  [       PF_W-1:0] chirp_param_reg;
  wire                   chirp_start;
  wire [       PF_W-1:0] head_param;
  wire [       PF_W-1:0] point_param;

  assign chirp_start = prof_valid & prof_first & ~prof_frame;
  assign head_param  = param_mem[param_rd_ptr_reg];
  assign point_param = chirp_start ? head_param : chirp_param_reg;

  always @(posedge clk) begin
    if (param_push) param_mem[param_wr_ptr_reg] <= push_param;
    if (chirp_start) chirp_param_reg <= point_param;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      param_wr_ptr_reg <= {PARAM_PTR_W{1'b0}};
      param_rd_ptr_reg <= {PARAM_PTR_W{1'b0}};
      param_count_reg  <= {(PARAM_PTR_W + 1) {1'b0}};
    end else begin
      if (param_push) param_wr_ptr_reg <= param_wr_ptr_reg + 1'b1;
      if (chirp_start) param_rd_ptr_reg <= param_rd_ptr_reg + 1'b1;
      if (param_push & ~chirp_start) param_count_reg <= param_count_reg + 1'b1;
      else if (~param_push & chirp_start) param_count_reg <= param_count_reg - 1'b1;
    end
  end

  // Channel-vector address of the point: channel 4t + 2f + lane, then bin
  wire [CH_W-1:0] point_channel;

  generate
    if (NUM_TX == 2) begin : g_two_tx_channel
      assign point_channel = {point_param[PF_TX], prof_frame, prof_lane};
    end else begin : g_one_tx_channel
      assign point_channel = {prof_frame, prof_lane};
    end
  endgenerate

  wire [TAG_W-1:0] point_tag;

  assign point_tag = {
    prof_last & prof_frame,
    prof_lane,
    point_param[PF_HOP_START] & ~prof_frame,
    point_param[PF_BANK],
    point_param[PF_SEED],
    point_param[PF_SHIFT_LSB+:SHIFT_W],
    point_channel,
    prof_bin
  };

  // Word of the point's bin: the lane bit of the address dropped
  wire [WORD_AW-1:0] point_word;

  assign point_word = {point_tag[TG_ADDR_LSB+BIN_W+1+:CH_W-1], point_tag[TG_ADDR_LSB+:BIN_W]};

  // Input register and background read at lane a
  reg                in_valid_reg;
  reg [   TAG_W-1:0] in_tag_reg;
  reg [2*PROF_W-1:0] in_x_reg;
  reg                bg_rd_en_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      bg_rd_en_reg <= 1'b0;
    end else begin
      in_valid_reg <= prof_valid;
      bg_rd_en_reg <= prof_valid & ~prof_lane & ~point_param[PF_SEED];
    end
  end

  // Give the background addresses registers of their own, because they drive
  // the address pins of every background macro. The keep attribute stops
  // synthesis from joining them with the equal tag registers.
  (* keep *)
  reg [WORD_AW-1:0] bg_rd_addr_reg;
  (* keep *)
  reg [WORD_AW-1:0] bg_wr_addr_reg;

  always @(posedge clk) begin
    in_tag_reg     <= point_tag;
    in_x_reg       <= prof_data;
    bg_rd_addr_reg <= point_word;
  end

  wire               bg_rd_en;
  wire [WORD_AW-1:0] bg_rd_addr;
  wire [ WORD_W-1:0] bg_rd_data;
  wire               bg_wr_en;
  wire [WORD_AW-1:0] bg_wr_addr;
  wire [ WORD_W-1:0] bg_wr_data;
  wire               bg_hold_valid;

  assign bg_rd_en   = bg_rd_en_reg;
  assign bg_rd_addr = bg_rd_addr_reg;

  brk_clutter_store #(
      .DEPTH (WORD_DEPTH),
      .ADDR_W(WORD_AW),
      .WORD_W(WORD_W)
  ) u_background (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (bg_rd_en),
      .rd_addr   (bg_rd_addr),
      .rd_data   (bg_rd_data),
      .wr_en     (bg_wr_en),
      .wr_addr   (bg_wr_addr),
      .wr_data   (bg_wr_data),
      .hold_valid(bg_hold_valid)
  );

  // Wait for the background
  reg                wait1_valid_reg;
  reg [   TAG_W-1:0] wait1_tag_reg;
  reg [2*PROF_W-1:0] wait1_x_reg;
  reg                wait2_valid_reg;
  reg [   TAG_W-1:0] wait2_tag_reg;
  reg [2*PROF_W-1:0] wait2_x_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait1_valid_reg <= 1'b0;
      wait2_valid_reg <= 1'b0;
    end else begin
      wait1_valid_reg <= in_valid_reg;
      wait2_valid_reg <= wait1_valid_reg;
    end
  end

  always @(posedge clk) begin
    wait1_tag_reg <= in_tag_reg;
    wait1_x_reg   <= in_x_reg;
    wait2_tag_reg <= wait1_tag_reg;
    wait2_x_reg   <= wait1_x_reg;
  end

  // Lane b takes its half of the word one cycle after lane a. The RAM output
  // still holds the word then, because a read issued with lane b's own cycle
  // 1 lands one cycle later.
  wire [2*BG_W-1:0] bg_lane;

  assign bg_lane = wait2_tag_reg[TG_LANE] ? bg_rd_data[2*BG_W+:2*BG_W] : bg_rd_data[0+:2*BG_W];

  // Difference stage: e = x - floor(G / 1024) and (1024 x - G) / 16
  reg                 diff_valid_reg;
  reg  [   TAG_W-1:0] diff_tag_reg;
  reg  [ 2*ERR_W-1:0] diff_err_reg;
  reg  [2*DIFF_W-1:0] diff_delta_reg;
  reg  [  2*BG_W-1:0] diff_bg_reg;

  wire [ 2*ERR_W-1:0] err_next;
  wire [2*DIFF_W-1:0] delta_next;
  wire [  2*BG_W-1:0] bg_next;

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_diff
      wire [PROF_W-1:0] x = wait2_x_reg[part*PROF_W+:PROF_W];
      wire [BG_W-1:0] bg = bg_lane[part*BG_W+:BG_W];
      wire [BG_HIGH_W-1:0] bg_high = bg[BG_W-1:BG_FRAC];
      wire [BG_FRAC-1:0] bg_frac = bg[BG_FRAC-1:0];
      wire frac_borrow = |bg_frac;
      wire frac_low_zero = ~|bg_frac[SHIFT_MIN-1:0];
      wire [DIFF_LOW_W-1:0] frac_neg_high =
          ~bg_frac[BG_FRAC-1:SHIFT_MIN] + {{(DIFF_LOW_W - 1) {1'b0}}, frac_low_zero};
      wire [ERR_W-1:0] x_ext = {x[PROF_W-1], x};
      wire [ERR_W-1:0] bg_high_ext = {bg_high[BG_HIGH_W-1], bg_high};
      wire [ERR_W-1:0] err = x_ext + ~bg_high_ext + {{PROF_W{1'b0}}, 1'b1};
      wire [ERR_W-1:0] delta_high = x_ext + ~bg_high_ext + {{PROF_W{1'b0}}, ~frac_borrow};

      assign err_next[part*ERR_W+:ERR_W] = err;
      assign delta_next[part*DIFF_W+:DIFF_W] = {delta_high, frac_neg_high};
      assign bg_next[part*BG_W+:BG_W] = wait2_tag_reg[TG_SEED] ? {x, {BG_FRAC{1'b0}}} : bg;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_reg <= 1'b0;
    end else begin
      diff_valid_reg <= wait2_valid_reg;
    end
  end

  always @(posedge clk) begin
    diff_tag_reg   <= wait2_tag_reg;
    diff_err_reg   <= err_next;
    diff_delta_reg <= delta_next;
    diff_bg_reg    <= bg_next;
  end

  // Output stage: y = SAT(e, 24), step = floor((1024 x - G) / 2^s)
  reg                 out_valid_reg;
  reg  [   TAG_W-1:0] out_tag_reg;
  reg  [2*PROF_W-1:0] out_y_reg;
  reg  [2*DIFF_W-1:0] out_step_reg;
  reg  [  2*BG_W-1:0] out_bg_reg;

  wire [2*PROF_W-1:0] y_next;
  wire [2*DIFF_W-1:0] step_next;
  wire                diff_seed = diff_tag_reg[TG_SEED];
  wire [ SHIFT_W-1:0] diff_shift = diff_tag_reg[TG_SHIFT_LSB+:SHIFT_W];

  generate
    for (part = 0; part < 2; part = part + 1) begin : g_out
      wire [ERR_W-1:0] err = diff_err_reg[part*ERR_W+:ERR_W];
      wire [DIFF_W-1:0] delta = diff_delta_reg[part*DIFF_W+:DIFF_W];
      wire clipped = err[ERR_W-1] ^ err[ERR_W-2];
      wire [PROF_W-1:0] y_sat = clipped ? {err[ERR_W-1], {(PROF_W - 1) {~err[ERR_W-1]}}} :
          err[PROF_W-1:0];
      wire [DIFF_W-1:0] step = $unsigned($signed(delta) >>> diff_shift);

      assign y_next[part*PROF_W+:PROF_W]    = diff_seed ? {PROF_W{1'b0}} : y_sat;
      assign step_next[part*DIFF_W+:DIFF_W] = diff_seed ? {DIFF_W{1'b0}} : step;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= diff_valid_reg;
    end
  end

  always @(posedge clk) begin
    out_tag_reg  <= diff_tag_reg;
    out_y_reg    <= y_next;
    out_step_reg <= step_next;
    out_bg_reg   <= diff_bg_reg;
  end

  assign cv_done = out_valid_reg & out_tag_reg[TG_LAST];

  // Background update, low half then high half
  localparam BG_TOP_W = BG_W - BG_SPLIT;

  reg                   upd1_valid_reg;
  reg                   upd1_lane_reg;
  reg  [   WORD_AW-1:0] upd1_addr_reg;
  reg  [2*BG_SPLIT-1:0] upd1_low_reg;
  reg  [           1:0] upd1_carry_reg;
  reg  [2*BG_TOP_W-1:0] upd1_bg_top_reg;
  reg  [2*BG_TOP_W-1:0] upd1_step_top_reg;
  reg                   upd2_valid_reg;
  reg                   upd2_lane_reg;
  reg  [    2*BG_W-1:0] upd2_bg_reg;
  reg  [    2*BG_W-1:0] lane_a_bg_reg;

  wire [2*BG_SPLIT-1:0] upd1_low_next;
  wire [           1:0] upd1_carry_next;
  wire [2*BG_TOP_W-1:0] upd1_step_top_next;
  wire [    2*BG_W-1:0] upd2_bg_next;

  generate
    for (part = 0; part < 2; part = part + 1) begin : g_update
      wire [BG_SPLIT-1:0] bg_low = out_bg_reg[part*BG_W+:BG_SPLIT];
      wire [DIFF_W-1:0] step = out_step_reg[part*DIFF_W+:DIFF_W];
      wire [BG_W-1:0] step_ext = {{(BG_W - DIFF_W) {step[DIFF_W-1]}}, step};
      wire [BG_SPLIT:0] low_sum = {1'b0, bg_low} + {1'b0, step_ext[BG_SPLIT-1:0]};
      wire [BG_TOP_W-1:0] top_sum = upd1_bg_top_reg[part*BG_TOP_W+:BG_TOP_W] +
          upd1_step_top_reg[part*BG_TOP_W+:BG_TOP_W] +
          {{(BG_TOP_W - 1) {1'b0}}, upd1_carry_reg[part]};

      assign upd1_low_next[part*BG_SPLIT+:BG_SPLIT] = low_sum[BG_SPLIT-1:0];
      assign upd1_carry_next[part] = low_sum[BG_SPLIT];
      assign upd1_step_top_next[part*BG_TOP_W+:BG_TOP_W] = step_ext[BG_W-1:BG_SPLIT];
      assign upd2_bg_next[part*BG_W+:BG_W] = {top_sum, upd1_low_reg[part*BG_SPLIT+:BG_SPLIT]};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      upd1_valid_reg <= 1'b0;
      upd2_valid_reg <= 1'b0;
    end else begin
      upd1_valid_reg <= out_valid_reg;
      upd2_valid_reg <= upd1_valid_reg;
    end
  end

  always @(posedge clk) begin
    upd1_lane_reg <= out_tag_reg[TG_LANE];
    upd1_addr_reg <= {out_tag_reg[TG_ADDR_LSB+BIN_W+1+:CH_W-1], out_tag_reg[TG_ADDR_LSB+:BIN_W]};
    upd1_low_reg <= upd1_low_next;
    upd1_carry_reg <= upd1_carry_next;
    upd1_bg_top_reg <= {out_bg_reg[BG_W+BG_SPLIT+:BG_TOP_W], out_bg_reg[BG_SPLIT+:BG_TOP_W]};
    upd1_step_top_reg <= upd1_step_top_next;
    upd2_lane_reg <= upd1_lane_reg;
    bg_wr_addr_reg <= upd1_addr_reg;
    upd2_bg_reg <= upd2_bg_next;
  end

  // Hold lane a's new background for the word write at lane b
  always @(posedge clk) begin
    if (upd2_valid_reg & ~upd2_lane_reg) lane_a_bg_reg <= upd2_bg_reg;
  end

  assign bg_wr_en   = upd2_valid_reg & upd2_lane_reg;
  assign bg_wr_addr = bg_wr_addr_reg;
  assign bg_wr_data = {upd2_bg_reg, lane_a_bg_reg};

  // Channel-vector memory, read by the beamformer and the tracker. The group
  // ownership keeps their reads out of the write cycles, so the one port
  // serves both; a write would take it.
  wire             cv_rd_en = bf_cv_rd_en | trk_cv_rd_en;
  wire [CV_AW-1:0] cv_rd_addr = bf_cv_rd_en ? bf_cv_rd_addr : trk_cv_rd_addr;

  wire             cv_wr_en = out_valid_reg;
  wire [CV_AW-1:0] cv_wr_addr = out_tag_reg[TG_ADDR_LSB+:CV_AW];
  wire             cv_port_en = cv_wr_en | cv_rd_en;
  wire [CV_AW-1:0] cv_port_addr = cv_wr_en ? cv_wr_addr : cv_rd_addr;

  brk_ram_1p #(
      .DEPTH(NUM_CH * NUM_BINS),
      .WIDTH(2 * PROF_W)
  ) u_channel_vectors (
      .clk    (clk),
      .en     (cv_port_en),
      .we     (cv_wr_en),
      .addr   (cv_port_addr),
      .wr_data(out_y_reg),
      .rd_data(cv_rd_data)
  );

  // Hop power
  wire               power_rd_en;
  wire               power_rd_bank;
  wire [  BIN_W-1:0] power_rd_addr;
  wire [POWER_W-1:0] power_rd_data;
  wire               power_wr_valid;
  wire               power_wr_bank;
  wire [  BIN_W-1:0] power_wr_addr;
  wire [POWER_W-1:0] power_wr_data;
  wire               power_wr_last;
  wire               power_busy;

  brk_clutter_power #(
      .BIN_W(BIN_W)
  ) u_power (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (out_valid_reg),
      .in_y       (out_y_reg),
      .in_lane    (out_tag_reg[TG_LANE]),
      .in_bin     (out_tag_reg[TG_ADDR_LSB+:BIN_W]),
      .in_bank    (out_tag_reg[TG_BANK]),
      .in_fresh   (out_tag_reg[TG_FRESH]),
      .in_last    (out_tag_reg[TG_LAST]),
      .old_rd_en  (power_rd_en),
      .old_rd_bank(power_rd_bank),
      .old_rd_addr(power_rd_addr),
      .old_rd_data(power_rd_data),
      .wr_valid   (power_wr_valid),
      .wr_bank    (power_wr_bank),
      .wr_addr    (power_wr_addr),
      .wr_data    (power_wr_data),
      .wr_last    (power_wr_last),
      .busy       (power_busy)
  );

  // Two banks by hop parity; the tracker reads the bank the filter is not using.
  // Give each bank at least 256 words, so that the RAM wrapper maps it to the
  // 256x64 RAM. The 128-word macros have their pins on a 0.144 um pitch, as
  // the register files that the router could not reach without shorts.
  localparam HP_DEPTH = (NUM_BINS < 256) ? 256 : NUM_BINS;
  localparam HP_AW = $clog2(HP_DEPTH);

  wire [          1:0] bank_rd_en;
  wire [  2*HP_AW-1:0] bank_rd_addr;
  wire [2*POWER_W-1:0] bank_rd_data;
  wire [          1:0] bank_hold_valid;
  reg  [          1:0] power_sel_reg;
  reg  [          1:0] track_sel_reg;

  wire [    HP_AW-1:0] hp_wr_addr;

  generate
    if (HP_AW > BIN_W) begin : g_hp_pad
      assign hp_wr_addr = {{(HP_AW - BIN_W) {1'b0}}, power_wr_addr};
    end else begin : g_hp_full
      assign hp_wr_addr = power_wr_addr;
    end
  endgenerate

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      localparam [0:0] BANK_ID = bank;
      wire power_hit = power_rd_en & (power_rd_bank == BANK_ID);
      wire track_hit = hp_rd_en & (hp_rd_bank == BANK_ID);
      wire [BIN_W-1:0] bin = power_hit ? power_rd_addr : hp_rd_addr;

      assign bank_rd_en[bank] = power_hit | track_hit;
      if (HP_AW > BIN_W) begin : g_pad
        assign bank_rd_addr[bank*HP_AW+:HP_AW] = {{(HP_AW - BIN_W) {1'b0}}, bin};
      end else begin : g_full
        assign bank_rd_addr[bank*HP_AW+:HP_AW] = bin;
      end

      brk_clutter_store #(
          .DEPTH (HP_DEPTH),
          .ADDR_W(HP_AW),
          .WORD_W(POWER_W)
      ) u_hop_power (
          .clk       (clk),
          .rst_n     (rst_n),
          .rd_en     (bank_rd_en[bank]),
          .rd_addr   (bank_rd_addr[bank*HP_AW+:HP_AW]),
          .rd_data   (bank_rd_data[bank*POWER_W+:POWER_W]),
          .wr_en     (power_wr_valid & (power_wr_bank == BANK_ID)),
          .wr_addr   (hp_wr_addr),
          .wr_data   (power_wr_data),
          .hold_valid(bank_hold_valid[bank])
      );
    end
  endgenerate

  always @(posedge clk) begin
    power_sel_reg <= {power_sel_reg[0], power_rd_bank};
    track_sel_reg <= {track_sel_reg[0], hp_rd_bank};
  end

  assign power_rd_data = power_sel_reg[1] ? bank_rd_data[POWER_W+:POWER_W] :
      bank_rd_data[0+:POWER_W];
  assign hp_rd_data = track_sel_reg[1] ? bank_rd_data[POWER_W+:POWER_W] : bank_rd_data[0+:POWER_W];

  // Chirp done, one cycle after the last channel-vector write or at a gap's turn
  reg              done_valid_reg;
  reg [DESC_W-1:0] done_desc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= desc_pop;
    end
  end

  always @(posedge clk) begin
    if (desc_pop) done_desc_reg <= head_desc;
  end

  assign chirp_done_valid = done_valid_reg;
  assign chirp_done_desc  = done_desc_reg;

  // Hop-power done, once the hop's last power write has landed
  reg              tail_count_reg;
  reg              hp_pending_reg;
  reg              hp_done_reg;
  reg  [HOP_W-1:0] hp_hop_reg;
  reg              hp_last_gap_reg;
  wire             tail_enter = cv_done;
  wire             tail_leave = power_wr_valid & power_wr_last;
  wire             hp_fire = hp_pending_reg & ~tail_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_count_reg <= 1'b0;
      hp_pending_reg <= 1'b0;
      hp_done_reg    <= 1'b0;
    end else begin
      if (tail_enter) tail_count_reg <= 1'b1;
      else if (tail_leave) tail_count_reg <= 1'b0;
      if (done_valid_reg & done_desc_reg[DESC_LAST]) hp_pending_reg <= 1'b1;
      else if (hp_fire) hp_pending_reg <= 1'b0;
      hp_done_reg <= hp_fire;
    end
  end

  always @(posedge clk) begin
    if (done_valid_reg & done_desc_reg[DESC_LAST]) begin
      hp_hop_reg      <= done_desc_reg[DESC_HOP_LSB+:HOP_W];
      hp_last_gap_reg <= done_desc_reg[DESC_SAMPLE_GAP];
    end
  end

  assign hp_done_valid = hp_done_reg;
  assign hp_done_hop = hp_hop_reg;
  assign hp_done_last_gap = hp_last_gap_reg;

  assign busy = head_valid | in_valid_reg | wait1_valid_reg | wait2_valid_reg | diff_valid_reg |
      out_valid_reg | upd1_valid_reg | upd2_valid_reg | bg_hold_valid | power_busy |
      (|bank_hold_valid) | tail_count_reg |
      hp_pending_reg | done_valid_reg | hp_done_reg;

endmodule
