// Bracken-RSP ingest hop incrementer

module brk_ingest_hop_incr (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] value,
    output wire [31:0] value_plus_one
);

  localparam HALF_W = 16;

  reg [  HALF_W:0] low_sum_reg;
  reg [HALF_W-1:0] high_reg;
  reg [      31:0] result_reg;

  // Add one to each half with the carry across a register. The result is
  // valid two cycles after value changes, and every user changes value far
  // less often than that.
  always @(posedge clk) begin
    if (!rst_n) begin
      low_sum_reg <= {(HALF_W + 1) {1'b0}};
      high_reg    <= {HALF_W{1'b0}};
      result_reg  <= 32'd1;
    end else begin
      low_sum_reg <= {1'b0, value[HALF_W-1:0]} + 1'b1;
      high_reg <= value[31:HALF_W];
      result_reg <= {
        high_reg + {{(HALF_W - 1) {1'b0}}, low_sum_reg[HALF_W]}, low_sum_reg[HALF_W-1:0]
      };
    end
  end

  assign value_plus_one = result_reg;

endmodule
