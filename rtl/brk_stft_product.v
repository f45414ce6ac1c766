// Bracken-RSP column window product

module brk_stft_product (
    input  wire        clk,
    input  wire [23:0] sample,
    input  wire [15:0] window,
    output wire [39:0] product
);

  localparam SAMPLE_W = 24;
  localparam WINDOW_W = 16;
  localparam BYTE_W = 8;
  localparam PART_W = SAMPLE_W;
  localparam PRODUCT_W = SAMPLE_W + WINDOW_W;

  // Stage 1: products of each sample byte with the whole window
  reg        [PART_W-1:0] low_part_reg;
  reg        [PART_W-1:0] middle_part_reg;
  reg signed [PART_W-1:0] high_part_reg;

  always @(posedge clk) begin
    low_part_reg    <= sample[BYTE_W-1:0] * window;
    middle_part_reg <= sample[2*BYTE_W-1:BYTE_W] * window;
    high_part_reg   <= $signed(sample[SAMPLE_W-1:2*BYTE_W]) * $signed({1'b0, window});
  end

  // Stage 2: join the low and middle products
  reg        [  PART_W:0] lower_sum_reg;
  reg        [BYTE_W-1:0] low_byte_reg;
  reg signed [PART_W-1:0] high_hold_reg;

  always @(posedge clk) begin
    lower_sum_reg <= {{(BYTE_W + 1) {1'b0}}, low_part_reg[PART_W-1:BYTE_W]} + {1'b0, middle_part_reg};
    low_byte_reg <= low_part_reg[BYTE_W-1:0];
    high_hold_reg <= high_part_reg;
  end

  // Stage 3: add the high product to the carry part
  // The product lies below 2^39 in magnitude, so its upper 24 bits never overflow.
  reg [PRODUCT_W-1:0] product_reg;

  always @(posedge clk) begin
    product_reg <= {
      high_hold_reg + $signed({{(BYTE_W - 1) {1'b0}}, lower_sum_reg[PART_W:BYTE_W]}),
      lower_sum_reg[BYTE_W-1:0],
      low_byte_reg
    };
  end

  assign product = product_reg;

endmodule
