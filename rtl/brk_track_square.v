// Bracken-RSP tracker exact square

module brk_track_square (
    input  wire        clk,
    input  wire [47:0] value,
    output wire [95:0] square
);

  localparam PIECE = 12;
  localparam PROD_W = 2 * PIECE;

  // Magnitude
  wire        negative = value[47];
  wire [48:0] magnitude;

  brk_track_add #(
      .WIDTH(48)
  ) u_magnitude (
      .clk     (clk),
      .a       (value ^ {48{negative}}),
      .b       (48'd0),
      .carry_in(negative),
      .sum     (magnitude)
  );

  // Partial products of the 12-bit pieces
  wire [ PIECE-1:0] p0 = magnitude[PIECE-1:0];
  wire [ PIECE-1:0] p1 = magnitude[2*PIECE-1:PIECE];
  wire [ PIECE-1:0] p2 = magnitude[3*PIECE-1:2*PIECE];
  wire [ PIECE-1:0] p3 = magnitude[4*PIECE-1:3*PIECE];
  reg  [PROD_W-1:0] sq0_reg;
  reg  [PROD_W-1:0] sq1_reg;
  reg  [PROD_W-1:0] sq2_reg;
  reg  [PROD_W-1:0] sq3_reg;
  reg  [PROD_W-1:0] x01_reg;
  reg  [PROD_W-1:0] x02_reg;
  reg  [PROD_W-1:0] x03_reg;
  reg  [PROD_W-1:0] x12_reg;
  reg  [PROD_W-1:0] x13_reg;
  reg  [PROD_W-1:0] x23_reg;

  always @(posedge clk) begin
    sq0_reg <= {12'd0, p0} * {12'd0, p0};
    sq1_reg <= {12'd0, p1} * {12'd0, p1};
    sq2_reg <= {12'd0, p2} * {12'd0, p2};
    sq3_reg <= {12'd0, p3} * {12'd0, p3};
    x01_reg <= {12'd0, p0} * {12'd0, p1};
    x02_reg <= {12'd0, p0} * {12'd0, p2};
    x03_reg <= {12'd0, p0} * {12'd0, p3};
    x12_reg <= {12'd0, p1} * {12'd0, p2};
    x13_reg <= {12'd0, p1} * {12'd0, p3};
    x23_reg <= {12'd0, p2} * {12'd0, p3};
  end

  // Rows without overlap, then square = squares + 2 (cross terms)
  wire [95:0] cross_a = {12'd0, x23_reg, x03_reg, x01_reg, 12'd0};
  wire [95:0] cross_b = {24'd0, x13_reg, x02_reg, 24'd0};
  wire [95:0] squares_plus = {sq3_reg, sq2_reg, sq1_reg, sq0_reg};
  wire [95:0] cross_c2 = {35'd0, x12_reg, 37'd0};
  wire [96:0] cross_ab;
  wire [96:0] squares_c;
  wire [96:0] total;

  brk_track_add #(
      .WIDTH(96)
  ) u_cross (
      .clk     (clk),
      .a       (cross_a),
      .b       (cross_b),
      .carry_in(1'b0),
      .sum     (cross_ab)
  );

  brk_track_add #(
      .WIDTH(96)
  ) u_squares (
      .clk     (clk),
      .a       (squares_plus),
      .b       (cross_c2),
      .carry_in(1'b0),
      .sum     (squares_c)
  );

  brk_track_add #(
      .WIDTH(96)
  ) u_total (
      .clk     (clk),
      .a       (squares_c[95:0]),
      .b       ({cross_ab[94:0], 1'b0}),
      .carry_in(1'b0),
      .sum     (total)
  );

  assign square = total[95:0];

endmodule
