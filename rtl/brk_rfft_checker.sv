// Bracken-RSP range FFT checker

`include "brk_widths.vh"

module brk_rfft_checker #(
    parameter SAMPLES_PER_RAMP = 512
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    in_valid,
    input logic                                    in_first,
    input logic                                    in_frame,
    input logic                                    in_last,
    input logic                                    sep_wr_en,
    input logic                                    sep_wr_first,
    input logic [      $clog2(SAMPLES_PER_RAMP):0] sep_wr_addr,
    input logic                                    sep_rd_en,
    input logic [      $clog2(SAMPLES_PER_RAMP):0] sep_rd_addr,
    input logic                                    prof_valid,
    input logic [`BRK_BIN_W(SAMPLES_PER_RAMP)-1:0] prof_bin,
    input logic                                    prof_lane,
    input logic                                    prof_frame,
    input logic                                    prof_first,
    input logic                                    prof_last,
    input logic                                    busy
);

  // Sample the reset for the disable conditions. They read rst_n after the
  // clock edge, so without this an attempt that starts in a one-cycle reset
  // would run on.
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int N = SAMPLES_PER_RAMP;
  localparam int LOG2_N = $clog2(N);
  localparam int SCALE = LOG2_N == 9 ? 1 : 0;
  localparam int FFT_LATENCY = N + LOG2_N + SCALE + 5 * ((LOG2_N - 1) / 2);
  localparam int LATENCY = FFT_LATENCY + N + 2;

  // Count the stream positions
  int in_count;
  int out_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count  <= 0;
      out_count <= 0;
    end else begin
      if (in_valid) in_count <= (in_count + 1) % (2 * N);
      if (prof_valid) out_count <= (out_count + 1) % (2 * N);
    end
  end

  // Track each bank's fill and pass
  logic written[2][N];
  int reads_left[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_left <= '{0, 0};
      for (int bank = 0; bank < 2; bank++) begin
        for (int point = 0; point < N; point++) written[bank][point] <= 1'b0;
      end
    end else begin
      if (sep_wr_en && sep_wr_first) begin
        for (int point = 0; point < N; point++) written[sep_wr_addr[LOG2_N]][point] <= 1'b0;
        reads_left[sep_wr_addr[LOG2_N]] <= N;
      end
      if (sep_wr_en) written[sep_wr_addr[LOG2_N]][sep_wr_addr[LOG2_N-1:0]] <= 1'b1;
      if (sep_rd_en) begin
        reads_left[sep_rd_addr[LOG2_N]] <= reads_left[sep_rd_addr[LOG2_N]] - 1;
      end
    end
  end

  // Check the read-out stream
  a_in_control_known :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !$isunknown(
      {in_valid, in_first, in_frame, in_last}
  ));

  a_in_strobes_valid :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) in_first || in_last |-> in_valid);

  a_in_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) in_count != 0 |-> in_valid);

  a_in_first :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      in_valid |-> in_first == (in_count % N == 0));

  a_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) in_valid |-> in_frame == (in_count >= N));

  a_in_last :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      in_valid |-> in_last == (in_count == 2 * N - 1));

  // Check the separation buffer
  a_sep_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      sep_wr_en && sep_rd_en |-> sep_wr_addr != sep_rd_addr);

  a_sep_read_written :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      sep_rd_en |-> written[sep_rd_addr[LOG2_N]][sep_rd_addr[LOG2_N-1:0]]);

  a_sep_read_owed :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      sep_rd_en |-> reads_left[sep_rd_addr[LOG2_N]] > 0);

  a_sep_fill_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      sep_wr_en && sep_wr_first |-> reads_left[sep_wr_addr[LOG2_N]] == 0);

  // Check the profile stream
  a_prof_latency :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      in_valid && in_last |-> ##LATENCY prof_valid && prof_last);

  a_prof_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) out_count != 0 |-> prof_valid);

  a_prof_order :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      prof_valid |-> prof_frame == (out_count >= N) && int'(prof_bin) == (out_count % N) / 2 &&
          prof_lane == out_count[0]);

  a_prof_first :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      prof_valid |-> prof_first == (out_count == 0));

  a_prof_last :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      prof_valid |-> prof_last == (out_count == 2 * N - 1));

  a_prof_strobes_valid :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) prof_first || prof_last |-> prof_valid);

  // Busy from the cycle after a chirp's last point through its profile
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) prof_valid |-> busy);

  a_busy_chirp_in :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) in_valid && in_last |=> busy);

endmodule

bind brk_rfft brk_rfft_checker #(
    .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP)
) u_rfft_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_first    (in_first),
    .in_frame    (in_frame),
    .in_last     (in_last),
    .sep_wr_en   (fft_valid),
    .sep_wr_first(fft_first),
    .sep_wr_addr ({write_bank, fft_index}),
    .sep_rd_en   (pass_active_reg),
    .sep_rd_addr ({pass_bank_reg, read_point}),
    .prof_valid  (prof_valid),
    .prof_bin    (prof_bin),
    .prof_lane   (prof_lane),
    .prof_frame  (prof_frame),
    .prof_first  (prof_first),
    .prof_last   (prof_last),
    .busy        (busy)
);
