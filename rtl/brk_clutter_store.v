// Bracken-RSP clutter one-port store

module brk_clutter_store #(
    parameter DEPTH  = 1024,
    parameter ADDR_W = 10,
    parameter WORD_W = 136
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [WORD_W-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [WORD_W-1:0] wr_data,
    output wire              hold_valid
);

  // Write that waits for a read
  reg               hold_valid_reg;
  reg  [ADDR_W-1:0] hold_addr_reg;
  reg  [WORD_W-1:0] hold_data_reg;

  wire              write_due;
  wire [ADDR_W-1:0] write_addr;
  wire [WORD_W-1:0] write_data;
  wire              write_blocked;
  wire              port_en;
  wire              port_we;
  wire [ADDR_W-1:0] port_addr;

  assign write_due     = hold_valid_reg | wr_en;
  assign write_addr    = hold_valid_reg ? hold_addr_reg : wr_addr;
  assign write_data    = hold_valid_reg ? hold_data_reg : wr_data;
  assign write_blocked = write_due & rd_en;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= write_blocked;
    end
  end

  always @(posedge clk) begin
    if (write_blocked) begin
      hold_addr_reg <= write_addr;
      hold_data_reg <= write_data;
    end
  end

  // Port: a read takes it, else the due write
  assign port_en   = rd_en | write_due;
  assign port_we   = ~rd_en & write_due;
  assign port_addr = rd_en ? rd_addr : write_addr;

  brk_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk    (clk),
      .en     (port_en),
      .we     (port_we),
      .addr   (port_addr),
      .wr_data(write_data),
      .rd_data(rd_data)
  );

  assign hold_valid = hold_valid_reg;

endmodule
