// Bracken-RSP beamformer channel coefficients

module brk_bf_coef #(
    parameter NUM_TX = 2
) (
    input  wire                        clk,
    input  wire [$clog2(4*NUM_TX)-1:0] angle,
    input  wire [$clog2(4*NUM_TX)-1:0] channel,
    input  wire [                 6:0] velocity,
    input  wire                        negate,
    output reg  [                31:0] coef
);

  localparam NUM_CH = 4 * NUM_TX;
  localparam FRAC = 14;
  localparam HIGH_W = 16;
  localparam [15:0] UNITY = 16'sd16384;

  wire       [      31:0] steer_data;
  wire       [      31:0] corr_data;

  // Product stage
  reg                     negate_0_reg;
  reg signed [      31:0] prod_rr_reg;
  reg signed [      31:0] prod_ii_reg;
  reg signed [      31:0] prod_ri_reg;
  reg signed [      31:0] prod_ir_reg;
  reg                     negate_1_reg;

  // Low sum stage
  reg        [    FRAC:0] re_low_reg;
  reg        [    FRAC:0] im_low_reg;
  reg        [HIGH_W-1:0] rr_high_reg;
  reg        [HIGH_W-1:0] ii_high_reg;
  reg        [HIGH_W-1:0] ri_high_reg;
  reg        [HIGH_W-1:0] ir_high_reg;
  reg                     negate_2_reg;

  // High sum stage
  reg        [HIGH_W-1:0] re_high_reg;
  reg        [HIGH_W-1:0] im_high_reg;
  reg        [  FRAC-1:0] re_frac_reg;
  reg        [  FRAC-1:0] im_frac_reg;
  reg                     negate_3_reg;

  // Rounding stage
  reg        [      15:0] re_round_reg;
  reg        [      15:0] im_round_reg;
  reg                     negate_4_reg;

  wire                    re_round_up;
  wire                    im_round_up;
  wire       [HIGH_W-1:0] re_rounded;
  wire       [HIGH_W-1:0] im_rounded;

  // Steering weight for every channel
  brk_rom_steer #(
      .CHANNELS(NUM_CH)
  ) u_rom_steer (
      .clk    (clk),
      .angle  (angle),
      .channel(channel),
      .data   (steer_data)
  );

  // TX1 correction, unity for TX0 channels and the small build
  generate
    if (NUM_TX == 2) begin : g_corr
      brk_rom_corr u_rom_corr (
          .clk     (clk),
          .velocity(velocity),
          .data    (corr_data)
      );
    end else begin : g_no_corr
      wire unused_velocity = ^velocity;
      assign corr_data = {16'd0, UNITY};
    end
  endgenerate

  // Delay the bin sign with the tables
  always @(posedge clk) begin
    negate_0_reg <= negate;
  end

  // Form the four partial products
  always @(posedge clk) begin
    prod_rr_reg  <= $signed(steer_data[15:0]) * $signed(corr_data[15:0]);
    prod_ii_reg  <= $signed(steer_data[31:16]) * $signed(corr_data[31:16]);
    prod_ri_reg  <= $signed(steer_data[15:0]) * $signed(corr_data[31:16]);
    prod_ir_reg  <= $signed(steer_data[31:16]) * $signed(corr_data[15:0]);
    negate_1_reg <= negate_0_reg;
  end

  // Keep the high parts modulo 2^16, because every coefficient fits in 16 bits
  wire unused_product_msbs = ^{
    prod_rr_reg[31:FRAC+HIGH_W],
    prod_ii_reg[31:FRAC+HIGH_W],
    prod_ri_reg[31:FRAC+HIGH_W],
    prod_ir_reg[31:FRAC+HIGH_W]
  };

  // Add the fraction bits, carry kept for the high part
  always @(posedge clk) begin
    re_low_reg   <= {1'b0, prod_rr_reg[FRAC-1:0]} + {1'b0, ~prod_ii_reg[FRAC-1:0]} + 1'b1;
    im_low_reg   <= {1'b0, prod_ri_reg[FRAC-1:0]} + {1'b0, prod_ir_reg[FRAC-1:0]};
    rr_high_reg  <= prod_rr_reg[FRAC+HIGH_W-1:FRAC];
    ii_high_reg  <= prod_ii_reg[FRAC+HIGH_W-1:FRAC];
    ri_high_reg  <= prod_ri_reg[FRAC+HIGH_W-1:FRAC];
    ir_high_reg  <= prod_ir_reg[FRAC+HIGH_W-1:FRAC];
    negate_2_reg <= negate_1_reg;
  end

  // Add the high parts with the carry
  always @(posedge clk) begin
    re_high_reg  <= rr_high_reg + ~ii_high_reg + {{(HIGH_W - 1) {1'b0}}, re_low_reg[FRAC]};
    im_high_reg  <= ri_high_reg + ir_high_reg + {{(HIGH_W - 1) {1'b0}}, im_low_reg[FRAC]};
    re_frac_reg  <= re_low_reg[FRAC-1:0];
    im_frac_reg  <= im_low_reg[FRAC-1:0];
    negate_3_reg <= negate_2_reg;
  end

  // Round to nearest even
  assign re_round_up = re_frac_reg[FRAC-1] & ((|re_frac_reg[FRAC-2:0]) | re_high_reg[0]);
  assign im_round_up = im_frac_reg[FRAC-1] & ((|im_frac_reg[FRAC-2:0]) | im_high_reg[0]);
  assign re_rounded  = re_high_reg + {{(HIGH_W - 1) {1'b0}}, re_round_up};
  assign im_rounded  = im_high_reg + {{(HIGH_W - 1) {1'b0}}, im_round_up};

  always @(posedge clk) begin
    re_round_reg <= re_rounded;
    im_round_reg <= im_rounded;
    negate_4_reg <= negate_3_reg;
  end

  // Apply the bin sign
  always @(posedge clk) begin
    if (negate_4_reg) begin
      coef <= {~im_round_reg + 16'd1, ~re_round_reg + 16'd1};
    end else begin
      coef <= {im_round_reg, re_round_reg};
    end
  end

endmodule
