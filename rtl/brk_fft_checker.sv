// Bracken-RSP FFT core checker

module brk_fft_checker #(
    parameter LOG2_SIZE = 9,
    parameter IN_W      = 16,
    parameter OUT_W     = 24
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_valid,
    input logic                 in_first,
    input logic [     IN_W-1:0] in_re,
    input logic [     IN_W-1:0] in_im,
    input logic                 out_valid,
    input logic                 out_first,
    input logic [LOG2_SIZE-1:0] out_index,
    input logic [    OUT_W-1:0] out_re,
    input logic [    OUT_W-1:0] out_im
);

  // Sample the reset for the disable conditions. They read rst_n after the
  // clock edge, so without this an attempt that starts in a one-cycle reset
  // would run on.
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam int SIZE = 1 << LOG2_SIZE;
  localparam int SCALE = IN_W + LOG2_SIZE - OUT_W;
  localparam int LATENCY = SIZE + LOG2_SIZE + SCALE + 5 * ((LOG2_SIZE - 1) / 2);

  // Count the points of open frames
  int in_count;
  int out_count;
  int in_frames;
  int out_frames;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count   <= 0;
      out_count  <= 0;
      in_frames  <= 0;
      out_frames <= 0;
    end else begin
      if (in_valid) begin
        in_count <= (in_first ? 1 : in_count + 1) % SIZE;
      end
      if (out_valid) begin
        out_count <= (out_first ? 1 : out_count + 1) % SIZE;
      end
      in_frames  <= in_frames + int'(in_valid && in_first);
      out_frames <= out_frames + int'(out_valid && out_first);
    end
  end

  function automatic logic [LOG2_SIZE-1:0] reverse(input int value);
    for (int position = 0; position < LOG2_SIZE; position++) begin
      reverse[position] = value[LOG2_SIZE-1-position];
    end
  endfunction

  // Check the input frames
  a_in_control_known :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !$isunknown(
      {in_valid, in_first}
  ));

  a_in_first_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) in_valid && in_first |-> in_count == 0);

  a_in_frame_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) in_count != 0 |-> in_valid && !in_first);

  a_in_point_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) in_valid && !in_first |-> in_count != 0);

  // Check the output frames
  a_out_latency :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      in_valid && in_first |-> ##LATENCY out_valid && out_first);

  a_out_first_has_input :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) out_valid && out_first |-> in_frames > out_frames);

  a_out_frame_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) out_count != 0 |-> out_valid && !out_first);

  a_out_point_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) out_valid && !out_first |-> out_count != 0);

  a_out_index_reversed :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) out_valid |-> out_index == reverse(
      out_first ? 0 : out_count
  ));

  a_out_frames_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) in_frames - out_frames <= 2);

  a_out_data_known :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) out_valid |-> !$isunknown(
      {out_index, out_re, out_im}
  ));

  a_in_data_known :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) in_valid |-> !$isunknown(
      {in_re, in_im}
  ));

endmodule

bind brk_fft_sdf brk_fft_checker #(
    .LOG2_SIZE(LOG2_SIZE),
    .IN_W     (IN_W),
    .OUT_W    (OUT_W)
) u_fft_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_first (in_first),
    .in_re    (in_re),
    .in_im    (in_im),
    .out_valid(out_valid),
    .out_first(out_first),
    .out_index(out_index),
    .out_re   (out_re),
    .out_im   (out_im)
);
