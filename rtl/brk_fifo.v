// Bracken-RSP synchronous FIFO

module brk_fifo #(
    parameter DEPTH = 16,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     clear,
    input  wire                     wr_en,
    input  wire [WIDTH-1:0]         wr_data,
    input  wire                     rd_en,
    output wire [WIDTH-1:0]         rd_data,
    output wire                     empty,
    output wire                     full,
    output wire [$clog2(DEPTH):0]   count
);

  assign rd_data = {WIDTH{1'b0}};
  assign empty   = 1'b1;
  assign full    = 1'b0;
  assign count   = {($clog2(DEPTH) + 1) {1'b0}};

endmodule
