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
  localparam HIGH_W = WIDTH / 2;
  localparam LOW_W = WIDTH - HIGH_W;
  localparam LOW_PROD = LOW_W + COEF_W + 1;
  localparam HIGH_PROD = HIGH_W + FRAC_W;
  localparam [FRAC_W+1:0] NEGATE_BOTH = 2;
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

  // Split each data part so that every multiplier is narrower than 16 x 16
  wire signed [   COEF_W-1:0] coef_re;
  wire signed [   COEF_W-1:0] coef_im;
  wire signed [   COEF_W-1:0] re_low;
  wire signed [   COEF_W-1:0] re_high;
  wire signed [   COEF_W-1:0] im_low;
  wire signed [   COEF_W-1:0] im_high;
  reg signed  [ LOW_PROD-1:0] rr_low_reg;
  reg signed  [HIGH_PROD-1:0] rr_high_reg;
  reg signed  [ LOW_PROD-1:0] ii_low_reg;
  reg signed  [HIGH_PROD-1:0] ii_high_reg;
  reg signed  [ LOW_PROD-1:0] ri_low_reg;
  reg signed  [HIGH_PROD-1:0] ri_high_reg;
  reg signed  [ LOW_PROD-1:0] ir_low_reg;
  reg signed  [HIGH_PROD-1:0] ir_high_reg;

  assign coef_re = $signed(rom_data[COEF_W-1:0]);
  assign coef_im = $signed(rom_data[2*COEF_W-1:COEF_W]);
  assign re_low  = $signed({{(COEF_W - LOW_W) {1'b0}}, in_re[LOW_W-1:0]});
  assign re_high = $signed({{(COEF_W - HIGH_W) {in_re[WIDTH-1]}}, in_re[WIDTH-1:LOW_W]});
  assign im_low  = $signed({{(COEF_W - LOW_W) {1'b0}}, in_im[LOW_W-1:0]});
  assign im_high = $signed({{(COEF_W - HIGH_W) {in_im[WIDTH-1]}}, in_im[WIDTH-1:LOW_W]});

  always @(posedge clk) begin
    rr_low_reg  <= re_low * coef_re;
    rr_high_reg <= re_high * coef_re;
    ii_low_reg  <= im_low * coef_im;
    ii_high_reg <= im_high * coef_im;
    ri_low_reg  <= re_low * coef_im;
    ri_high_reg <= re_high * coef_im;
    ir_low_reg  <= im_low * coef_re;
    ir_high_reg <= im_high * coef_re;
  end

  // Align the partial products to the product width
  wire [PRODUCT_W-1:0] rr_low;
  wire [PRODUCT_W-1:0] rr_high;
  wire [PRODUCT_W-1:0] ii_low;
  wire [PRODUCT_W-1:0] ii_high;
  wire [PRODUCT_W-1:0] ri_low;
  wire [PRODUCT_W-1:0] ri_high;
  wire [PRODUCT_W-1:0] ir_low;
  wire [PRODUCT_W-1:0] ir_high;

  assign rr_low  = {{(PRODUCT_W - LOW_PROD) {rr_low_reg[LOW_PROD-1]}}, rr_low_reg};
  assign ii_low  = {{(PRODUCT_W - LOW_PROD) {ii_low_reg[LOW_PROD-1]}}, ii_low_reg};
  assign ri_low  = {{(PRODUCT_W - LOW_PROD) {ri_low_reg[LOW_PROD-1]}}, ri_low_reg};
  assign ir_low  = {{(PRODUCT_W - LOW_PROD) {ir_low_reg[LOW_PROD-1]}}, ir_low_reg};
  assign rr_high = {rr_high_reg, {LOW_W{1'b0}}};
  assign ii_high = {ii_high_reg, {LOW_W{1'b0}}};
  assign ri_high = {ri_high_reg, {LOW_W{1'b0}}};
  assign ir_high = {ir_high_reg, {LOW_W{1'b0}}};

  // Add the four terms in two halves with the carries across a register
  wire [FRAC_W+1:0] low_re;
  wire [FRAC_W+1:0] low_im;
  reg  [FRAC_W-1:0] rest_re_reg;
  reg  [FRAC_W-1:0] rest_im_reg;
  reg  [       1:0] carry_re_reg;
  reg  [       1:0] carry_im_reg;
  reg  [ WIDTH-1:0] high_re_reg;
  reg  [ WIDTH-1:0] high_im_reg;

  assign low_re = {2'b00, rr_low[FRAC_W-1:0]} + {2'b00, rr_high[FRAC_W-1:0]} +
      {2'b00, ~ii_low[FRAC_W-1:0]} + {2'b00, ~ii_high[FRAC_W-1:0]} + NEGATE_BOTH;
  assign low_im = {2'b00, ri_low[FRAC_W-1:0]} + {2'b00, ri_high[FRAC_W-1:0]} +
      {2'b00, ir_low[FRAC_W-1:0]} + {2'b00, ir_high[FRAC_W-1:0]};

  always @(posedge clk) begin
    rest_re_reg <= low_re[FRAC_W-1:0];
    rest_im_reg <= low_im[FRAC_W-1:0];
    carry_re_reg <= low_re[FRAC_W+1:FRAC_W];
    carry_im_reg <= low_im[FRAC_W+1:FRAC_W];
    high_re_reg  <= rr_low[PRODUCT_W-1:FRAC_W] + rr_high[PRODUCT_W-1:FRAC_W] +
        ~ii_low[PRODUCT_W-1:FRAC_W] + ~ii_high[PRODUCT_W-1:FRAC_W];
    high_im_reg  <= ri_low[PRODUCT_W-1:FRAC_W] + ri_high[PRODUCT_W-1:FRAC_W] +
        ir_low[PRODUCT_W-1:FRAC_W] + ir_high[PRODUCT_W-1:FRAC_W];
  end

  // Round to even and add the low carries
  wire       round_re;
  wire       round_im;
  wire [2:0] step_re;
  wire [2:0] step_im;

  assign round_re = rest_re_reg[FRAC_W-1] &
      ((|rest_re_reg[FRAC_W-2:0]) | (high_re_reg[0] ^ carry_re_reg[0]));
  assign round_im = rest_im_reg[FRAC_W-1] &
      ((|rest_im_reg[FRAC_W-2:0]) | (high_im_reg[0] ^ carry_im_reg[0]));
  assign step_re = {1'b0, carry_re_reg} + {2'b00, round_re};
  assign step_im = {1'b0, carry_im_reg} + {2'b00, round_im};

  always @(posedge clk) begin
    out_re <= high_re_reg + {{(WIDTH - 3) {1'b0}}, step_re};
    out_im <= high_im_reg + {{(WIDTH - 3) {1'b0}}, step_im};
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
