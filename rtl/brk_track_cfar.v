// Bracken-RSP tracker CA-CFAR and peak list

`include "brk_widths.vh"

module brk_track_cfar #(
    parameter NUM_BINS = 256,
    parameter BIN_W    = 8
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire                    bank,
    input  wire [             3:0] guard,
    input  wire [             3:0] train,
    input  wire [             7:0] scale,
    output wire                    hp_rd_en,
    output wire                    hp_rd_bank,
    output wire [       BIN_W-1:0] hp_rd_addr,
    input  wire [`BRK_POWER_W-1:0] hp_rd_data,
    output wire                    read_done,
    output wire                    done,
    output wire [             7:0] det_valid,
    output wire [         8*8-1:0] det_bin,
    output wire                    busy
);

  localparam POWER_W = 56;
  localparam PAIR_W = POWER_W + 2;
  localparam SUM_W = 62;
  localparam CHUNK = 24;
  localparam TOP_W = SUM_W - 2 * CHUNK;
  localparam GUARD_MAX = 7;
  localparam TRAIN_MAX = 15;
  localparam EXT_N = 2 * (GUARD_MAX + TRAIN_MAX) + 2;
  localparam TAP_W = 6;
  localparam TAP_N = 1 << TAP_W;
  localparam POS_W = BIN_W + 2;
  localparam COUNT_W = 5;
  localparam MAX_DET = 8;
  localparam RANGE_W = 8;
  localparam PROD_X_W = 61;
  localparam PROD_Y_W = 70;
  localparam CMP_W = 71;
  localparam LIST_LAT = 16;
  localparam [BIN_W+2:0] LAST_BIN = NUM_BINS[BIN_W+2:0] - 1'b1;
  localparam [BIN_W-1:0] LAST_ADDR = LAST_BIN[BIN_W-1:0];

  // Scan parameters, fixed for the hop
  reg [      3:0] guard_reg;
  reg [      3:0] train_reg;
  reg [      7:0] scale_reg;
  reg             bank_reg;
  reg [TAP_W-1:0] tap_right_reg;
  reg [TAP_W-1:0] tap_left_in_reg;
  reg [TAP_W-1:0] tap_left_out_reg;
  reg [TAP_W-1:0] tap_centre_reg;
  reg [POS_W-1:0] last_step_reg;

  always @(posedge clk) begin
    if (start) begin
      guard_reg <= guard;
      train_reg <= train;
      scale_reg <= scale;
      bank_reg <= bank;
      tap_right_reg <= {2'b00, train};
      tap_left_in_reg <= {1'b0, guard, 1'b0} + {2'b00, train} + 1'b1;
      tap_left_out_reg <= {1'b0, guard, 1'b0} + {1'b0, train, 1'b0} + 1'b1;
      tap_centre_reg <= {2'b00, guard} + {2'b00, train};
      last_step_reg    <= LAST_BIN[POS_W-1:0] + {{(POS_W - 4) {1'b0}}, guard} +
          {{(POS_W - 4) {1'b0}}, train};
    end
  end

  // Bank read, one bin a cycle
  reg             reading_reg;
  reg [BIN_W-1:0] read_addr_reg;
  reg [      1:0] data_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg    <= 1'b0;
      data_valid_reg <= 2'b00;
    end else begin
      if (start) reading_reg <= 1'b1;
      else if (read_addr_reg == LAST_ADDR) reading_reg <= 1'b0;
      data_valid_reg <= {data_valid_reg[0], reading_reg};
    end
  end

  always @(posedge clk) begin
    if (start) read_addr_reg <= {BIN_W{1'b0}};
    else if (reading_reg) read_addr_reg <= read_addr_reg + 1'b1;
  end

  assign hp_rd_en   = reading_reg;
  assign hp_rd_bank = bank_reg;
  assign hp_rd_addr = read_addr_reg;
  assign read_done  = data_valid_reg[1] & ~data_valid_reg[0];

  // Zero-padded stream, one step a cycle; step h evaluates bin h - guard - train
  reg                streaming_reg;
  reg  [  POS_W-1:0] step_reg;
  wire               stream_start = data_valid_reg[1] & ~streaming_reg & (step_reg == 0);
  wire               step_valid = streaming_reg | stream_start;
  wire               step_last = step_valid & (step_reg == last_step_reg);
  wire [POWER_W-1:0] stream_in = data_valid_reg[1] ? hp_rd_data : {POWER_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      streaming_reg <= 1'b0;
    end else if (step_last) begin
      streaming_reg <= 1'b0;
    end else if (stream_start) begin
      streaming_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (start) step_reg <= {POS_W{1'b0}};
    else if (step_valid) step_reg <= step_reg + 1'b1;
  end

  // Window of the last EXT_N - 1 steps; tap k is the value of step h - k
  reg  [(EXT_N-1)*POWER_W-1:0] window_reg;
  wire [    TAP_N*POWER_W-1:0] ext = {{((TAP_N - EXT_N) * POWER_W) {1'b0}}, window_reg, stream_in};

  always @(posedge clk) begin
    if (start) window_reg <= {((EXT_N - 1) * POWER_W) {1'b0}};
    else if (step_valid) window_reg <= ext[(EXT_N-1)*POWER_W-1:0];
  end

  // Evaluation stage: taps, bin position and cell count
  wire [TAP_W-1:0] tap_below = tap_centre_reg + 1'b1;
  wire [TAP_W-1:0] tap_above = tap_centre_reg - 1'b1;
  wire [POS_W-1:0] centre_pos = step_reg - {{(POS_W - TAP_W) {1'b0}}, tap_centre_reg};
  wire centre_exists = ~centre_pos[POS_W-1];
  wire [POS_W:0] left_span = {1'b0, centre_pos} - {{(POS_W - 3) {1'b0}}, guard_reg};
  wire [POS_W:0] right_span = LAST_BIN - {1'b0, centre_pos} - {{(POS_W - 3) {1'b0}}, guard_reg};
  wire [COUNT_W-1:0] left_count = left_span[POS_W] ? {COUNT_W{1'b0}} :
      (left_span > {{(POS_W - 3) {1'b0}}, train_reg}) ? {1'b0, train_reg} :
      left_span[COUNT_W-1:0];
  wire [COUNT_W-1:0] right_count = right_span[POS_W] ? {COUNT_W{1'b0}} :
      (right_span > {{(POS_W - 3) {1'b0}}, train_reg}) ? {1'b0, train_reg} :
      right_span[COUNT_W-1:0];

  reg eval_valid_reg;
  reg eval_bin_reg;
  reg eval_last_reg;
  reg [RANGE_W-1:0] eval_pos_reg;
  reg [COUNT_W-1:0] eval_count_reg;
  reg [POWER_W-1:0] enter_right_reg;
  reg [POWER_W-1:0] enter_left_reg;
  reg [POWER_W-1:0] leave_right_reg;
  reg [POWER_W-1:0] leave_left_reg;
  reg [POWER_W-1:0] centre_reg;
  reg [POWER_W-1:0] below_reg;
  reg [POWER_W-1:0] above_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      eval_valid_reg <= 1'b0;
    end else begin
      eval_valid_reg <= step_valid;
    end
  end

  always @(posedge clk) begin
    eval_bin_reg    <= centre_exists;
    eval_last_reg   <= step_last;
    eval_pos_reg    <= centre_pos[RANGE_W-1:0];
    eval_count_reg  <= left_count + right_count;
    enter_right_reg <= stream_in;
    enter_left_reg  <= ext[tap_left_in_reg*POWER_W+:POWER_W];
    leave_right_reg <= ext[tap_right_reg*POWER_W+:POWER_W];
    leave_left_reg  <= ext[tap_left_out_reg*POWER_W+:POWER_W];
    centre_reg      <= ext[tap_centre_reg*POWER_W+:POWER_W];
    below_reg       <= ext[tap_below*POWER_W+:POWER_W];
    above_reg       <= ext[tap_above*POWER_W+:POWER_W];
  end

  // Window sum change: cells entering minus cells leaving
  wire [POWER_W:0] entering;
  wire [POWER_W:0] leaving;
  wire [ PAIR_W:0] delta_full;

  brk_track_add #(
      .WIDTH(POWER_W)
  ) u_entering (
      .clk     (clk),
      .a       (enter_right_reg),
      .b       (enter_left_reg),
      .carry_in(1'b0),
      .sum     (entering)
  );

  brk_track_add #(
      .WIDTH(POWER_W)
  ) u_leaving (
      .clk     (clk),
      .a       (leave_right_reg),
      .b       (leave_left_reg),
      .carry_in(1'b0),
      .sum     (leaving)
  );

  brk_track_add #(
      .WIDTH(PAIR_W)
  ) u_delta (
      .clk     (clk),
      .a       ({1'b0, entering}),
      .b       (~{1'b0, leaving}),
      .carry_in(1'b1),
      .sum     (delta_full)
  );

  // Window sum Z, accumulated 24 bits a cycle with the carries registered; only
  // steps of this scan are added, because the adders still hold older values
  localparam DELTA_LAT = 6;

  reg [DELTA_LAT-1:0] delta_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || start) delta_valid_reg <= {DELTA_LAT{1'b0}};
    else delta_valid_reg <= {delta_valid_reg[DELTA_LAT-2:0], eval_valid_reg};
  end

  wire [ SUM_W-1:0] delta = delta_valid_reg[DELTA_LAT-1] ?
      {{(SUM_W - PAIR_W) {delta_full[PAIR_W-1]}}, delta_full[PAIR_W-1:0]} : {SUM_W{1'b0}};
  reg [CHUNK-1:0] sum_low_reg;
  reg [CHUNK-1:0] sum_mid_reg;
  reg [TOP_W-1:0] sum_top_reg;
  reg carry_low_reg;
  reg carry_mid_reg;
  reg [CHUNK-1:0] delta_mid_reg;
  reg [TOP_W-1:0] delta_top_reg;
  reg [TOP_W-1:0] delta_top_d_reg;
  reg [CHUNK-1:0] sum_low_d_reg;
  wire [CHUNK:0] low_next = {1'b0, sum_low_reg} + {1'b0, delta[CHUNK-1:0]};
  wire [   CHUNK:0] mid_next = {1'b0, sum_mid_reg} + {1'b0, delta_mid_reg} +
      {{CHUNK{1'b0}}, carry_low_reg};

  always @(posedge clk) begin
    if (start) begin
      sum_low_reg   <= {CHUNK{1'b0}};
      sum_mid_reg   <= {CHUNK{1'b0}};
      sum_top_reg   <= {TOP_W{1'b0}};
      carry_low_reg <= 1'b0;
      carry_mid_reg <= 1'b0;
    end else begin
      sum_low_reg   <= low_next[CHUNK-1:0];
      carry_low_reg <= low_next[CHUNK];
      sum_mid_reg   <= mid_next[CHUNK-1:0];
      carry_mid_reg <= mid_next[CHUNK];
      sum_top_reg   <= sum_top_reg + delta_top_d_reg + {{(TOP_W - 1) {1'b0}}, carry_mid_reg};
    end
  end

  always @(posedge clk) begin
    if (start) begin
      delta_mid_reg   <= {CHUNK{1'b0}};
      delta_top_reg   <= {TOP_W{1'b0}};
      delta_top_d_reg <= {TOP_W{1'b0}};
    end else begin
      delta_mid_reg   <= delta[2*CHUNK-1:CHUNK];
      delta_top_reg   <= delta[SUM_W-1:2*CHUNK];
      delta_top_d_reg <= delta_top_reg;
    end
    sum_low_d_reg <= sum_low_reg;
  end


  // Side band of the evaluated bin, delayed to the window sum
  localparam SUM_LAT = 9;
  localparam SIDE_W = 1 + 1 + 1 + RANGE_W + COUNT_W + POWER_W;

  wire [SIDE_W-1:0] side_in = {
    eval_valid_reg, eval_bin_reg, eval_last_reg, eval_pos_reg, eval_count_reg, centre_reg
  };
  reg [SIDE_W-1:0] side_reg[0:SUM_LAT-1];
  integer index;

  always @(posedge clk) begin
    side_reg[0] <= side_in;
    for (index = 1; index < SUM_LAT; index = index + 1) side_reg[index] <= side_reg[index-1];
  end

  wire [SIDE_W-1:0] side_sum = side_reg[SUM_LAT-1];

  // Products 16 n P(r) and SCALE Z from pieces. The 24-bit pieces are
  // multiplied in 12-bit halves a cycle early, from the registers that the
  // window sum and the side band are delayed from, so the latency stays.
  localparam HALF_CHUNK = CHUNK / 2;

  wire    [POWER_W-1:0] early_centre = side_reg[SUM_LAT-2][POWER_W-1:0];
  wire    [COUNT_W-1:0] early_count = side_reg[SUM_LAT-2][POWER_W+:COUNT_W];
  wire    [2*CHUNK-1:0] early_window = {sum_mid_reg, sum_low_d_reg};
  reg     [       16:0] x_half_reg                                          [0:3];
  reg     [       19:0] y_half_reg                                          [0:3];
  reg     [       12:0] x_top_early_reg;
  reg     [       28:0] x_low_reg;
  reg     [       28:0] x_mid_reg;
  reg     [       12:0] x_top_reg;
  reg     [       31:0] y_low_reg;
  reg     [       31:0] y_mid_reg;
  reg     [       21:0] y_top_reg;
  reg     [ SIDE_W-1:0] side_prod_reg;
  wire    [ PROD_X_W:0] product_x;
  wire    [ PROD_Y_W:0] product_y;
  integer               half;

  // Multiply the halves
  always @(posedge clk) begin
    for (half = 0; half < 4; half = half + 1) begin
      x_half_reg[half] <= {12'd0, early_count} * {5'd0, early_centre[half*HALF_CHUNK+:HALF_CHUNK]};
      y_half_reg[half] <= {12'd0, scale_reg} * {8'd0, early_window[half*HALF_CHUNK+:HALF_CHUNK]};
    end
    x_top_early_reg <= {8'd0, early_count} * {5'd0, early_centre[POWER_W-1:2*CHUNK]};
  end

  // Join the halves
  always @(posedge clk) begin
    x_low_reg     <= {x_half_reg[1], 12'd0} + {12'd0, x_half_reg[0]};
    x_mid_reg     <= {x_half_reg[3], 12'd0} + {12'd0, x_half_reg[2]};
    x_top_reg     <= x_top_early_reg;
    y_low_reg     <= {y_half_reg[1], 12'd0} + {12'd0, y_half_reg[0]};
    y_mid_reg     <= {y_half_reg[3], 12'd0} + {12'd0, y_half_reg[2]};
    y_top_reg     <= {14'd0, scale_reg} * {8'd0, sum_top_reg};
    side_prod_reg <= side_sum;
  end

  brk_track_add #(
      .WIDTH(PROD_X_W)
  ) u_product_x (
      .clk     (clk),
      .a       ({x_top_reg, 19'd0, x_low_reg}),
      .b       ({8'd0, x_mid_reg, 24'd0}),
      .carry_in(1'b0),
      .sum     (product_x)
  );

  brk_track_add #(
      .WIDTH(PROD_Y_W)
  ) u_product_y (
      .clk     (clk),
      .a       ({y_top_reg, 16'd0, y_low_reg}),
      .b       ({14'd0, y_mid_reg, 24'd0}),
      .carry_in(1'b0),
      .sum     (product_y)
  );

  // Compare SCALE Z >= 16 n P(r); the bin is detected when it fails
  wire [CMP_W:0] compare;

  brk_track_add #(
      .WIDTH(CMP_W)
  ) u_compare (
      .clk     (clk),
      .a       (product_y),
      .b       (~{5'd0, product_x, 4'd0}),
      .carry_in(1'b1),
      .sum     (compare)
  );

  // Neighbour comparisons P(r) > P(r-1) and P(r) >= P(r+1)
  wire [POWER_W:0] below_minus_centre;
  wire [POWER_W:0] centre_minus_above;

  brk_track_add #(
      .WIDTH(POWER_W)
  ) u_below (
      .clk     (clk),
      .a       (below_reg),
      .b       (~centre_reg),
      .carry_in(1'b1),
      .sum     (below_minus_centre)
  );

  brk_track_add #(
      .WIDTH(POWER_W)
  ) u_above (
      .clk     (clk),
      .a       (centre_reg),
      .b       (~above_reg),
      .carry_in(1'b1),
      .sum     (centre_minus_above)
  );

  localparam PEAK_LAT = LIST_LAT - 3;

  localparam CMP_LAT = 6;

  reg [PEAK_LAT-1:0] peak_shape_reg;
  reg [SIDE_W-1:0] side_cmp_reg[0:CMP_LAT-1];

  always @(posedge clk) begin
    peak_shape_reg <= {
      peak_shape_reg[PEAK_LAT-2:0], ~below_minus_centre[POWER_W] & centre_minus_above[POWER_W]
    };
    side_cmp_reg[0] <= side_prod_reg;
    for (index = 1; index < CMP_LAT; index = index + 1)
    side_cmp_reg[index] <= side_cmp_reg[index-1];
  end

  // Step valid, reset, along the whole side band
  localparam STEP_LAT = SUM_LAT + 1 + CMP_LAT;

  reg [STEP_LAT-1:0] step_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || start) step_valid_reg <= {STEP_LAT{1'b0}};
    else step_valid_reg <= {step_valid_reg[STEP_LAT-2:0], eval_valid_reg};
  end

  // Peak candidate after the compare
  wire [SIDE_W-1:0] side_peak = side_cmp_reg[CMP_LAT-1];
  wire peak_step = step_valid_reg[STEP_LAT-1];
  wire peak_bin_exists = side_peak[SIDE_W-2];
  wire peak_last = side_peak[SIDE_W-3];
  wire [RANGE_W-1:0] peak_pos = side_peak[COUNT_W+POWER_W+:RANGE_W];
  wire [COUNT_W-1:0] peak_count = side_peak[POWER_W+:COUNT_W];
  wire [POWER_W-1:0] peak_power = side_peak[POWER_W-1:0];
  wire peak_found = peak_step & peak_bin_exists & (peak_count != 0) & ~compare[CMP_W] &
      peak_shape_reg[PEAK_LAT-1];

  // Sorted list: compare the candidate with every entry, 24 bits per chunk
  reg [MAX_DET-1:0] list_valid_reg;
  reg [MAX_DET*POWER_W-1:0] list_power_reg;
  reg [MAX_DET*RANGE_W-1:0] list_bin_reg;
  reg cand_valid_reg;
  reg cand_last_reg;
  reg [POWER_W-1:0] cand_power_reg;
  reg [RANGE_W-1:0] cand_bin_reg;
  reg [3*MAX_DET-1:0] cand_greater_reg;
  reg [2*MAX_DET-1:0] cand_equal_reg;

  genvar entry;
  generate
    for (entry = 0; entry < MAX_DET; entry = entry + 1) begin : g_compare
      wire [POWER_W-1:0] held = list_power_reg[entry*POWER_W+:POWER_W];

      always @(posedge clk) begin
        cand_greater_reg[3*entry]   <= peak_power[CHUNK-1:0] > held[CHUNK-1:0];
        cand_greater_reg[3*entry+1] <= peak_power[2*CHUNK-1:CHUNK] > held[2*CHUNK-1:CHUNK];
        cand_greater_reg[3*entry+2] <= peak_power[POWER_W-1:2*CHUNK] > held[POWER_W-1:2*CHUNK];
        cand_equal_reg[2*entry]     <= peak_power[2*CHUNK-1:CHUNK] == held[2*CHUNK-1:CHUNK];
        cand_equal_reg[2*entry+1]   <= peak_power[POWER_W-1:2*CHUNK] == held[POWER_W-1:2*CHUNK];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || start) begin
      cand_valid_reg <= 1'b0;
      cand_last_reg  <= 1'b0;
    end else begin
      cand_valid_reg <= peak_found;
      cand_last_reg  <= peak_step & peak_last;
    end
  end

  always @(posedge clk) begin
    cand_power_reg <= peak_power;
    cand_bin_reg   <= peak_pos;
  end

  // Insert ahead of the first entry that is empty or strictly weaker
  wire [MAX_DET-1:0] ahead;

  generate
    for (entry = 0; entry < MAX_DET; entry = entry + 1) begin : g_ahead
      wire [2:0] greater = cand_greater_reg[3*entry+:3];
      wire [1:0] equal = cand_equal_reg[2*entry+:2];

      assign ahead[entry] = ~list_valid_reg[entry] | greater[2] | (equal[1] & greater[1]) |
          (equal[1] & equal[0] & greater[0]);
    end
  endgenerate

  wire [MAX_DET-1:0] ahead_above = {ahead[MAX_DET-2:0], 1'b0};
  wire [MAX_DET-1:0] valid_above = {list_valid_reg[MAX_DET-2:0], 1'b0};
  wire [MAX_DET*POWER_W-1:0] power_above = {
    list_power_reg[(MAX_DET-1)*POWER_W-1:0], {POWER_W{1'b0}}
  };
  wire [MAX_DET*RANGE_W-1:0] bin_above = {list_bin_reg[(MAX_DET-1)*RANGE_W-1:0], {RANGE_W{1'b0}}};

  generate
    for (entry = 0; entry < MAX_DET; entry = entry + 1) begin : g_insert
      wire here = ahead[entry] & ~ahead_above[entry];
      wire below = ahead_above[entry];

      always @(posedge clk) begin
        if (!rst_n || start) begin
          list_valid_reg[entry] <= 1'b0;
        end else if (cand_valid_reg) begin
          if (here) list_valid_reg[entry] <= 1'b1;
          else if (below) list_valid_reg[entry] <= valid_above[entry];
        end
      end

      always @(posedge clk) begin
        if (cand_valid_reg & here) begin
          list_power_reg[entry*POWER_W+:POWER_W] <= cand_power_reg;
          list_bin_reg[entry*RANGE_W+:RANGE_W]   <= cand_bin_reg;
        end else if (cand_valid_reg & below) begin
          list_power_reg[entry*POWER_W+:POWER_W] <= power_above[entry*POWER_W+:POWER_W];
          list_bin_reg[entry*RANGE_W+:RANGE_W]   <= bin_above[entry*RANGE_W+:RANGE_W];
        end
      end
    end
  endgenerate

  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n) done_reg <= 1'b0;
    else done_reg <= cand_last_reg;
  end

  assign done = done_reg;
  assign det_valid = list_valid_reg;
  assign det_bin = list_bin_reg;
  assign busy      = reading_reg | (|data_valid_reg) | streaming_reg | eval_valid_reg |
      (|step_valid_reg) | cand_valid_reg | cand_last_reg | done_reg;

endmodule
