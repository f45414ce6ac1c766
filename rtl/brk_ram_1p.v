// Bracken-RSP one-port RAM wrapper

module brk_ram_1p #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [WIDTH-1:0]         wr_data,
    output reg  [WIDTH-1:0]         rd_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] array_out_reg;
  reg             rd_en_reg;

  // Array access
  always @(posedge clk) begin
    rd_en_reg <= en & ~we;
    if (en & we) mem[addr] <= wr_data;
    if (en & ~we) array_out_reg <= mem[addr];
    if (rd_en_reg) rd_data <= array_out_reg;
  end

endmodule
