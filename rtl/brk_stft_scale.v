// Bracken-RSP column sample scaling

module brk_stft_scale (
    input  wire        clk,
    input  wire [39:0] product,
    input  wire [ 5:0] exponent,
    input  wire [ 3:0] shift,
    output wire [15:0] result
);

  localparam PRODUCT_W = 40;
  localparam ALIGN_W = 11;
  localparam WIDE_W = PRODUCT_W + ALIGN_W;
  localparam BYTE_W = 8;
  localparam GUARD_W = BYTE_W;
  localparam WORD_W = 16;
  localparam COARSE_W = WORD_W + 2 * BYTE_W - 1;
  localparam AMOUNT_W = 6;
  localparam [AMOUNT_W:0] DROP_OFFSET = ALIGN_W + GUARD_W;

  // Stage 1: whole-byte part of the shift by e + z, with 8 guard bits kept
  // The product is c G, and v = c G 2^(11 - z), so v / 2^e is c G shifted
  // right by e + z after the 11-bit alignment below.
  wire        [      AMOUNT_W-1:0] amount;
  wire signed [WIDE_W+GUARD_W-1:0] guarded;
  wire signed [WIDE_W+GUARD_W-1:0] coarse;
  reg                              coarse_sticky;
  reg         [      COARSE_W-1:0] coarse_reg;
  reg                              sticky_reg;
  reg         [        BYTE_W-6:0] fine_reg;

  assign amount  = exponent + {2'b00, shift};
  assign guarded = $signed({product, {(ALIGN_W + GUARD_W) {1'b0}}});
  assign coarse  = guarded >>> {amount[AMOUNT_W-1:3], 3'b000};

  // Collect the bits below the guard byte
  integer bit_index;
  always @(*) begin
    coarse_sticky = 1'b0;
    for (bit_index = 0; bit_index < PRODUCT_W; bit_index = bit_index + 1) begin
      if ({1'b0, bit_index[5:0]} + DROP_OFFSET < {1'b0, amount[AMOUNT_W-1:3], 3'b000})
        coarse_sticky = coarse_sticky | product[bit_index];
    end
  end

  always @(posedge clk) begin
    coarse_reg <= coarse[COARSE_W-1:0];
    sticky_reg <= coarse_sticky;
    fine_reg   <= amount[2:0];
  end

  // Stage 2: bit part of the shift, with the half and sticky bits
  wire [COARSE_W-1:0] fine;
  wire [COARSE_W-1:0] below_mask;
  reg  [  WORD_W-1:0] word_reg;
  reg                 half_reg;
  reg                 rest_reg;

  assign fine       = coarse_reg >> fine_reg;
  assign below_mask = ~({COARSE_W{1'b1}} << ({2'b00, fine_reg} + 5'd7));

  always @(posedge clk) begin
    word_reg <= fine[GUARD_W+WORD_W-1:GUARD_W];
    half_reg <= fine[GUARD_W-1];
    rest_reg <= sticky_reg | (|(coarse_reg & below_mask));
  end

  // Stage 3: round to nearest even
  // The largest part is 2^14 at most, so the increment never overflows.
  wire [WORD_W-1:0] quotient;
  wire              round_up;
  reg  [WORD_W-1:0] result_reg;

  assign quotient = word_reg;
  assign round_up = half_reg & (rest_reg | quotient[0]);

  always @(posedge clk) begin
    result_reg <= quotient + {{(WORD_W - 1) {1'b0}}, round_up};
  end

  assign result = result_reg;

endmodule
