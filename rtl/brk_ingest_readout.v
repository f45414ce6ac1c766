// Bracken-RSP ingest read-out

`include "brk_widths.vh"

module brk_ingest_readout #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       start,
    input  wire                                       start_bank,
    input  wire [8*(12+$clog2(SAMPLES_PER_RAMP))-1:0] bank_sum,
    output wire                                       ram_rd_en,
    output wire                                       ram_rd_bank,
    output wire [       $clog2(SAMPLES_PER_RAMP)-1:0] ram_rd_addr,
    input  wire [                `BRK_ADC_DATA_W-1:0] ram_rd_data,
    output wire                                       rd_valid,
    output wire [                 `BRK_RD_DATA_W-1:0] rd_data,
    output wire                                       rd_first,
    output wire                                       rd_frame,
    output wire                                       rd_last,
    output wire                                       active,
    output wire                                       release_bank,
    output wire                                       busy
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam SUM_W = ADC_W + LOG2_N;
  localparam LANES = 4;
  localparam DIFF_W = ADC_W + 1;
  localparam PROD_W = DIFF_W + WIN_W + 1;
  localparam WIN_SHIFT = 12;
  localparam STAGES = 6;
  localparam BYTE_W = 8;
  localparam PART_W = DIFF_W + BYTE_W + 1;

  reg active_reg;
  reg bank_reg;
  reg [LOG2_N:0] point_reg;
  reg signed [ADC_W:0] mean_reg[0:LANES-1];

  // Pipeline tags, stage 1 is the cycle after the RAM read is issued
  reg [STAGES:1] valid_pipe_reg;
  reg [STAGES:1] first_pipe_reg;
  reg [STAGES:1] frame_pipe_reg;
  reg [STAGES:1] last_pipe_reg;
  reg [LOG2_N-1:0] index_d1_reg;
  reg [LOG2_N-1:0] index_d2_reg;
  reg signed [DIFF_W-1:0] diff_re_reg;
  reg signed [DIFF_W-1:0] diff_im_reg;
  reg signed [PART_W-1:0] part_low_re_reg;
  reg signed [PART_W-1:0] part_low_im_reg;
  reg signed [PART_W-1:0] part_high_re_reg;
  reg signed [PART_W-1:0] part_high_im_reg;
  reg signed [PROD_W-1:0] prod_re_reg;
  reg signed [PROD_W-1:0] prod_im_reg;
  reg signed [WIN_W-1:0] x_re_reg;
  reg signed [WIN_W-1:0] x_im_reg;
  wire [WIN_W-1:0] window_value;

  wire [LOG2_N:0] last_point = {(LOG2_N + 1) {1'b1}};
  wire issue_last = active_reg & (point_reg == last_point);

  // Lane means, RNE(sum, log2 N)
  wire [4*SUM_W-1:0] start_sums = start_bank ? bank_sum[8*SUM_W-1:4*SUM_W] : bank_sum[4*SUM_W-1:0];
  wire signed [ADC_W:0] mean_next[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mean
      wire [SUM_W-1:0] sum_value = start_sums[SUM_W*lane+:SUM_W];
      wire signed [ADC_W:0] mean_floor = $signed({sum_value[SUM_W-1], sum_value[SUM_W-1:LOG2_N]});
      wire mean_up = rne_up(sum_value[LOG2_N-1:0], sum_value[LOG2_N]);

      assign mean_next[lane] = mean_floor + $signed({{ADC_W{1'b0}}, mean_up});
    end
  endgenerate

  // Round up when the remainder is above half, or exactly half with an odd quotient
  function rne_up;
    input [LOG2_N-1:0] remainder;
    input quotient_lsb;
    begin
      rne_up = remainder[LOG2_N-1] & ((|remainder[LOG2_N-2:0]) | quotient_lsb);
    end
  endfunction

  // Issue one RAM read a cycle, frame 0 then frame 1
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      bank_reg   <= 1'b0;
      point_reg  <= {(LOG2_N + 1) {1'b0}};
    end else if (start) begin
      active_reg <= 1'b1;
      bank_reg   <= start_bank;
      point_reg  <= {(LOG2_N + 1) {1'b0}};
    end else if (active_reg) begin
      point_reg <= point_reg + 1'b1;
      if (issue_last) active_reg <= 1'b0;
    end
  end

  integer mean_lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (mean_lane = 0; mean_lane < LANES; mean_lane = mean_lane + 1) begin
        mean_reg[mean_lane] <= {(ADC_W + 1) {1'b0}};
      end
    end else if (start) begin
      for (mean_lane = 0; mean_lane < LANES; mean_lane = mean_lane + 1) begin
        mean_reg[mean_lane] <= mean_next[mean_lane];
      end
    end
  end

  // Tags and window address
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {STAGES{1'b0}};
      first_pipe_reg <= {STAGES{1'b0}};
      frame_pipe_reg <= {STAGES{1'b0}};
      last_pipe_reg  <= {STAGES{1'b0}};
      index_d1_reg   <= {LOG2_N{1'b0}};
      index_d2_reg   <= {LOG2_N{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[STAGES-1:1], active_reg};
      first_pipe_reg <= {
        first_pipe_reg[STAGES-1:1], active_reg & (point_reg[LOG2_N-1:0] == {LOG2_N{1'b0}})
      };
      frame_pipe_reg <= {frame_pipe_reg[STAGES-1:1], point_reg[LOG2_N]};
      last_pipe_reg <= {last_pipe_reg[STAGES-1:1], issue_last};
      index_d1_reg <= point_reg[LOG2_N-1:0];
      index_d2_reg <= index_d1_reg;
    end
  end

  brk_rom_window #(
      .SAMPLES(SAMPLES_PER_RAMP)
  ) u_window (
      .clk (clk),
      .addr(index_d2_reg),
      .data(window_value)
  );

  // Remove the mean, stage 2
  wire frame_now = frame_pipe_reg[2];
  wire [ADC_W-1:0] sample_re = frame_now ? ram_rd_data[2*ADC_W+:ADC_W] : ram_rd_data[0+:ADC_W];
  wire [ADC_W-1:0] sample_im = frame_now ? ram_rd_data[3*ADC_W+:ADC_W] : ram_rd_data[ADC_W+:ADC_W];
  wire signed [ADC_W:0] mean_re = frame_now ? mean_reg[2] : mean_reg[0];
  wire signed [ADC_W:0] mean_im = frame_now ? mean_reg[3] : mean_reg[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      diff_re_reg <= {DIFF_W{1'b0}};
      diff_im_reg <= {DIFF_W{1'b0}};
    end else begin
      diff_re_reg <= $signed({sample_re[ADC_W-1], sample_re}) - mean_re;
      diff_im_reg <= $signed({sample_im[ADC_W-1], sample_im}) - mean_im;
    end
  end

  // Multiply by each byte of the window, stage 3
  wire signed [BYTE_W:0] window_low = $signed({1'b0, window_value[BYTE_W-1:0]});
  wire signed [BYTE_W:0] window_high = $signed({1'b0, window_value[WIN_W-1:BYTE_W]});

  always @(posedge clk) begin
    if (!rst_n) begin
      part_low_re_reg  <= {PART_W{1'b0}};
      part_low_im_reg  <= {PART_W{1'b0}};
      part_high_re_reg <= {PART_W{1'b0}};
      part_high_im_reg <= {PART_W{1'b0}};
    end else begin
      part_low_re_reg  <= diff_re_reg * window_low;
      part_low_im_reg  <= diff_im_reg * window_low;
      part_high_re_reg <= diff_re_reg * window_high;
      part_high_im_reg <= diff_im_reg * window_high;
    end
  end

  // Join the byte products, stage 4
  wire signed [PROD_W-1:0] low_re_ext = $signed(
      {{(PROD_W - PART_W) {part_low_re_reg[PART_W-1]}}, part_low_re_reg}
  );
  wire signed [PROD_W-1:0] low_im_ext = $signed(
      {{(PROD_W - PART_W) {part_low_im_reg[PART_W-1]}}, part_low_im_reg}
  );
  wire signed [PROD_W-1:0] high_re_shifted = $signed(
      {part_high_re_reg[PROD_W-BYTE_W-1:0], {BYTE_W{1'b0}}}
  );
  wire signed [PROD_W-1:0] high_im_shifted = $signed(
      {part_high_im_reg[PROD_W-BYTE_W-1:0], {BYTE_W{1'b0}}}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_re_reg <= {PROD_W{1'b0}};
      prod_im_reg <= {PROD_W{1'b0}};
    end else begin
      prod_re_reg <= low_re_ext + high_re_shifted;
      prod_im_reg <= low_im_ext + high_im_shifted;
    end
  end

  // Round to 16 bits, stage 5
  wire signed [PROD_W-WIN_SHIFT-1:0] floor_re = $signed(prod_re_reg[PROD_W-1:WIN_SHIFT]);
  wire signed [PROD_W-WIN_SHIFT-1:0] floor_im = $signed(prod_im_reg[PROD_W-1:WIN_SHIFT]);
  wire round_re = prod_re_reg[WIN_SHIFT-1] &
      ((|prod_re_reg[WIN_SHIFT-2:0]) | prod_re_reg[WIN_SHIFT]);
  wire round_im = prod_im_reg[WIN_SHIFT-1] &
      ((|prod_im_reg[WIN_SHIFT-2:0]) | prod_im_reg[WIN_SHIFT]);
  wire signed [PROD_W-WIN_SHIFT-1:0] rounded_re = floor_re + $signed(
      {{(PROD_W - WIN_SHIFT - 1) {1'b0}}, round_re}
  );
  wire signed [PROD_W-WIN_SHIFT-1:0] rounded_im = floor_im + $signed(
      {{(PROD_W - WIN_SHIFT - 1) {1'b0}}, round_im}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      x_re_reg <= {WIN_W{1'b0}};
      x_im_reg <= {WIN_W{1'b0}};
    end else begin
      x_re_reg <= $signed(rounded_re[WIN_W-1:0]);
      x_im_reg <= $signed(rounded_im[WIN_W-1:0]);
    end
  end

  assign ram_rd_en    = active_reg;
  assign ram_rd_bank  = bank_reg;
  assign ram_rd_addr  = point_reg[LOG2_N-1:0];
  assign rd_valid     = valid_pipe_reg[STAGES];
  assign rd_data      = {x_im_reg, x_re_reg};
  assign rd_first     = first_pipe_reg[STAGES];
  assign rd_frame     = frame_pipe_reg[STAGES];
  assign rd_last      = last_pipe_reg[STAGES];
  assign active       = active_reg;
  assign release_bank = issue_last;
  assign busy         = active_reg | (|valid_pipe_reg);

endmodule
