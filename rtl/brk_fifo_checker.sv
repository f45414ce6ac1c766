// Bracken-RSP FIFO checker

module brk_fifo_checker #(
    parameter DEPTH = 16,
    parameter WIDTH = 32
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   clear,
    input wire                   wr_en,
    input wire                   rd_en,
    input wire                   empty,
    input wire                   full,
    input wire [$clog2(DEPTH):0] count
);

  // Sample the reset for the disable conditions. They read rst_n after the
  // clock edge, so without this an attempt that starts in a one-cycle reset
  // would run on.
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) wr_en |-> !full)
  else $error("write to a full FIFO (depth %0d)", DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) rd_en |-> !empty)
  else $error("read from an empty FIFO (depth %0d)", DEPTH);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) count <= DEPTH)
  else $error("FIFO count %0d above depth %0d", count, DEPTH);

  a_full_count :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) full == (count == DEPTH))
  else $error("full flag disagrees with count %0d", count);

  a_empty_count :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !empty |-> count != 0)
  else $error("head shown with a count of zero");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !$past(
      clear
  ) && $past(
      rst_n
  ) |-> count == $past(
      count
  ) + ($past(
      wr_en
  ) && !$past(
      full
  )) - ($past(
      rd_en
  ) && !$past(
      empty
  )))
  else $error("FIFO count stepped from %0d to %0d", $past(count), count);

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) clear |=> count == 0 && empty)
  else $error("clear left %0d entries", count);

endmodule

bind brk_fifo brk_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_brk_fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .wr_en(wr_en),
    .rd_en(rd_en),
    .empty(empty),
    .full (full),
    .count(count)
);
