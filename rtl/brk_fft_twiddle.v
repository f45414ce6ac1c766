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
  localparam PIECES = 3;
  localparam PIECE_W = (WIDTH + PIECES - 1) / PIECES;
  localparam CARRY_W = 3;
  localparam LOW_SUM_W = FRAC_W + CARRY_W;
  localparam [LOW_SUM_W-1:0] NEGATE_CARRY = PIECES;
  localparam STAGES = 2;

  // Look up T(n3 (k1 + 2 k2)) for the next point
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

  // Multiply pieces of at most 8 bits
  wire signed [COEF_W-1:0] coef_re;
  wire signed [COEF_W-1:0] coef_im;
  wire [PIECES*PRODUCT_W-1:0] rr_terms;
  wire [PIECES*PRODUCT_W-1:0] ii_terms;
  wire [PIECES*PRODUCT_W-1:0] ri_terms;
  wire [PIECES*PRODUCT_W-1:0] ir_terms;

  assign coef_re = $signed(rom_data[COEF_W-1:0]);
  assign coef_im = $signed(rom_data[2*COEF_W-1:COEF_W]);

  genvar piece;
  generate
    for (piece = 0; piece < PIECES; piece = piece + 1) begin : g_piece
      localparam TOP = piece == PIECES - 1;
      localparam OFFSET = piece * PIECE_W;
      localparam SLICE_W = TOP ? WIDTH - OFFSET : PIECE_W;
      localparam NATURAL_W = SLICE_W + COEF_W + (TOP ? 0 : 1);
      localparam NEED_W = PRODUCT_W - OFFSET;
      localparam KEEP_W = NATURAL_W < NEED_W ? NATURAL_W : NEED_W;

      wire signed [COEF_W-1:0] re_slice;
      wire signed [COEF_W-1:0] im_slice;
      reg signed  [KEEP_W-1:0] rr_reg;
      reg signed  [KEEP_W-1:0] ii_reg;
      reg signed  [KEEP_W-1:0] ri_reg;
      reg signed  [KEEP_W-1:0] ir_reg;
      wire        [NEED_W-1:0] rr_wide;
      wire        [NEED_W-1:0] ii_wide;
      wire        [NEED_W-1:0] ri_wide;
      wire        [NEED_W-1:0] ir_wide;

      // Sign only the top piece
      if (TOP) begin : g_signed
        assign re_slice = $signed({{(COEF_W - SLICE_W) {in_re[WIDTH-1]}}, in_re[WIDTH-1:OFFSET]});
        assign im_slice = $signed({{(COEF_W - SLICE_W) {in_im[WIDTH-1]}}, in_im[WIDTH-1:OFFSET]});
      end else begin : g_unsigned
        assign re_slice = $signed({{(COEF_W - SLICE_W) {1'b0}}, in_re[OFFSET+SLICE_W-1:OFFSET]});
        assign im_slice = $signed({{(COEF_W - SLICE_W) {1'b0}}, in_im[OFFSET+SLICE_W-1:OFFSET]});
      end

      always @(posedge clk) begin
        rr_reg <= re_slice * coef_re;
        ii_reg <= im_slice * coef_im;
        ri_reg <= re_slice * coef_im;
        ir_reg <= im_slice * coef_re;
      end

      // Sign-extend to the product width and shift into place
      if (NEED_W > KEEP_W) begin : g_extend
        assign rr_wide = {{(NEED_W - KEEP_W) {rr_reg[KEEP_W-1]}}, rr_reg};
        assign ii_wide = {{(NEED_W - KEEP_W) {ii_reg[KEEP_W-1]}}, ii_reg};
        assign ri_wide = {{(NEED_W - KEEP_W) {ri_reg[KEEP_W-1]}}, ri_reg};
        assign ir_wide = {{(NEED_W - KEEP_W) {ir_reg[KEEP_W-1]}}, ir_reg};
      end else begin : g_keep
        assign rr_wide = $unsigned(rr_reg);
        assign ii_wide = $unsigned(ii_reg);
        assign ri_wide = $unsigned(ri_reg);
        assign ir_wide = $unsigned(ir_reg);
      end

      if (OFFSET == 0) begin : g_lowest
        assign rr_terms[0+:PRODUCT_W] = rr_wide;
        assign ii_terms[0+:PRODUCT_W] = ii_wide;
        assign ri_terms[0+:PRODUCT_W] = ri_wide;
        assign ir_terms[0+:PRODUCT_W] = ir_wide;
      end else begin : g_shifted
        assign rr_terms[piece*PRODUCT_W+:PRODUCT_W] = {rr_wide, {OFFSET{1'b0}}};
        assign ii_terms[piece*PRODUCT_W+:PRODUCT_W] = {ii_wide, {OFFSET{1'b0}}};
        assign ri_terms[piece*PRODUCT_W+:PRODUCT_W] = {ri_wide, {OFFSET{1'b0}}};
        assign ir_terms[piece*PRODUCT_W+:PRODUCT_W] = {ir_wide, {OFFSET{1'b0}}};
      end
    end
  endgenerate

  // Add the terms in two fields
  reg     [LOW_SUM_W-1:0] low_re;
  reg     [LOW_SUM_W-1:0] low_im;
  reg     [    WIDTH-1:0] high_re;
  reg     [    WIDTH-1:0] high_im;
  reg     [   FRAC_W-1:0] rest_re_reg;
  reg     [   FRAC_W-1:0] rest_im_reg;
  reg     [  CARRY_W-1:0] carry_re_reg;
  reg     [  CARRY_W-1:0] carry_im_reg;
  reg     [    WIDTH-1:0] high_re_reg;
  reg     [    WIDTH-1:0] high_im_reg;
  integer                 term;

  // Subtract the imaginary products as ones' complements plus one
  always @(*) begin
    low_re  = NEGATE_CARRY;
    low_im  = {LOW_SUM_W{1'b0}};
    high_re = {WIDTH{1'b0}};
    high_im = {WIDTH{1'b0}};
    for (term = 0; term < PIECES; term = term + 1) begin
      low_re = low_re + {{CARRY_W{1'b0}}, rr_terms[term*PRODUCT_W+:FRAC_W]} +
          {{CARRY_W{1'b0}}, ~ii_terms[term*PRODUCT_W+:FRAC_W]};
      low_im = low_im + {{CARRY_W{1'b0}}, ri_terms[term*PRODUCT_W+:FRAC_W]} +
          {{CARRY_W{1'b0}}, ir_terms[term*PRODUCT_W+:FRAC_W]};
      high_re = high_re + rr_terms[term*PRODUCT_W+FRAC_W+:WIDTH] +
          ~ii_terms[term*PRODUCT_W+FRAC_W+:WIDTH];
      high_im = high_im + ri_terms[term*PRODUCT_W+FRAC_W+:WIDTH] +
          ir_terms[term*PRODUCT_W+FRAC_W+:WIDTH];
    end
  end

  always @(posedge clk) begin
    rest_re_reg  <= low_re[FRAC_W-1:0];
    rest_im_reg  <= low_im[FRAC_W-1:0];
    carry_re_reg <= low_re[LOW_SUM_W-1:FRAC_W];
    carry_im_reg <= low_im[LOW_SUM_W-1:FRAC_W];
    high_re_reg  <= high_re;
    high_im_reg  <= high_im;
  end

  // Round to even and add the low carries
  wire               round_re;
  wire               round_im;
  wire [CARRY_W-1:0] step_re;
  wire [CARRY_W-1:0] step_im;

  assign round_re = rest_re_reg[FRAC_W-1] &
      ((|rest_re_reg[FRAC_W-2:0]) | (high_re_reg[0] ^ carry_re_reg[0]));
  assign round_im = rest_im_reg[FRAC_W-1] &
      ((|rest_im_reg[FRAC_W-2:0]) | (high_im_reg[0] ^ carry_im_reg[0]));
  assign step_re = carry_re_reg + {{(CARRY_W - 1) {1'b0}}, round_re};
  assign step_im = carry_im_reg + {{(CARRY_W - 1) {1'b0}}, round_im};

  always @(posedge clk) begin
    out_re <= high_re_reg + {{(WIDTH - CARRY_W) {1'b0}}, step_re};
    out_im <= high_im_reg + {{(WIDTH - CARRY_W) {1'b0}}, step_im};
  end

  // Delay the tags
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
