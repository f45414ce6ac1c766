// Bracken-RSP FFT twiddle multiplier

module brk_fft_twiddle #(
    parameter LOG2_SIZE = 9,
    parameter LOG2_STEP = 9,
    parameter WIDTH     = 18
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [LOG2_STEP-1:0] next_local,
    input  wire                 in_valid,
    input  wire                 in_first,
    input  wire [LOG2_SIZE-1:0] in_index,
    input  wire [    WIDTH-1:0] in_re,
    input  wire [    WIDTH-1:0] in_im,
    output reg                  out_valid,
    output reg                  out_first,
    output reg  [LOG2_SIZE-1:0] out_index,
    output reg  [    WIDTH-1:0] out_re,
    output reg  [    WIDTH-1:0] out_im
);

  localparam COEF_W = 16;
  localparam FRAC_W = 14;
  localparam PRODUCT_W = WIDTH + FRAC_W;
  localparam STAGES = 2;

  // Twiddle address n3 (k1 + 2 k2) of the next point
  wire [          1:0] quarter;
  wire [LOG2_STEP-1:0] base;
  reg  [LOG2_STEP-1:0] rom_addr;
  wire [         31:0] rom_data;

  assign quarter = next_local[LOG2_STEP-1:LOG2_STEP-2];
  assign base    = {2'b00, next_local[LOG2_STEP-3:0]};

  always @(*) begin
    case (quarter)
      2'd0: rom_addr = {LOG2_STEP{1'b0}};
      2'd1: rom_addr = {base[LOG2_STEP-2:0], 1'b0};
      2'd2: rom_addr = base;
      default: rom_addr = base + {base[LOG2_STEP-2:0], 1'b0};
    endcase
  end

  brk_rom_twiddle #(
      .SIZE(1 << LOG2_STEP)
  ) u_rom (
      .clk (clk),
      .addr(rom_addr),
      .data(rom_data)
  );

  // Four real products
  wire signed [    WIDTH-1:0] coef_re;
  wire signed [    WIDTH-1:0] coef_im;
  wire signed [    WIDTH-1:0] data_re;
  wire signed [    WIDTH-1:0] data_im;
  reg signed  [PRODUCT_W-1:0] rr_reg;
  reg signed  [PRODUCT_W-1:0] ii_reg;
  reg signed  [PRODUCT_W-1:0] ri_reg;
  reg signed  [PRODUCT_W-1:0] ir_reg;

  assign coef_re = $signed({{(WIDTH - COEF_W) {rom_data[COEF_W-1]}}, rom_data[COEF_W-1:0]});
  assign coef_im = $signed(
      {{(WIDTH - COEF_W) {rom_data[2*COEF_W-1]}}, rom_data[2*COEF_W-1:COEF_W]}
  );
  assign data_re = $signed(in_re);
  assign data_im = $signed(in_im);

  always @(posedge clk) begin
    rr_reg <= data_re * coef_re;
    ii_reg <= data_im * coef_im;
    ri_reg <= data_re * coef_im;
    ir_reg <= data_im * coef_re;
  end

  // Add the products in two halves with the carry across a register
  wire [  FRAC_W:0] low_re;
  wire [  FRAC_W:0] low_im;
  reg  [FRAC_W-1:0] rest_re_reg;
  reg  [FRAC_W-1:0] rest_im_reg;
  reg               carry_re_reg;
  reg               carry_im_reg;
  reg  [ WIDTH-1:0] high_re_reg;
  reg  [ WIDTH-1:0] high_im_reg;

  assign low_re = {1'b0, rr_reg[FRAC_W-1:0]} + {1'b0, ~ii_reg[FRAC_W-1:0]} + {{FRAC_W{1'b0}}, 1'b1};
  assign low_im = {1'b0, ri_reg[FRAC_W-1:0]} + {1'b0, ir_reg[FRAC_W-1:0]};

  always @(posedge clk) begin
    rest_re_reg  <= low_re[FRAC_W-1:0];
    rest_im_reg  <= low_im[FRAC_W-1:0];
    carry_re_reg <= low_re[FRAC_W];
    carry_im_reg <= low_im[FRAC_W];
    high_re_reg  <= rr_reg[PRODUCT_W-1:FRAC_W] + ~ii_reg[PRODUCT_W-1:FRAC_W];
    high_im_reg  <= ri_reg[PRODUCT_W-1:FRAC_W] + ir_reg[PRODUCT_W-1:FRAC_W];
  end

  // Round to even and add the low carry
  wire round_re;
  wire round_im;

  assign round_re = rest_re_reg[FRAC_W-1] &
      ((|rest_re_reg[FRAC_W-2:0]) | (high_re_reg[0] ^ carry_re_reg));
  assign round_im = rest_im_reg[FRAC_W-1] &
      ((|rest_im_reg[FRAC_W-2:0]) | (high_im_reg[0] ^ carry_im_reg));

  always @(posedge clk) begin
    out_re <= high_re_reg + {{(WIDTH - 2) {1'b0}}, carry_re_reg & round_re, carry_re_reg ^ round_re};
    out_im <= high_im_reg + {{(WIDTH - 2) {1'b0}}, carry_im_reg & round_im, carry_im_reg ^ round_im};
  end

  // Tag pipeline
  reg     [   STAGES-1:0] valid_pipe_reg;
  reg     [   STAGES-1:0] first_pipe_reg;
  reg     [LOG2_SIZE-1:0] index_pipe_reg [0:STAGES-1];
  integer                 position;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {STAGES{1'b0}};
      first_pipe_reg <= {STAGES{1'b0}};
      out_valid      <= 1'b0;
      out_first      <= 1'b0;
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[STAGES-2:0], in_valid};
      first_pipe_reg <= {first_pipe_reg[STAGES-2:0], in_first};
      out_valid      <= valid_pipe_reg[STAGES-1];
      out_first      <= first_pipe_reg[STAGES-1];
    end
  end

  always @(posedge clk) begin
    index_pipe_reg[0] <= in_index;
    for (position = 1; position < STAGES; position = position + 1) begin
      index_pipe_reg[position] <= index_pipe_reg[position-1];
    end
    out_index <= index_pipe_reg[STAGES-1];
  end

endmodule
