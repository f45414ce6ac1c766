// Bracken-RSP column sample scaling and window

module brk_stft_scale (
    input  wire        clk,
    input  wire [23:0] sample,
    input  wire [ 4:0] length,
    input  wire [15:0] window,
    output wire [15:0] result
);

  localparam WIDE_W = 39;
  localparam WORD_W = 16;
  localparam PRODUCT_W = 31;
  localparam WINDOW_SHIFT = 15;
  localparam EXP_BIAS = 15;

  localparam [WORD_W-1:0] WORD_MAX = 16'h7fff;
  localparam [WORD_W-1:0] WORD_MIN = 16'h8000;

  // Stage 1: shift by the column exponent
  wire signed [WIDE_W-1:0] wide;
  wire signed [WIDE_W-1:0] shifted;
  wire        [       4:0] exponent;
  reg                      half;
  reg                      sticky;
  wire                     fits;
  reg         [WORD_W-1:0] word_reg;
  reg                      round_reg;
  reg                      high_reg;
  reg                      low_reg;

  assign wide     = $signed({sample, {WINDOW_SHIFT{1'b0}}});
  assign shifted  = wide >>> length;
  assign exponent = length - EXP_BIAS[4:0];
  assign fits     = (&shifted[WIDE_W-1:WORD_W-1]) | ~(|shifted[WIDE_W-1:WORD_W-1]);

  // Find the dropped half and sticky bits of a right shift
  integer bit_index;
  always @(*) begin
    half   = 1'b0;
    sticky = 1'b0;
    for (bit_index = 0; bit_index < 9; bit_index = bit_index + 1) begin
      if ((length > EXP_BIAS[4:0]) && (bit_index[4:0] + 5'd1 == exponent)) half = sample[bit_index];
      if ((length > EXP_BIAS[4:0]) && (bit_index[4:0] + 5'd1 < exponent))
        sticky = sticky | sample[bit_index];
    end
  end

  always @(posedge clk) begin
    word_reg  <= shifted[WORD_W-1:0];
    round_reg <= half & (sticky | shifted[0]);
    high_reg  <= ~fits & ~shifted[WIDE_W-1];
    low_reg   <= ~fits & shifted[WIDE_W-1];
  end

  // Stage 2: round and saturate
  reg [WORD_W-1:0] scaled_reg;

  always @(posedge clk) begin
    if (high_reg) scaled_reg <= WORD_MAX;
    else if (low_reg) scaled_reg <= WORD_MIN;
    else if (round_reg && (word_reg != WORD_MAX)) scaled_reg <= word_reg + 1'b1;
    else scaled_reg <= word_reg;
  end

  // Stage 3: products of the two window bytes
  localparam BYTE_W = 8;
  localparam PART_W = WORD_W + BYTE_W + 1;
  localparam HIGH_W = PRODUCT_W - BYTE_W;

  reg signed [PART_W-1:0] low_part_reg;
  reg signed [HIGH_W-1:0] high_part_reg;

  always @(posedge clk) begin
    low_part_reg  <= $signed(scaled_reg) * $signed({1'b0, window[BYTE_W-1:0]});
    high_part_reg <= $signed(scaled_reg) * $signed({1'b0, window[WORD_W-1:BYTE_W]});
  end

  // Stage 4: join the byte products
  reg signed [PRODUCT_W-1:0] product_reg;

  always @(posedge clk) begin
    product_reg <= $signed({{(PRODUCT_W - PART_W) {low_part_reg[PART_W-1]}}, low_part_reg} +
                           {high_part_reg, {BYTE_W{1'b0}}});
  end

  // Stage 5: round the product
  wire [WORD_W-1:0] quotient;
  wire              round_up;
  reg  [WORD_W-1:0] result_reg;

  assign quotient = product_reg[PRODUCT_W-1:WINDOW_SHIFT];
  assign round_up = product_reg[WINDOW_SHIFT-1] &
      ((|product_reg[WINDOW_SHIFT-2:0]) | product_reg[WINDOW_SHIFT]);

  always @(posedge clk) begin
    result_reg <= quotient + {{(WORD_W - 1) {1'b0}}, round_up};
  end

  assign result = result_reg;

endmodule
