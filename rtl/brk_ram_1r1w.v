// Bracken-RSP one-read one-write RAM wrapper

module brk_ram_1r1w #(
    parameter DEPTH = 128,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [WIDTH-1:0]         wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output reg  [WIDTH-1:0]         rd_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] array_out_reg;
  reg             rd_en_reg;

  // Write port
  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  // Read port, array then output register
  always @(posedge clk) begin
    rd_en_reg <= rd_en;
    if (rd_en) array_out_reg <= mem[rd_addr];
    if (rd_en_reg) rd_data <= array_out_reg;
  end

endmodule
