// Bracken-RSP range FFT

`include "brk_widths.vh"

module brk_rfft #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                in_valid,
    input  wire [          `BRK_RD_DATA_W-1:0] in_data,
    input  wire                                in_first,
    input  wire                                in_frame,
    input  wire                                in_last,
    output reg                                 prof_valid,
    output reg  [                        47:0] prof_data,
    output reg  [$clog2(SAMPLES_PER_RAMP)-2:0] prof_bin,
    output reg                                 prof_lane,
    output reg                                 prof_frame,
    output reg                                 prof_first,
    output reg                                 prof_last,
    output wire                                busy
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam N = SAMPLES_PER_RAMP;
  localparam WORD_W = 2 * PROF_W;
  localparam integer START_POINT = N - 4;
  localparam integer LAST_POINT = N - 1;
  localparam integer LAST_BIN = NUM_BINS - 1;
  localparam FLIGHT_W = 2;

  // Transform both frames
  wire              fft_valid;
  wire              fft_first;
  wire [LOG2_N-1:0] fft_index;
  wire [PROF_W-1:0] fft_re;
  wire [PROF_W-1:0] fft_im;

  brk_fft_sdf #(
      .LOG2_SIZE(LOG2_N),
      .IN_W     (WIN_W),
      .OUT_W    (PROF_W)
  ) u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_first (in_first),
      .in_re    (in_data[WIN_W-1:0]),
      .in_im    (in_data[2*WIN_W-1:WIN_W]),
      .out_valid(fft_valid),
      .out_first(fft_first),
      .out_index(fft_index),
      .out_re   (fft_re),
      .out_im   (fft_im)
  );

  // Queue the frame numbers
  reg  [1:0] queue_count_reg;
  reg        queue_head_reg;
  reg        queue_tail_reg;
  wire       push;
  wire       pop;

  assign push = in_valid & in_first;
  assign pop  = fft_valid & fft_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count_reg <= 2'd0;
      queue_head_reg  <= 1'b0;
      queue_tail_reg  <= 1'b0;
    end else begin
      queue_count_reg <= queue_count_reg + {1'b0, push} - {1'b0, pop};
      if (pop) begin
        queue_head_reg <= (queue_count_reg == 2'd2) ? queue_tail_reg : in_frame;
      end else if (push && queue_count_reg == 2'd0) begin
        queue_head_reg <= in_frame;
      end
      if (push) begin
        queue_tail_reg <= in_frame;
      end
    end
  end

  // Write each frame into its bank
  reg               write_bank_reg;
  wire              write_bank;
  wire [LOG2_N-1:0] write_point;

  assign write_bank = fft_first ? queue_head_reg : write_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_bank_reg <= 1'b0;
    end else if (fft_valid) begin
      write_bank_reg <= write_bank;
    end
  end

  genvar position;
  generate
    for (position = 0; position < LOG2_N; position = position + 1) begin : g_reverse
      assign write_point[position] = fft_index[LOG2_N-1-position];
    end
  endgenerate

  // Read Z(k) then Z(N-k) for every bin
  reg               pass_active_reg;
  reg  [LOG2_N-1:0] pass_count_reg;
  reg               pass_bank_reg;
  wire              pass_start;
  wire [ BIN_W-1:0] pass_bin;
  wire [LOG2_N-1:0] read_point;
  wire [WORD_W-1:0] read_data;

  // Start three points before the frame ends. The last three words written are read later
  // in the pass than they are written.
  assign pass_start = fft_valid & (write_point == START_POINT[LOG2_N-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_active_reg <= 1'b0;
      pass_count_reg  <= {LOG2_N{1'b0}};
      pass_bank_reg   <= 1'b0;
    end else if (pass_start) begin
      pass_active_reg <= 1'b1;
      pass_count_reg  <= {LOG2_N{1'b0}};
      pass_bank_reg   <= write_bank;
    end else if (pass_active_reg) begin
      pass_active_reg <= pass_count_reg != LAST_POINT[LOG2_N-1:0];
      pass_count_reg  <= pass_count_reg + 1'b1;
    end
  end

  assign pass_bin   = pass_count_reg[LOG2_N-1:1];
  assign read_point = pass_count_reg[0] ? {LOG2_N{1'b0}} - {1'b0, pass_bin} : {1'b0, pass_bin};

  brk_ram_1r1w #(
      .DEPTH(2 * N),
      .WIDTH(WORD_W)
  ) u_sep_ram (
      .clk    (clk),
      .wr_en  (fft_valid),
      .wr_addr({write_bank, fft_index}),
      .wr_data({fft_im, fft_re}),
      .rd_en  (pass_active_reg),
      .rd_addr({pass_bank_reg, read_point}),
      .rd_data(read_data)
  );

  // Align the tags with the read data
  reg [       1:0] read_valid_pipe_reg;
  reg [LOG2_N-1:0] read_count_pipe_reg [0:1];
  reg [       1:0] read_bank_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_pipe_reg <= 2'b00;
    end else begin
      read_valid_pipe_reg <= {read_valid_pipe_reg[0], pass_active_reg};
    end
  end

  always @(posedge clk) begin
    read_count_pipe_reg[0] <= pass_count_reg;
    read_count_pipe_reg[1] <= read_count_pipe_reg[0];
    read_bank_pipe_reg     <= {read_bank_pipe_reg[0], pass_bank_reg};
  end

  // Hold the pair of words
  wire              read_valid;
  wire              read_mirror;
  wire [ BIN_W-1:0] read_bin;
  reg  [WORD_W-1:0] bin_word_reg;
  reg  [WORD_W-1:0] pair_bin_reg;
  reg  [WORD_W-1:0] pair_mirror_reg;
  reg               pair_valid_reg;
  reg  [ BIN_W-1:0] pair_bin_index_reg;
  reg               pair_bank_reg;

  assign read_valid  = read_valid_pipe_reg[1];
  assign read_mirror = read_count_pipe_reg[1][0];
  assign read_bin    = read_count_pipe_reg[1][LOG2_N-1:1];

  always @(posedge clk) begin
    if (read_valid && !read_mirror) begin
      bin_word_reg <= read_data;
    end
    if (read_valid && read_mirror) begin
      pair_bin_reg       <= bin_word_reg;
      pair_mirror_reg    <= read_data;
      pair_bin_index_reg <= read_bin;
      pair_bank_reg      <= read_bank_pipe_reg[1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= read_valid & read_mirror;
    end
  end

  // Take lane a from the fresh pair and lane b from the held one
  wire              lane_a;
  wire [WORD_W-1:0] bin_word;
  wire [WORD_W-1:0] mirror_word;
  wire [PROF_W-1:0] add_left;
  wire [PROF_W-1:0] add_right;
  wire [PROF_W-1:0] sub_left;
  wire [PROF_W-1:0] sub_right;
  wire [PROF_W-1:0] half_sum;
  wire [PROF_W-1:0] half_diff;
  wire              odd_sum;
  wire              odd_diff;

  assign lane_a = read_valid & read_mirror;
  assign bin_word = lane_a ? bin_word_reg : pair_bin_reg;
  assign mirror_word = lane_a ? read_data : pair_mirror_reg;

  // Pick the operands of each lane
  assign add_left = lane_a ? bin_word[PROF_W-1:0] : bin_word[WORD_W-1:PROF_W];
  assign add_right = lane_a ? mirror_word[PROF_W-1:0] : mirror_word[WORD_W-1:PROF_W];
  assign sub_left = lane_a ? bin_word[WORD_W-1:PROF_W] : mirror_word[PROF_W-1:0];
  assign sub_right = lane_a ? mirror_word[WORD_W-1:PROF_W] : bin_word[PROF_W-1:0];

  // Halve the sum and difference
  assign half_sum = {add_left[PROF_W-1], add_left[PROF_W-1:1]} +
      {add_right[PROF_W-1], add_right[PROF_W-1:1]} +
      {{(PROF_W - 1) {1'b0}}, add_left[0] & add_right[0]};
  assign half_diff = {sub_left[PROF_W-1], sub_left[PROF_W-1:1]} +
      ~{sub_right[PROF_W-1], sub_right[PROF_W-1:1]} +
      {{(PROF_W - 1) {1'b0}}, sub_left[0] | ~sub_right[0]};
  assign odd_sum = add_left[0] ^ add_right[0];
  assign odd_diff = sub_left[0] ^ sub_right[0];

  reg              half_valid_reg;
  reg              half_lane_reg;
  reg [ BIN_W-1:0] half_bin_reg;
  reg              half_frame_reg;
  reg [PROF_W-1:0] half_re_reg;
  reg [PROF_W-1:0] half_im_reg;
  reg              half_odd_re_reg;
  reg              half_odd_im_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      half_valid_reg <= 1'b0;
    end else begin
      half_valid_reg <= lane_a | pair_valid_reg;
    end
  end

  always @(posedge clk) begin
    half_lane_reg   <= ~lane_a;
    half_bin_reg    <= lane_a ? read_bin : pair_bin_index_reg;
    half_frame_reg  <= lane_a ? read_bank_pipe_reg[1] : pair_bank_reg;
    half_re_reg     <= half_sum;
    half_im_reg     <= half_diff;
    half_odd_re_reg <= odd_sum;
    half_odd_im_reg <= odd_diff;
  end

  // Round to even and register the profile
  always @(posedge clk) begin
    if (!rst_n) begin
      prof_valid <= 1'b0;
      prof_first <= 1'b0;
      prof_last  <= 1'b0;
    end else begin
      prof_valid <= half_valid_reg;
      prof_first <= half_valid_reg & ~half_frame_reg & ~half_lane_reg &
          (half_bin_reg == {BIN_W{1'b0}});
      prof_last <= half_valid_reg & half_frame_reg & half_lane_reg & (half_bin_reg == LAST_BIN[BIN_W-1:0]);
    end
  end

  always @(posedge clk) begin
    prof_bin <= half_bin_reg;
    prof_lane <= half_lane_reg;
    prof_frame <= half_frame_reg;
    prof_data <= {
      half_im_reg + {{(PROF_W - 1) {1'b0}}, half_odd_im_reg & half_im_reg[0]},
      half_re_reg + {{(PROF_W - 1) {1'b0}}, half_odd_re_reg & half_re_reg[0]}
    };
  end

  // Count the chirps in flight
  reg  [FLIGHT_W-1:0] flight_reg;
  wire                chirp_in;

  assign chirp_in = in_valid & in_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_reg <= {FLIGHT_W{1'b0}};
    end else begin
      flight_reg <= flight_reg + {{(FLIGHT_W - 1) {1'b0}}, chirp_in} -
          {{(FLIGHT_W - 1) {1'b0}}, prof_last};
    end
  end

  // Leave in_valid out of busy, because the busy of brk_ingest is high in
  // every cycle of rd_valid. That keeps the input off the busy output.
  assign busy = flight_reg != {FLIGHT_W{1'b0}};

endmodule
