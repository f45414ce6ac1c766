// Bracken-RSP hop-power accumulation

`include "brk_widths.vh"

module brk_clutter_power #(
    parameter BIN_W = 8
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        in_valid,
    input  wire [`BRK_PROF_DATA_W-1:0] in_y,
    input  wire                        in_lane,
    input  wire [           BIN_W-1:0] in_bin,
    input  wire                        in_bank,
    input  wire                        in_fresh,
    input  wire                        in_last,
    output wire                        old_rd_en,
    output wire                        old_rd_bank,
    output wire [           BIN_W-1:0] old_rd_addr,
    input  wire [    `BRK_POWER_W-1:0] old_rd_data,
    output wire                        wr_valid,
    output wire                        wr_bank,
    output wire [           BIN_W-1:0] wr_addr,
    output wire [    `BRK_POWER_W-1:0] wr_data,
    output wire                        wr_last,
    output wire                        busy
);

  localparam PART_W = 24;
  localparam HALF_W = 12;
  localparam CROSS_SHIFT = 13;
  localparam POWER_W = 56;
  localparam LANE_POWER_W = 48;

  // Control carried down the pipeline
  localparam CT_BIN_LSB = 0;
  localparam CT_BANK = BIN_W;
  localparam CT_FRESH = BIN_W + 1;
  localparam CT_LANE = BIN_W + 2;
  localparam CT_LAST = BIN_W + 3;
  localparam CTRL_W = BIN_W + 4;

  wire [CTRL_W-1:0] in_ctrl;

  assign in_ctrl = {in_last, in_lane, in_fresh, in_bank, in_bin};

  // Stage 1: magnitudes
  reg               mag_valid_reg;
  reg  [CTRL_W-1:0] mag_ctrl_reg;
  reg  [PART_W-1:0] mag_re_reg;
  reg  [PART_W-1:0] mag_im_reg;

  wire [PART_W-1:0] y_re = in_y[PART_W-1:0];
  wire [PART_W-1:0] y_im = in_y[2*PART_W-1:PART_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      mag_valid_reg <= 1'b0;
    end else begin
      mag_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    mag_ctrl_reg <= in_ctrl;
    mag_re_reg   <= y_re[PART_W-1] ? (~y_re + 1'b1) : y_re;
    mag_im_reg   <= y_im[PART_W-1] ? (~y_im + 1'b1) : y_im;
  end

  // Stage 2: products of m = a 2^12 + b by the 6-bit halves of their second factor
  localparam SPLIT = 6;
  localparam PIECE_W = HALF_W + SPLIT;

  reg                  part_valid_reg;
  reg  [   CTRL_W-1:0] part_ctrl_reg;
  reg  [6*PIECE_W-1:0] part_low_reg;
  reg  [6*PIECE_W-1:0] part_high_reg;

  wire [   HALF_W-1:0] high_re = mag_re_reg[PART_W-1:HALF_W];
  wire [   HALF_W-1:0] low_re = mag_re_reg[HALF_W-1:0];
  wire [   HALF_W-1:0] high_im = mag_im_reg[PART_W-1:HALF_W];
  wire [   HALF_W-1:0] low_im = mag_im_reg[HALF_W-1:0];

  // Factors in the order a^2, ab, b^2 of the real part, then of the imaginary part
  wire [ 6*HALF_W-1:0] left = {low_im, high_im, high_im, low_re, high_re, high_re};
  wire [ 6*HALF_W-1:0] right = {low_im, low_im, high_im, low_re, low_re, high_re};

  always @(posedge clk) begin
    if (!rst_n) begin
      part_valid_reg <= 1'b0;
    end else begin
      part_valid_reg <= mag_valid_reg;
    end
  end

  always @(posedge clk) begin
    part_ctrl_reg <= mag_ctrl_reg;
  end

  // Stage 3: join the halves of each product
  reg                prod_valid_reg;
  reg [  CTRL_W-1:0] prod_ctrl_reg;
  reg [6*PART_W-1:0] product_reg;

  genvar term;
  generate
    for (term = 0; term < 6; term = term + 1) begin : g_term
      wire [ HALF_W-1:0] x = left[term*HALF_W+:HALF_W];
      wire [ HALF_W-1:0] y = right[term*HALF_W+:HALF_W];
      wire [PIECE_W-1:0] low = part_low_reg[term*PIECE_W+:PIECE_W];
      wire [PIECE_W-1:0] high = part_high_reg[term*PIECE_W+:PIECE_W];

      always @(posedge clk) begin
        part_low_reg[term*PIECE_W+:PIECE_W] <= {{SPLIT{1'b0}}, x} * {{HALF_W{1'b0}}, y[SPLIT-1:0]};
        part_high_reg[term*PIECE_W+:PIECE_W] <= {{SPLIT{1'b0}}, x} *
            {{HALF_W{1'b0}}, y[HALF_W-1:SPLIT]};
        product_reg[term*PART_W+:PART_W] <= {high, {SPLIT{1'b0}}} + {{SPLIT{1'b0}}, low};
      end
    end
  endgenerate

  wire [PART_W-1:0] high_sq_re = product_reg[0*PART_W+:PART_W];
  wire [PART_W-1:0] cross_re = product_reg[1*PART_W+:PART_W];
  wire [PART_W-1:0] low_sq_re = product_reg[2*PART_W+:PART_W];
  wire [PART_W-1:0] high_sq_im = product_reg[3*PART_W+:PART_W];
  wire [PART_W-1:0] cross_im = product_reg[4*PART_W+:PART_W];
  wire [PART_W-1:0] low_sq_im = product_reg[5*PART_W+:PART_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_valid_reg <= 1'b0;
    end else begin
      prod_valid_reg <= part_valid_reg;
    end
  end

  always @(posedge clk) begin
    prod_ctrl_reg <= part_ctrl_reg;
  end

  // Stage 4: sum like terms of both parts
  reg               sum_valid_reg;
  reg  [CTRL_W-1:0] sum_ctrl_reg;
  reg  [PART_W-1:0] low_sum_reg;
  reg               low_carry_reg;
  reg  [PART_W-1:0] high_sq_re_d_reg;
  reg  [PART_W-1:0] high_sq_im_d_reg;
  reg  [PART_W-1:0] cross_sum_reg;

  wire [  PART_W:0] low_sum_next = {1'b0, low_sq_re} + {1'b0, low_sq_im};

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= prod_valid_reg;
    end
  end

  always @(posedge clk) begin
    sum_ctrl_reg     <= prod_ctrl_reg;
    low_sum_reg      <= low_sum_next[PART_W-1:0];
    low_carry_reg    <= low_sum_next[PART_W];
    high_sq_re_d_reg <= high_sq_re;
    high_sq_im_d_reg <= high_sq_im;
    cross_sum_reg    <= cross_re + cross_im;
  end

  // Stage 5: add the cross term into the low word, high squares together
  reg fold_valid_reg;
  reg [CTRL_W-1:0] fold_ctrl_reg;
  reg [PART_W-1:0] fold_low_reg;
  reg fold_carry_reg;
  reg [PART_W-1:0] fold_high_reg;
  reg [CROSS_SHIFT-1:0] cross_high_reg;

  wire [PART_W:0] fold_low_next =
      {1'b0, low_sum_reg} + {1'b0, cross_sum_reg[PART_W-CROSS_SHIFT-1:0], {CROSS_SHIFT{1'b0}}};

  always @(posedge clk) begin
    if (!rst_n) begin
      fold_valid_reg <= 1'b0;
    end else begin
      fold_valid_reg <= sum_valid_reg;
    end
  end

  always @(posedge clk) begin
    fold_ctrl_reg  <= sum_ctrl_reg;
    fold_low_reg   <= fold_low_next[PART_W-1:0];
    fold_carry_reg <= fold_low_next[PART_W];
    fold_high_reg  <= high_sq_re_d_reg + high_sq_im_d_reg + {{(PART_W - 1) {1'b0}}, low_carry_reg};
    cross_high_reg <= cross_sum_reg[PART_W-1:PART_W-CROSS_SHIFT];
  end

  // Stage 6: lane power yr^2 + yi^2
  reg                    lane_valid_reg;
  reg [      CTRL_W-1:0] lane_ctrl_reg;
  reg [LANE_POWER_W-1:0] lane_power_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_reg <= 1'b0;
    end else begin
      lane_valid_reg <= fold_valid_reg;
    end
  end

  always @(posedge clk) begin
    lane_ctrl_reg <= fold_ctrl_reg;
    lane_power_reg[PART_W-1:0] <= fold_low_reg;
    lane_power_reg[LANE_POWER_W-1:PART_W] <= fold_high_reg +
        {{(PART_W - CROSS_SHIFT) {1'b0}}, cross_high_reg} +
        {{(PART_W - 1) {1'b0}}, fold_carry_reg};
  end

  // Hold lane a until lane b of the same bin arrives
  reg  [LANE_POWER_W-1:0] lane_a_power_reg;
  wire                    lane_is_b = lane_ctrl_reg[CT_LANE];
  wire                    pair_ready = lane_valid_reg & lane_is_b;

  always @(posedge clk) begin
    if (lane_valid_reg & ~lane_is_b) lane_a_power_reg <= lane_power_reg;
  end

  // Read the stored sum two cycles ahead of its use
  assign old_rd_en   = fold_valid_reg & fold_ctrl_reg[CT_LANE] & ~fold_ctrl_reg[CT_FRESH];
  assign old_rd_bank = fold_ctrl_reg[CT_BANK];
  assign old_rd_addr = fold_ctrl_reg[CT_BIN_LSB+:BIN_W];

  // Stage 7: low half of the pair sum
  reg pair_valid_reg;
  reg [CTRL_W-1:0] pair_ctrl_reg;
  reg [PART_W-1:0] pair_low_reg;
  reg pair_carry_reg;
  reg [PART_W-1:0] pair_high_a_reg;
  reg [PART_W-1:0] pair_high_b_reg;

  wire [PART_W:0] pair_low_next =
      {1'b0, lane_a_power_reg[PART_W-1:0]} + {1'b0, lane_power_reg[PART_W-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= pair_ready;
    end
  end

  always @(posedge clk) begin
    pair_ctrl_reg   <= lane_ctrl_reg;
    pair_low_reg    <= pair_low_next[PART_W-1:0];
    pair_carry_reg  <= pair_low_next[PART_W];
    pair_high_a_reg <= lane_a_power_reg[LANE_POWER_W-1:PART_W];
    pair_high_b_reg <= lane_power_reg[LANE_POWER_W-1:PART_W];
  end

  // Stage 8: high half of the pair sum, low word of the total
  reg                     acc1_valid_reg;
  reg  [      CTRL_W-1:0] acc1_ctrl_reg;
  reg  [        PART_W:0] acc1_pair_high_reg;
  reg  [      PART_W-1:0] acc1_low_reg;
  reg                     acc1_carry_reg;
  reg  [POWER_W-1:PART_W] acc1_old_high_reg;

  wire [     POWER_W-1:0] old_sum = pair_ctrl_reg[CT_FRESH] ? {POWER_W{1'b0}} : old_rd_data;
  wire [        PART_W:0] acc1_low_next = {1'b0, old_sum[PART_W-1:0]} + {1'b0, pair_low_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      acc1_valid_reg <= 1'b0;
    end else begin
      acc1_valid_reg <= pair_valid_reg;
    end
  end

  always @(posedge clk) begin
    acc1_ctrl_reg <= pair_ctrl_reg;
    acc1_pair_high_reg <= {1'b0, pair_high_a_reg} + {1'b0, pair_high_b_reg} +
        {{PART_W{1'b0}}, pair_carry_reg};
    acc1_low_reg <= acc1_low_next[PART_W-1:0];
    acc1_carry_reg <= acc1_low_next[PART_W];
    acc1_old_high_reg <= old_sum[POWER_W-1:PART_W];
  end

  // Stage 9: middle word of the total
  reg acc2_valid_reg;
  reg [CTRL_W-1:0] acc2_ctrl_reg;
  reg [PART_W-1:0] acc2_low_reg;
  reg [PART_W-1:0] acc2_mid_reg;
  reg acc2_carry_reg;
  reg acc2_pair_top_reg;
  reg [POWER_W-1:2*PART_W] acc2_old_top_reg;

  wire [PART_W:0] acc2_mid_next = {1'b0, acc1_old_high_reg[2*PART_W-1:PART_W]} +
      {1'b0, acc1_pair_high_reg[PART_W-1:0]} + {{PART_W{1'b0}}, acc1_carry_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      acc2_valid_reg <= 1'b0;
    end else begin
      acc2_valid_reg <= acc1_valid_reg;
    end
  end

  always @(posedge clk) begin
    acc2_ctrl_reg     <= acc1_ctrl_reg;
    acc2_low_reg      <= acc1_low_reg;
    acc2_mid_reg      <= acc2_mid_next[PART_W-1:0];
    acc2_carry_reg    <= acc2_mid_next[PART_W];
    acc2_pair_top_reg <= acc1_pair_high_reg[PART_W];
    acc2_old_top_reg  <= acc1_old_high_reg[POWER_W-1:2*PART_W];
  end

  // Stage 10: top byte of the total
  localparam TOP_W = POWER_W - 2 * PART_W;

  reg               acc3_valid_reg;
  reg [ CTRL_W-1:0] acc3_ctrl_reg;
  reg [POWER_W-1:0] acc3_sum_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc3_valid_reg <= 1'b0;
    end else begin
      acc3_valid_reg <= acc2_valid_reg;
    end
  end

  always @(posedge clk) begin
    acc3_ctrl_reg <= acc2_ctrl_reg;
    acc3_sum_reg <= {
      acc2_old_top_reg + {{(TOP_W - 1) {1'b0}}, acc2_pair_top_reg} +
          {{(TOP_W - 1) {1'b0}}, acc2_carry_reg},
      acc2_mid_reg,
      acc2_low_reg
    };
  end

  // Bank write
  assign wr_valid = acc3_valid_reg;
  assign wr_bank = acc3_ctrl_reg[CT_BANK];
  assign wr_addr = acc3_ctrl_reg[CT_BIN_LSB+:BIN_W];
  assign wr_data = acc3_sum_reg;
  assign wr_last = acc3_ctrl_reg[CT_LAST];

  assign busy = mag_valid_reg | part_valid_reg | prod_valid_reg | sum_valid_reg | fold_valid_reg | lane_valid_reg |
      pair_valid_reg | acc1_valid_reg | acc2_valid_reg | acc3_valid_reg;

endmodule
