// Bracken-RSP beamformer channel coefficients

`include "brk_widths.vh"

module brk_bf_coef #(
    parameter NUM_TX = 2
) (
    input  wire                         clk,
    input  wire [`BRK_CH_W(NUM_TX)-1:0] angle,
    input  wire [`BRK_CH_W(NUM_TX)-1:0] channel,
    input  wire [  `BRK_VELOCITY_W-1:0] velocity,
    input  wire                         negate,
    output reg  [ `BRK_COEF_DATA_W-1:0] coef
);

  localparam NUM_CH = 4 * NUM_TX;
  localparam FRAC = 14;
  localparam HIGH_W = 16;
  localparam WORD_W = 16;
  localparam BYTE_W = 8;
  localparam BYTE_PROD = 2 * BYTE_W + 1;
  localparam BYTE_PAIRS = 4;
  localparam PROD_W = FRAC + HIGH_W;
  localparam UPPER_W = PROD_W - BYTE_W;
  localparam [15:0] UNITY = 16'sd16384;

  // Products, each a steering part times a correction part
  localparam RR = 0;
  localparam II = 1;
  localparam RI = 2;
  localparam IR = 3;
  localparam PRODUCTS = 4;

  wire       [         31:0] steer_data;
  wire       [         31:0] corr_data;

  // Byte product stage
  reg                        negate_0_reg;
  reg signed [BYTE_PROD-1:0] byte_prod_reg[0:PRODUCTS*BYTE_PAIRS-1];
  reg                        negate_1_reg;

  // Product stage, modulo 2^PROD_W
  reg        [   PROD_W-1:0] prod_reg     [           0:PRODUCTS-1];
  reg                        negate_2_reg;

  // Low sum stage
  reg        [       FRAC:0] re_low_reg;
  reg        [       FRAC:0] im_low_reg;
  reg        [   HIGH_W-1:0] rr_high_reg;
  reg        [   HIGH_W-1:0] ii_high_reg;
  reg        [   HIGH_W-1:0] ri_high_reg;
  reg        [   HIGH_W-1:0] ir_high_reg;
  reg                        negate_3_reg;

  // High sum stage
  reg        [   HIGH_W-1:0] re_high_reg;
  reg        [   HIGH_W-1:0] im_high_reg;
  reg        [     FRAC-1:0] re_frac_reg;
  reg        [     FRAC-1:0] im_frac_reg;
  reg                        negate_4_reg;

  // Rounding and sign
  wire                       re_round_up;
  wire                       im_round_up;
  wire       [   HIGH_W-1:0] negate_mask;
  wire       [   HIGH_W-1:0] re_signed;
  wire       [   HIGH_W-1:0] im_signed;

  genvar product;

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
    negate_1_reg <= negate_0_reg;
    negate_2_reg <= negate_1_reg;
  end

  generate
    for (product = 0; product < PRODUCTS; product = product + 1) begin : g_product
      wire        [   WORD_W-1:0] steer_part;
      wire        [   WORD_W-1:0] corr_part;
      wire signed [     BYTE_W:0] steer_low;
      wire signed [     BYTE_W:0] steer_high;
      wire signed [     BYTE_W:0] corr_low;
      wire signed [     BYTE_W:0] corr_high;
      wire        [BYTE_PROD-1:0] low_low;
      wire        [BYTE_PROD-1:0] low_high;
      wire        [BYTE_PROD-1:0] high_low;
      wire        [BYTE_PROD-1:0] high_high;
      wire        [  UPPER_W-1:0] upper;

      // Pick the parts and split them in bytes, the upper bytes signed
      assign steer_part = (product == RR || product == RI) ? steer_data[WORD_W-1:0] :
          steer_data[2*WORD_W-1:WORD_W];
      assign corr_part = (product == RR || product == IR) ? corr_data[WORD_W-1:0] :
          corr_data[2*WORD_W-1:WORD_W];
      assign steer_low = $signed({1'b0, steer_part[BYTE_W-1:0]});
      assign steer_high = $signed({steer_part[WORD_W-1], steer_part[WORD_W-1:BYTE_W]});
      assign corr_low = $signed({1'b0, corr_part[BYTE_W-1:0]});
      assign corr_high = $signed({corr_part[WORD_W-1], corr_part[WORD_W-1:BYTE_W]});

      // Multiply byte by byte
      always @(posedge clk) begin
        byte_prod_reg[BYTE_PAIRS*product]   <= steer_low * corr_low;
        byte_prod_reg[BYTE_PAIRS*product+1] <= steer_low * corr_high;
        byte_prod_reg[BYTE_PAIRS*product+2] <= steer_high * corr_low;
        byte_prod_reg[BYTE_PAIRS*product+3] <= steer_high * corr_high;
      end

      // Add the byte products at their weights, keeping the bits above the fraction modulo 2^16
      // because every coefficient fits in 16 bits
      assign low_low = $unsigned(byte_prod_reg[BYTE_PAIRS*product]);
      assign low_high = $unsigned(byte_prod_reg[BYTE_PAIRS*product+1]);
      assign high_low = $unsigned(byte_prod_reg[BYTE_PAIRS*product+2]);
      assign high_high = $unsigned(byte_prod_reg[BYTE_PAIRS*product+3]);
      assign upper = {
        {(UPPER_W - BYTE_PROD + BYTE_W) {low_low[BYTE_PROD-1]}}, low_low[BYTE_PROD-1:BYTE_W]
      } + {{(UPPER_W - BYTE_PROD) {low_high[BYTE_PROD-1]}}, low_high} +
          {{(UPPER_W - BYTE_PROD) {high_low[BYTE_PROD-1]}}, high_low} +
          {high_high[UPPER_W-BYTE_W-1:0], {BYTE_W{1'b0}}};

      wire unused_high_high = ^high_high[BYTE_PROD-1:UPPER_W-BYTE_W];

      always @(posedge clk) begin
        prod_reg[product] <= {upper, low_low[BYTE_W-1:0]};
      end
    end
  endgenerate

  // Add the fraction bits, carry kept for the high part
  always @(posedge clk) begin
    re_low_reg   <= {1'b0, prod_reg[RR][FRAC-1:0]} + {1'b0, ~prod_reg[II][FRAC-1:0]} + 1'b1;
    im_low_reg   <= {1'b0, prod_reg[RI][FRAC-1:0]} + {1'b0, prod_reg[IR][FRAC-1:0]};
    rr_high_reg  <= prod_reg[RR][PROD_W-1:FRAC];
    ii_high_reg  <= prod_reg[II][PROD_W-1:FRAC];
    ri_high_reg  <= prod_reg[RI][PROD_W-1:FRAC];
    ir_high_reg  <= prod_reg[IR][PROD_W-1:FRAC];
    negate_3_reg <= negate_2_reg;
  end

  // Add the high parts with the carry
  always @(posedge clk) begin
    re_high_reg  <= rr_high_reg + ~ii_high_reg + {{(HIGH_W - 1) {1'b0}}, re_low_reg[FRAC]};
    im_high_reg  <= ri_high_reg + ir_high_reg + {{(HIGH_W - 1) {1'b0}}, im_low_reg[FRAC]};
    re_frac_reg  <= re_low_reg[FRAC-1:0];
    im_frac_reg  <= im_low_reg[FRAC-1:0];
    negate_4_reg <= negate_3_reg;
  end

  // Round to nearest even and apply the bin sign in one increment
  // The negated sum -(h + r) is formed as ~h + ~r, which needs no second carry chain.
  assign re_round_up = re_frac_reg[FRAC-1] & ((|re_frac_reg[FRAC-2:0]) | re_high_reg[0]);
  assign im_round_up = im_frac_reg[FRAC-1] & ((|im_frac_reg[FRAC-2:0]) | im_high_reg[0]);
  assign negate_mask = {HIGH_W{negate_4_reg}};
  assign re_signed   = (re_high_reg ^ negate_mask) +
      {{(HIGH_W - 1) {1'b0}}, re_round_up ^ negate_4_reg};
  assign im_signed   = (im_high_reg ^ negate_mask) +
      {{(HIGH_W - 1) {1'b0}}, im_round_up ^ negate_4_reg};

  always @(posedge clk) begin
    coef <= {im_signed, re_signed};
  end

endmodule
