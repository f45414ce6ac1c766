// Bracken-RSP column bin power

module brk_stft_power (
    input  wire        clk,
    input  wire [22:0] real_part,
    input  wire [22:0] imag_part,
    output wire [31:0] power
);

  // Each part splits into a signed high half and a 12-bit low half
  localparam LOW_W = 12;
  localparam HIGH_W = 11;

  // Stage 1: partial products
  wire signed [  LOW_W:0] real_high;
  wire signed [  LOW_W:0] imag_high;
  wire signed [     20:0] real_high_sq;
  wire signed [     20:0] imag_high_sq;
  wire        [LOW_W-1:0] real_low;
  wire        [LOW_W-1:0] imag_low;
  reg         [     23:0] real_low_sq_reg;
  reg         [     23:0] imag_low_sq_reg;
  reg signed  [     22:0] real_cross_reg;
  reg signed  [     22:0] imag_cross_reg;
  reg         [     20:0] real_high_sq_reg;
  reg         [     20:0] imag_high_sq_reg;

  assign real_high = $signed({{(LOW_W + 1 - HIGH_W) {real_part[22]}}, real_part[22:LOW_W]});
  assign imag_high = $signed({{(LOW_W + 1 - HIGH_W) {imag_part[22]}}, imag_part[22:LOW_W]});
  assign real_high_sq = real_high * real_high;
  assign imag_high_sq = imag_high * imag_high;
  assign real_low = real_part[LOW_W-1:0];
  assign imag_low = imag_part[LOW_W-1:0];

  always @(posedge clk) begin
    real_low_sq_reg  <= real_low * real_low;
    imag_low_sq_reg  <= imag_low * imag_low;
    real_cross_reg   <= real_high * $signed({1'b0, real_low});
    imag_cross_reg   <= imag_high * $signed({1'b0, imag_low});
    real_high_sq_reg <= $unsigned(real_high_sq);
    imag_high_sq_reg <= $unsigned(imag_high_sq);
  end

  // Stage 2: add the real and imaginary terms of equal weight
  reg        [24:0] low_sum_reg;
  reg signed [23:0] cross_sum_reg;
  reg        [21:0] high_sum_reg;

  always @(posedge clk) begin
    low_sum_reg <= {1'b0, real_low_sq_reg} + {1'b0, imag_low_sq_reg};
    cross_sum_reg <= $signed(
        {real_cross_reg[22], real_cross_reg}
    ) + $signed(
        {imag_cross_reg[22], imag_cross_reg}
    );
    high_sum_reg <= {1'b0, real_high_sq_reg} + {1'b0, imag_high_sq_reg};
  end

  // Stage 3: bits 23 to 0, with the rounding decision at bit 14
  wire [24:0] low_word;
  reg  [ 9:0] middle_reg;
  reg         round_reg;
  reg  [ 1:0] carry_reg;
  reg  [21:0] high_reg;
  reg  [12:0] cross_high_reg;

  assign low_word = {1'b0, low_sum_reg[23:0]} + {1'b0, cross_sum_reg[10:0], 13'd0};

  always @(posedge clk) begin
    middle_reg     <= low_word[23:14];
    round_reg      <= low_word[13] & ((|low_word[12:0]) | low_word[14]);
    carry_reg      <= {1'b0, low_word[24]} + {1'b0, low_sum_reg[24]};
    high_reg       <= high_sum_reg;
    cross_high_reg <= cross_sum_reg[23:11];
  end

  // Stage 4: round the middle bits and sum the high bits
  reg [10:0] middle_round_reg;
  reg [21:0] high_sum2_reg;

  always @(posedge clk) begin
    middle_round_reg <= {1'b0, middle_reg} + {10'd0, round_reg};
    high_sum2_reg    <= high_reg + {{9{cross_high_reg[12]}}, cross_high_reg} + {20'd0, carry_reg};
  end

  // Stage 5: carry the rounding into the high bits
  reg [31:0] power_reg;

  always @(posedge clk) begin
    power_reg <= {high_sum2_reg + {21'd0, middle_round_reg[10]}, middle_round_reg[9:0]};
  end

  assign power = power_reg;

endmodule
