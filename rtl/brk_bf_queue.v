// Bracken-RSP beamformer slow-time sample queue

module brk_bf_queue #(
    parameter DEPTH = 8,
    parameter WIDTH = 41
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] head,
    output wire             empty
);

  localparam PTR_W = $clog2(DEPTH);

  reg  [WIDTH-1:0] entry_reg     [0:DEPTH-1];
  reg  [PTR_W-1:0] write_ptr_reg;
  reg  [PTR_W-1:0] read_ptr_reg;
  reg  [  PTR_W:0] count_reg;

  wire             do_pop;

  // Status of the queue
  assign do_pop = pop & ~empty;
  assign empty  = count_reg == {(PTR_W + 1) {1'b0}};
  assign head   = entry_reg[read_ptr_reg];

  // Pointers and count. Every push is taken, because the ingest timeline
  // holds its windows back before the queue can fill.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (do_pop) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      if (push && !do_pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (do_pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Entries
  always @(posedge clk) begin
    if (push) begin
      entry_reg[write_ptr_reg] <= push_data;
    end
  end

endmodule
