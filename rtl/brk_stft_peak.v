// Bracken-RSP column exponent from the windowed peak

module brk_stft_peak (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire        in_first,
    input  wire        in_last,
    input  wire [39:0] product_re,
    input  wire [39:0] product_im,
    input  wire [ 3:0] shift,
    output wire [ 5:0] exponent,
    output wire        exponent_valid
);

  localparam PRODUCT_W = 40;
  localparam WIDTH_W = 6;
  localparam [3:0] ALIGN = 4'd11;
  localparam [WIDTH_W-1:0] HEADROOM = 6'd14;

  // Stage 1: bits of each part without its sign
  reg [WIDTH_W-1:0] re_bits;
  reg [WIDTH_W-1:0] im_bits;
  wire [PRODUCT_W-1:0] re_folded;
  wire [PRODUCT_W-1:0] im_folded;
  reg [WIDTH_W-1:0] re_bits_reg;
  reg [WIDTH_W-1:0] im_bits_reg;
  reg re_zero_reg;
  reg im_zero_reg;
  reg [3:0] align_reg;
  reg [1:0] valid_reg;
  reg [1:0] first_reg;
  reg [1:0] last_reg;

  assign re_folded = product_re ^ {PRODUCT_W{product_re[PRODUCT_W-1]}};
  assign im_folded = product_im ^ {PRODUCT_W{product_im[PRODUCT_W-1]}};

  integer bit_index;
  always @(*) begin
    re_bits = {WIDTH_W{1'b0}};
    im_bits = {WIDTH_W{1'b0}};
    for (bit_index = 0; bit_index < PRODUCT_W - 1; bit_index = bit_index + 1) begin
      if (re_folded[bit_index]) re_bits = bit_index[WIDTH_W-1:0] + 1'b1;
      if (im_folded[bit_index]) im_bits = bit_index[WIDTH_W-1:0] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 2'b00;
    end else begin
      valid_reg <= {valid_reg[0], in_valid};
    end
  end

  always @(posedge clk) begin
    first_reg   <= {first_reg[0], in_first};
    last_reg    <= {last_reg[0], in_last};
    re_bits_reg <= re_bits;
    im_bits_reg <= im_bits;
    re_zero_reg <= ~(|product_re);
    im_zero_reg <= ~(|product_im);
    align_reg   <= ALIGN - shift;
  end

  // Stage 2: width of the larger windowed part, 0 for a zero sample
  // A product of -1 has no bits besides its sign but stands for -2^(11 - z).
  wire [WIDTH_W-1:0] re_width;
  wire [WIDTH_W-1:0] im_width;
  reg  [WIDTH_W-1:0] sample_width_reg;

  assign re_width = re_zero_reg ? {WIDTH_W{1'b0}} : re_bits_reg + {2'b00, align_reg};
  assign im_width = im_zero_reg ? {WIDTH_W{1'b0}} : im_bits_reg + {2'b00, align_reg};

  always @(posedge clk) begin
    sample_width_reg <= (re_width > im_width) ? re_width : im_width;
  end

  // Stage 3: largest width of the column, and e at its last sample
  reg  [WIDTH_W-1:0] peak_reg;
  reg  [WIDTH_W-1:0] exponent_reg;
  reg                exponent_valid_reg;
  wire [WIDTH_W-1:0] peak_next;

  assign peak_next = (first_reg[1] || sample_width_reg > peak_reg) ? sample_width_reg : peak_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      exponent_valid_reg <= 1'b0;
    end else begin
      exponent_valid_reg <= valid_reg[1] & last_reg[1];
    end
  end

  always @(posedge clk) begin
    if (valid_reg[1]) peak_reg <= peak_next;
    if (valid_reg[1] && last_reg[1]) begin
      exponent_reg <= (peak_next > HEADROOM) ? peak_next - HEADROOM : {WIDTH_W{1'b0}};
    end
  end

  assign exponent       = exponent_reg;
  assign exponent_valid = exponent_valid_reg;

endmodule
