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
  localparam COEF_HALF_W = COEF_W / 2;
  localparam FRAC_W = 14;
  localparam PRODUCT_W = WIDTH + FRAC_W;
  localparam PIECES = 3;
  localparam PIECE_W = (WIDTH + PIECES - 1) / PIECES;
  localparam CARRY_W = 3;
  localparam FIELD_W = FRAC_W + 2;
  localparam LOW_SUM_W = FIELD_W + 1;
  localparam STAGES = 4;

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

  // Multiply pieces of at most 8 bits by each byte of the coefficient
  wire signed [COEF_W-1:0] coef_re;
  wire signed [COEF_W-1:0] coef_im;
  wire [PIECES*PRODUCT_W-1:0] rr_terms;
  wire [PIECES*PRODUCT_W-1:0] ii_terms;
  wire [PIECES*PRODUCT_W-1:0] ri_terms;
  wire [PIECES*PRODUCT_W-1:0] ir_terms;

  assign coef_re = $signed(rom_data[COEF_W-1:0]);
  assign coef_im = $signed(rom_data[2*COEF_W-1:COEF_W]);

  wire signed [  COEF_HALF_W:0] re_low_byte = $signed({1'b0, coef_re[COEF_HALF_W-1:0]});
  wire signed [  COEF_HALF_W:0] im_low_byte = $signed({1'b0, coef_im[COEF_HALF_W-1:0]});
  wire signed [COEF_HALF_W-1:0] re_high_byte = $signed(coef_re[COEF_W-1:COEF_HALF_W]);
  wire signed [COEF_HALF_W-1:0] im_high_byte = $signed(coef_im[COEF_W-1:COEF_HALF_W]);

  genvar piece;
  generate
    for (piece = 0; piece < PIECES; piece = piece + 1) begin : g_piece
      localparam TOP = piece == PIECES - 1;
      localparam OFFSET = piece * PIECE_W;
      localparam SLICE_W = TOP ? WIDTH - OFFSET : PIECE_W;
      localparam SIGNED_W = SLICE_W + (TOP ? 0 : 1);
      localparam LOW_W = SIGNED_W + COEF_HALF_W + 1;
      localparam HIGH_W = SIGNED_W + COEF_HALF_W;
      localparam NATURAL_W = SIGNED_W + COEF_W;
      localparam NEED_W = PRODUCT_W - OFFSET;
      localparam KEEP_W = NATURAL_W < NEED_W ? NATURAL_W : NEED_W;

      wire signed [SIGNED_W-1:0] re_slice;
      wire signed [SIGNED_W-1:0] im_slice;
      reg signed  [   LOW_W-1:0] rr_low_reg;
      reg signed  [   LOW_W-1:0] ii_low_reg;
      reg signed  [   LOW_W-1:0] ri_low_reg;
      reg signed  [   LOW_W-1:0] ir_low_reg;
      reg signed  [  HIGH_W-1:0] rr_high_reg;
      reg signed  [  HIGH_W-1:0] ii_high_reg;
      reg signed  [  HIGH_W-1:0] ri_high_reg;
      reg signed  [  HIGH_W-1:0] ir_high_reg;
      reg signed  [  KEEP_W-1:0] rr_reg;
      reg signed  [  KEEP_W-1:0] ii_reg;
      reg signed  [  KEEP_W-1:0] ri_reg;
      reg signed  [  KEEP_W-1:0] ir_reg;
      wire        [  NEED_W-1:0] rr_wide;
      wire        [  NEED_W-1:0] ii_wide;
      wire        [  NEED_W-1:0] ri_wide;
      wire        [  NEED_W-1:0] ir_wide;

      // Sign only the top piece
      if (TOP) begin : g_signed
        assign re_slice = $signed(in_re[WIDTH-1:OFFSET]);
        assign im_slice = $signed(in_im[WIDTH-1:OFFSET]);
      end else begin : g_unsigned
        assign re_slice = $signed({1'b0, in_re[OFFSET+SLICE_W-1:OFFSET]});
        assign im_slice = $signed({1'b0, in_im[OFFSET+SLICE_W-1:OFFSET]});
      end

      // Form the byte products
      always @(posedge clk) begin
        rr_low_reg  <= re_slice * re_low_byte;
        ii_low_reg  <= im_slice * im_low_byte;
        ri_low_reg  <= re_slice * im_low_byte;
        ir_low_reg  <= im_slice * re_low_byte;
        rr_high_reg <= re_slice * re_high_byte;
        ii_high_reg <= im_slice * im_high_byte;
        ri_high_reg <= re_slice * im_high_byte;
        ir_high_reg <= im_slice * re_high_byte;
      end

      // Join the two bytes of each product
      wire [KEEP_W-1:0] rr_joined = {{(KEEP_W - LOW_W) {rr_low_reg[LOW_W-1]}}, rr_low_reg} +
          {rr_high_reg[KEEP_W-COEF_HALF_W-1:0], {COEF_HALF_W{1'b0}}};
      wire [KEEP_W-1:0] ii_joined = {{(KEEP_W - LOW_W) {ii_low_reg[LOW_W-1]}}, ii_low_reg} +
          {ii_high_reg[KEEP_W-COEF_HALF_W-1:0], {COEF_HALF_W{1'b0}}};
      wire [KEEP_W-1:0] ri_joined = {{(KEEP_W - LOW_W) {ri_low_reg[LOW_W-1]}}, ri_low_reg} +
          {ri_high_reg[KEEP_W-COEF_HALF_W-1:0], {COEF_HALF_W{1'b0}}};
      wire [KEEP_W-1:0] ir_joined = {{(KEEP_W - LOW_W) {ir_low_reg[LOW_W-1]}}, ir_low_reg} +
          {ir_high_reg[KEEP_W-COEF_HALF_W-1:0], {COEF_HALF_W{1'b0}}};

      always @(posedge clk) begin
        rr_reg <= $signed(rr_joined);
        ii_reg <= $signed(ii_joined);
        ri_reg <= $signed(ri_joined);
        ir_reg <= $signed(ir_joined);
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

  // Sum the pieces of each product in two fields
  reg     [FIELD_W-1:0] rr_field;
  reg     [FIELD_W-1:0] ii_field;
  reg     [FIELD_W-1:0] ri_field;
  reg     [FIELD_W-1:0] ir_field;
  reg     [  WIDTH-1:0] rr_upper;
  reg     [  WIDTH-1:0] ii_upper;
  reg     [  WIDTH-1:0] ri_upper;
  reg     [  WIDTH-1:0] ir_upper;
  reg     [FIELD_W-1:0] rr_field_reg;
  reg     [FIELD_W-1:0] ii_field_reg;
  reg     [FIELD_W-1:0] ri_field_reg;
  reg     [FIELD_W-1:0] ir_field_reg;
  reg     [  WIDTH-1:0] rr_upper_reg;
  reg     [  WIDTH-1:0] ii_upper_reg;
  reg     [  WIDTH-1:0] ri_upper_reg;
  reg     [  WIDTH-1:0] ir_upper_reg;
  integer               term;

  always @(*) begin
    rr_field = {FIELD_W{1'b0}};
    ii_field = {FIELD_W{1'b0}};
    ri_field = {FIELD_W{1'b0}};
    ir_field = {FIELD_W{1'b0}};
    rr_upper = {WIDTH{1'b0}};
    ii_upper = {WIDTH{1'b0}};
    ri_upper = {WIDTH{1'b0}};
    ir_upper = {WIDTH{1'b0}};
    for (term = 0; term < PIECES; term = term + 1) begin
      rr_field = rr_field + {2'b00, rr_terms[term*PRODUCT_W+:FRAC_W]};
      ii_field = ii_field + {2'b00, ii_terms[term*PRODUCT_W+:FRAC_W]};
      ri_field = ri_field + {2'b00, ri_terms[term*PRODUCT_W+:FRAC_W]};
      ir_field = ir_field + {2'b00, ir_terms[term*PRODUCT_W+:FRAC_W]};
      rr_upper = rr_upper + rr_terms[term*PRODUCT_W+FRAC_W+:WIDTH];
      ii_upper = ii_upper + ii_terms[term*PRODUCT_W+FRAC_W+:WIDTH];
      ri_upper = ri_upper + ri_terms[term*PRODUCT_W+FRAC_W+:WIDTH];
      ir_upper = ir_upper + ir_terms[term*PRODUCT_W+FRAC_W+:WIDTH];
    end
  end

  always @(posedge clk) begin
    rr_field_reg <= rr_field;
    ii_field_reg <= ii_field;
    ri_field_reg <= ri_field;
    ir_field_reg <= ir_field;
    rr_upper_reg <= rr_upper;
    ii_upper_reg <= ii_upper;
    ri_upper_reg <= ri_upper;
    ir_upper_reg <= ir_upper;
  end

  // Combine the products. The low field of ii is subtracted as its complement
  // plus one, which adds 4 to the field's carry, so the upper field takes 4 off.
  wire [LOW_SUM_W-1:0] low_re = {1'b0, rr_field_reg} + {1'b0, ~ii_field_reg} + 1'b1;
  wire [LOW_SUM_W-1:0] low_im = {1'b0, ri_field_reg} + {1'b0, ir_field_reg};
  wire [    WIDTH-1:0] high_re = rr_upper_reg - ii_upper_reg - {{(WIDTH - 3) {1'b0}}, 3'd4};
  wire [    WIDTH-1:0] high_im = ri_upper_reg + ir_upper_reg;
  reg  [   FRAC_W-1:0] rest_re_reg;
  reg  [   FRAC_W-1:0] rest_im_reg;
  reg  [  CARRY_W-1:0] carry_re_reg;
  reg  [  CARRY_W-1:0] carry_im_reg;
  reg  [    WIDTH-1:0] high_re_reg;
  reg  [    WIDTH-1:0] high_im_reg;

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
