// Bracken-RSP FFT frame tag delay

module brk_fft_tag #(
    parameter LOG2_SIZE = 9,
    parameter DELAY     = 256
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 in_first,
    output wire                 out_valid,
    output wire                 out_first,
    output wire [LOG2_SIZE-1:0] out_index
);

  localparam SIZE = 1 << LOG2_SIZE;
  localparam COUNT_W = $clog2(DELAY + 1);
  localparam integer COUNT_LOAD = DELAY - 1;
  localparam [LOG2_SIZE-1:0] LAST_INDEX = SIZE - 1;

  reg                  pending_reg;
  reg  [  COUNT_W-1:0] count_reg;
  reg                  active_reg;
  reg  [LOG2_SIZE-1:0] index_reg;

  wire                 fire;

  // Time the frame start
  assign fire = pending_reg & (count_reg == {COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      count_reg   <= {COUNT_W{1'b0}};
    end else if (in_first) begin
      pending_reg <= 1'b1;
      count_reg   <= COUNT_LOAD[COUNT_W-1:0];
    end else if (fire) begin
      pending_reg <= 1'b0;
    end else if (pending_reg) begin
      count_reg <= count_reg - 1'b1;
    end
  end

  // Count the points of the delayed frame
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      index_reg  <= {LOG2_SIZE{1'b0}};
    end else if (fire) begin
      active_reg <= 1'b1;
      index_reg  <= {{(LOG2_SIZE - 1) {1'b0}}, 1'b1};
    end else if (active_reg) begin
      active_reg <= index_reg != LAST_INDEX;
      index_reg  <= index_reg + 1'b1;
    end
  end

  assign out_valid = fire | active_reg;
  assign out_first = fire;
  assign out_index = fire ? {LOG2_SIZE{1'b0}} : index_reg;

endmodule
