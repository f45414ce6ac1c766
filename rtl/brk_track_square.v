// Bracken-RSP tracker exact square

`include "brk_widths.vh"

module brk_track_square (
    input wire clk,
    input wire [`BRK_BEAM_W-1:0] value,
    output wire [`BRK_BEAM_POWER_W-1:0] square
);

  localparam PIECE = 12;
  localparam PROD_W = 2 * PIECE;
  localparam SPLIT = 6;
  localparam PART_W = PIECE + SPLIT;
  localparam TERMS = 10;
  localparam ADD_CHUNK = 16;

  // Magnitude
  wire        negative = value[47];
  wire [48:0] magnitude;

  brk_track_add #(
      .WIDTH(48),
      .CHUNK(ADD_CHUNK)
  ) u_magnitude (
      .clk     (clk),
      .a       (value ^ {48{negative}}),
      .b       (48'd0),
      .carry_in(negative),
      .sum     (magnitude)
  );

  // Ten products of the 12-bit pieces: four squares, then the cross terms
  wire [       PIECE-1:0] p0 = magnitude[PIECE-1:0];
  wire [       PIECE-1:0] p1 = magnitude[2*PIECE-1:PIECE];
  wire [       PIECE-1:0] p2 = magnitude[3*PIECE-1:2*PIECE];
  wire [       PIECE-1:0] p3 = magnitude[4*PIECE-1:3*PIECE];
  wire [ TERMS*PIECE-1:0] left = {p2, p1, p1, p0, p0, p0, p3, p2, p1, p0};
  wire [ TERMS*PIECE-1:0] right = {p3, p3, p2, p3, p2, p1, p3, p2, p1, p0};
  wire [TERMS*PROD_W-1:0] products;

  genvar term;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      wire [ PIECE-1:0] x = left[term*PIECE+:PIECE];
      wire [ PIECE-1:0] y = right[term*PIECE+:PIECE];
      reg  [PART_W-1:0] low_reg;
      reg  [PART_W-1:0] high_reg;
      reg  [PROD_W-1:0] product_reg;

      // Multiply by the two halves of y, then add the halves
      always @(posedge clk) begin
        low_reg     <= {{SPLIT{1'b0}}, x} * {{PIECE{1'b0}}, y[SPLIT-1:0]};
        high_reg    <= {{SPLIT{1'b0}}, x} * {{PIECE{1'b0}}, y[PIECE-1:SPLIT]};
        product_reg <= {high_reg, {SPLIT{1'b0}}} + {{SPLIT{1'b0}}, low_reg};
      end

      assign products[term*PROD_W+:PROD_W] = product_reg;
    end
  endgenerate

  wire [PROD_W-1:0] sq0 = products[0*PROD_W+:PROD_W];
  wire [PROD_W-1:0] sq1 = products[1*PROD_W+:PROD_W];
  wire [PROD_W-1:0] sq2 = products[2*PROD_W+:PROD_W];
  wire [PROD_W-1:0] sq3 = products[3*PROD_W+:PROD_W];
  wire [PROD_W-1:0] x01 = products[4*PROD_W+:PROD_W];
  wire [PROD_W-1:0] x02 = products[5*PROD_W+:PROD_W];
  wire [PROD_W-1:0] x03 = products[6*PROD_W+:PROD_W];
  wire [PROD_W-1:0] x12 = products[7*PROD_W+:PROD_W];
  wire [PROD_W-1:0] x13 = products[8*PROD_W+:PROD_W];
  wire [PROD_W-1:0] x23 = products[9*PROD_W+:PROD_W];

  // Rows without overlap, then square = squares + 2 (cross terms)
  wire [95:0] cross_a = {12'd0, x23, x03, x01, 12'd0};
  wire [95:0] cross_b = {24'd0, x13, x02, 24'd0};
  wire [95:0] squares_plus = {sq3, sq2, sq1, sq0};
  wire [95:0] cross_c2 = {35'd0, x12, 37'd0};
  wire [96:0] cross_ab;
  wire [96:0] squares_c;
  wire [96:0] total;

  brk_track_add #(
      .WIDTH(96),
      .CHUNK(ADD_CHUNK)
  ) u_cross (
      .clk     (clk),
      .a       (cross_a),
      .b       (cross_b),
      .carry_in(1'b0),
      .sum     (cross_ab)
  );

  brk_track_add #(
      .WIDTH(96),
      .CHUNK(ADD_CHUNK)
  ) u_squares (
      .clk     (clk),
      .a       (squares_plus),
      .b       (cross_c2),
      .carry_in(1'b0),
      .sum     (squares_c)
  );

  brk_track_add #(
      .WIDTH(96),
      .CHUNK(ADD_CHUNK)
  ) u_total (
      .clk     (clk),
      .a       (squares_c[95:0]),
      .b       ({cross_ab[94:0], 1'b0}),
      .carry_in(1'b0),
      .sum     (total)
  );

  assign square = total[95:0];

endmodule
