// Bracken-RSP column bin power

module brk_stft_power (
    input  wire        clk,
    input  wire [22:0] real_part,
    input  wire [22:0] imag_part,
    input  wire [ 3:0] shift,
    output wire [31:0] power
);

  // Each part splits into a signed high half and a 12-bit low half
  localparam LOW_W = 12;
  localparam HIGH_W = 11;
  localparam SHIFT_W = 4;
  localparam HALF_W = 15;
  localparam WIDE_W = 47;
  localparam POWER_W = 32;

  // Stage 1: partial products
  wire signed [    LOW_W:0] real_high;
  wire signed [    LOW_W:0] imag_high;
  wire signed [       20:0] real_high_sq;
  wire signed [       20:0] imag_high_sq;
  wire        [  LOW_W-1:0] real_low;
  wire        [  LOW_W-1:0] imag_low;
  reg         [       23:0] real_low_sq_reg;
  reg         [       23:0] imag_low_sq_reg;
  reg signed  [       22:0] real_cross_reg;
  reg signed  [       22:0] imag_cross_reg;
  reg         [       20:0] real_high_sq_reg;
  reg         [       20:0] imag_high_sq_reg;
  reg         [SHIFT_W-1:0] shift_1_reg;
  reg         [ HALF_W-1:0] half_1_reg;
  wire        [ HALF_W-1:0] half_word;

  assign real_high = $signed({{(LOW_W + 1 - HIGH_W) {real_part[22]}}, real_part[22:LOW_W]});
  assign imag_high = $signed({{(LOW_W + 1 - HIGH_W) {imag_part[22]}}, imag_part[22:LOW_W]});
  assign real_high_sq = real_high * real_high;
  assign imag_high_sq = imag_high * imag_high;
  assign real_low = real_part[LOW_W-1:0];
  assign imag_low = imag_part[LOW_W-1:0];
  assign half_word = {{(HALF_W - 1) {1'b0}}, shift != {SHIFT_W{1'b0}}} << (shift - 1'b1);

  always @(posedge clk) begin
    real_low_sq_reg  <= real_low * real_low;
    imag_low_sq_reg  <= imag_low * imag_low;
    real_cross_reg   <= real_high * $signed({1'b0, real_low});
    imag_cross_reg   <= imag_high * $signed({1'b0, imag_low});
    real_high_sq_reg <= $unsigned(real_high_sq);
    imag_high_sq_reg <= $unsigned(imag_high_sq);
    shift_1_reg      <= shift;
    half_1_reg       <= half_word;
  end

  // Stage 2: add the real and imaginary terms of equal weight
  reg        [       24:0] low_sum_reg;
  reg signed [       23:0] cross_sum_reg;
  reg        [       21:0] high_sum_reg;
  reg        [SHIFT_W-1:0] shift_2_reg;
  reg        [ HALF_W-1:0] half_2_reg;

  always @(posedge clk) begin
    shift_2_reg <= shift_1_reg;
    half_2_reg <= half_1_reg;
    low_sum_reg <= {1'b0, real_low_sq_reg} + {1'b0, imag_low_sq_reg};
    cross_sum_reg <= $signed(
        {real_cross_reg[22], real_cross_reg}
    ) + $signed(
        {imag_cross_reg[22], imag_cross_reg}
    );
    high_sum_reg <= {1'b0, real_high_sq_reg} + {1'b0, imag_high_sq_reg};
  end

  // Stage 3: bits 23 to 0 with half an output step added
  wire [25:0] low_word;
  reg [23:0] low_reg;
  reg [1:0] carry_reg;
  reg [21:0] high_reg;
  reg [12:0] cross_high_reg;
  reg [SHIFT_W-1:0] shift_3_reg;

  assign low_word = {2'd0, low_sum_reg[23:0]} + {2'd0, cross_sum_reg[10:0], 13'd0} +
      {11'd0, half_2_reg};

  always @(posedge clk) begin
    low_reg        <= low_word[23:0];
    carry_reg      <= low_word[25:24] + {1'b0, low_sum_reg[24]};
    high_reg       <= high_sum_reg;
    cross_high_reg <= cross_sum_reg[23:11];
    shift_3_reg    <= shift_2_reg;
  end

  // Stage 4: sum the high bits and detect a tie
  wire [ HALF_W-1:0] drop_mask;
  reg  [       21:0] high_sum2_reg;
  reg  [       23:0] low_2_reg;
  reg                tie_reg;
  reg  [SHIFT_W-1:0] shift_4_reg;

  assign drop_mask = ~({HALF_W{1'b1}} << shift_3_reg);

  always @(posedge clk) begin
    high_sum2_reg <= high_reg + {{9{cross_high_reg[12]}}, cross_high_reg} + {20'd0, carry_reg};
    low_2_reg <= low_reg;
    tie_reg       <= (shift_3_reg != {SHIFT_W{1'b0}}) &&
        ((low_reg[HALF_W-1:0] & drop_mask) == {HALF_W{1'b0}});
    shift_4_reg <= shift_3_reg;
  end

  // Stage 5: shift, and clear bit 0 after a tie
  // The half step added in stage 3 has already rounded a tie up. An odd result
  // is brought back to even by clearing bit 0, which needs no carry.
  wire [ WIDE_W-1:0] wide;
  wire [POWER_W-1:0] kept;
  reg  [POWER_W-1:0] power_reg;

  assign wide = {1'b0, high_sum2_reg, low_2_reg};
  assign kept = wide[{2'b00, shift_4_reg}+:POWER_W];

  always @(posedge clk) begin
    power_reg <= {kept[POWER_W-1:1], kept[0] & ~tie_reg};
  end

  assign power = power_reg;

endmodule
