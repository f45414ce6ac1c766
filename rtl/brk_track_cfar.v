// Bracken-RSP tracker CA-CFAR and peak list

`include "brk_widths.vh"

module brk_track_cfar #(
    parameter NUM_BINS = 256,
    parameter BIN_W    = 8
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         armed,
    input  wire                         power_done,
    input  wire                         bank,
    input  wire [     `BRK_GUARD_W-1:0] guard,
    input  wire [     `BRK_TRAIN_W-1:0] train,
    input  wire [`BRK_CFAR_SCALE_W-1:0] scale,
    input  wire [     `BRK_RANGE_W-1:0] min_range,
    input  wire [`BRK_PEAK_WIDTH_W-1:0] peak_width,
    output wire                         hp_rd_en,
    output wire                         hp_rd_bank,
    output wire [            BIN_W-1:0] hp_rd_addr,
    input  wire [     `BRK_POWER_W-1:0] hp_rd_data,
    output wire                         read_done,
    output wire                         done,
    output wire [   `BRK_MAX_PEAKS-1:0] det_valid,
    output wire [ `BRK_PEAK_BINS_W-1:0] det_bin,
    output wire                         busy
);

  localparam POWER_W = 56;
  localparam DIFF_W = POWER_W + 1;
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
  localparam SIDES = 2;
  localparam PEAK_MAX = 7;
  localparam SHAPE_LINE = 32;
  localparam [BIN_W+2:0] LAST_BIN = NUM_BINS[BIN_W+2:0] - 1'b1;
  localparam [BIN_W-1:0] LAST_ADDR = LAST_BIN[BIN_W-1:0];

  // Start on the hop-power done while the rest of the unit waits for it
  wire start = armed & power_done;

  // Scan parameters, fixed for the hop. The evaluated bin trails the stream
  // by at least PEAK_MAX steps, so the peak test always has its neighbours.
  wire [TAP_W-1:0] cells_span = {2'b00, guard} + {2'b00, train};
  wire [TAP_W-1:0] centre_tap = (cells_span < PEAK_MAX) ? PEAK_MAX[TAP_W-1:0] : cells_span;

  reg  [      3:0] guard_reg;
  reg  [      3:0] train_reg;
  reg  [      7:0] scale_reg;
  reg  [      7:0] min_range_reg;
  reg  [      3:0] peak_width_reg;
  reg              bank_reg;
  reg  [TAP_W-1:0] tap_right_in_reg;
  reg  [TAP_W-1:0] tap_right_out_reg;
  reg  [TAP_W-1:0] tap_left_in_reg;
  reg  [TAP_W-1:0] tap_left_out_reg;
  reg  [TAP_W-1:0] tap_centre_reg;
  reg  [      4:0] shape_tap_reg;
  reg  [POS_W-1:0] last_step_reg;

  always @(posedge clk) begin
    if (start) begin
      guard_reg         <= guard;
      train_reg         <= train;
      scale_reg         <= scale;
      min_range_reg     <= min_range;
      peak_width_reg    <= peak_width;
      bank_reg          <= bank;
      tap_right_in_reg  <= centre_tap - cells_span;
      tap_right_out_reg <= centre_tap - {2'b00, guard};
      tap_left_in_reg   <= centre_tap + {2'b00, guard} + 1'b1;
      tap_left_out_reg  <= centre_tap + cells_span + 1'b1;
      tap_centre_reg    <= centre_tap;
      shape_tap_reg     <= centre_tap[4:0] - PEAK_MAX[4:0];
      last_step_reg     <= LAST_BIN[POS_W-1:0] + {{(POS_W - TAP_W) {1'b0}}, centre_tap};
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

  // Zero-padded stream, one step a cycle; step h evaluates bin h - centre tap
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

  // Peak shape of bin h - PEAK_MAX against its neighbours at fixed taps,
  // compared 24 bits per chunk
  wire [POWER_W-1:0] shape_centre = ext[PEAK_MAX*POWER_W+:POWER_W];
  reg [PEAK_MAX-1:0] over_below_reg[0:2];
  reg [PEAK_MAX-1:0] same_below_reg[1:2];
  reg [PEAK_MAX-1:0] over_above_reg[0:2];
  reg [PEAK_MAX-1:0] same_above_reg[0:2];
  reg [PEAK_MAX-1:0] shape_mask_reg;

  genvar offset;
  genvar chunk;
  generate
    for (offset = 1; offset <= PEAK_MAX; offset = offset + 1) begin : g_shape
      wire [POWER_W-1:0] below = ext[(PEAK_MAX+offset)*POWER_W+:POWER_W];
      wire [POWER_W-1:0] above = ext[(PEAK_MAX-offset)*POWER_W+:POWER_W];

      for (chunk = 0; chunk < 3; chunk = chunk + 1) begin : g_chunk
        localparam LSB = chunk * CHUNK;
        localparam PART_W = (POWER_W - LSB < CHUNK) ? POWER_W - LSB : CHUNK;

        always @(posedge clk) begin
          over_below_reg[chunk][offset-1] <= shape_centre[LSB+:PART_W] > below[LSB+:PART_W];
          over_above_reg[chunk][offset-1] <= shape_centre[LSB+:PART_W] > above[LSB+:PART_W];
          same_above_reg[chunk][offset-1] <= shape_centre[LSB+:PART_W] == above[LSB+:PART_W];
        end

        if (chunk > 0) begin : g_same_below
          always @(posedge clk) begin
            same_below_reg[chunk][offset-1] <= shape_centre[LSB+:PART_W] == below[LSB+:PART_W];
          end
        end
      end

      always @(posedge clk) begin
        shape_mask_reg[offset-1] <= offset > peak_width_reg;
      end
    end
  endgenerate

  // Join the chunks: strictly above the lower bins, at least the upper ones
  reg [SHAPE_LINE-1:0] shape_line_reg;
  wire [  PEAK_MAX-1:0] over_below = over_below_reg[2] | (same_below_reg[2] & over_below_reg[1]) |
      (same_below_reg[2] & same_below_reg[1] & over_below_reg[0]);
  wire [  PEAK_MAX-1:0] over_above = over_above_reg[2] | (same_above_reg[2] & over_above_reg[1]) |
      (same_above_reg[2] & same_above_reg[1] & over_above_reg[0]) |
      (same_above_reg[2] & same_above_reg[1] & same_above_reg[0]);
  wire [PEAK_MAX-1:0] shape_pass = shape_mask_reg | (over_below & over_above);

  always @(posedge clk) begin
    shape_line_reg <= {shape_line_reg[SHAPE_LINE-2:0], &shape_pass};
  end

  // Evaluation stage: taps, bin position and cell counts
  wire [POS_W-1:0] centre_pos = step_reg - {{(POS_W - TAP_W) {1'b0}}, tap_centre_reg};
  wire centre_exists = ~centre_pos[POS_W-1];
  wire centre_allowed = centre_pos[RANGE_W-1:0] >= min_range_reg;
  wire [POS_W:0] lead_span = {1'b0, centre_pos} - {{(POS_W - 3) {1'b0}}, guard_reg};
  wire [POS_W:0] lag_span = LAST_BIN - {1'b0, centre_pos} - {{(POS_W - 3) {1'b0}}, guard_reg};
  wire [COUNT_W-1:0] lead_count = lead_span[POS_W] ? {COUNT_W{1'b0}} :
      (lead_span > {{(POS_W - 3) {1'b0}}, train_reg}) ? {1'b0, train_reg} :
      lead_span[COUNT_W-1:0];
  wire [COUNT_W-1:0] lag_count = lag_span[POS_W] ? {COUNT_W{1'b0}} :
      (lag_span > {{(POS_W - 3) {1'b0}}, train_reg}) ? {1'b0, train_reg} :
      lag_span[COUNT_W-1:0];

  reg eval_valid_reg;
  reg eval_bin_reg;
  reg eval_last_reg;
  reg [RANGE_W-1:0] eval_pos_reg;
  reg [SIDES*COUNT_W-1:0] eval_count_reg;
  reg [SIDES*POWER_W-1:0] enter_reg;
  reg [SIDES*POWER_W-1:0] leave_reg;
  reg [POWER_W-1:0] centre_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      eval_valid_reg <= 1'b0;
    end else begin
      eval_valid_reg <= step_valid;
    end
  end

  // Side 0 is the leading cells (lower bins), side 1 the lagging cells
  always @(posedge clk) begin
    eval_bin_reg <= centre_exists & centre_allowed;
    eval_last_reg <= step_last;
    eval_pos_reg <= centre_pos[RANGE_W-1:0];
    eval_count_reg <= {lag_count, lead_count};
    enter_reg <= {ext[tap_right_in_reg*POWER_W+:POWER_W], ext[tap_left_in_reg*POWER_W+:POWER_W]};
    leave_reg <= {ext[tap_right_out_reg*POWER_W+:POWER_W], ext[tap_left_out_reg*POWER_W+:POWER_W]};
    centre_reg <= ext[tap_centre_reg*POWER_W+:POWER_W];
  end

  // Side band of the evaluated bin, delayed to the window sums
  localparam DELTA_LAT = 3;
  localparam SUM_LAT = 6;
  localparam SIDE_W = 1 + 1 + 1 + RANGE_W + SIDES * COUNT_W + POWER_W;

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

  reg [DELTA_LAT-1:0] delta_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || start) delta_valid_reg <= {DELTA_LAT{1'b0}};
    else delta_valid_reg <= {delta_valid_reg[DELTA_LAT-2:0], eval_valid_reg};
  end

  // Per side: window sum, products 16 n P(r) and SCALE Z, and their compare
  localparam HALF_CHUNK = CHUNK / 2;

  wire [ SIDES-1:0] side_pass;
  wire [SIDE_W-1:0] side_prod;
  reg  [SIDE_W-1:0] side_prod_reg;

  always @(posedge clk) begin
    side_prod_reg <= side_sum;
  end

  assign side_prod = side_prod_reg;

  genvar side;
  generate
    for (side = 0; side < SIDES; side = side + 1) begin : g_side
      wire [DIFF_W:0] delta_full;

      // Window sum change: the cell entering minus the cell leaving
      brk_track_add #(
          .WIDTH(DIFF_W)
      ) u_delta (
          .clk     (clk),
          .a       ({1'b0, enter_reg[side*POWER_W+:POWER_W]}),
          .b       (~{1'b0, leave_reg[side*POWER_W+:POWER_W]}),
          .carry_in(1'b1),
          .sum     (delta_full)
      );

      // Window sum Z, accumulated 24 bits a cycle with the carries registered;
      // only steps of this scan are added, because the adder still holds older values
      wire [SUM_W-1:0] delta = delta_valid_reg[DELTA_LAT-1] ?
          {{(SUM_W - DIFF_W) {delta_full[DIFF_W-1]}}, delta_full[DIFF_W-1:0]} : {SUM_W{1'b0}};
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
      wire [CHUNK:0] mid_next = {1'b0, sum_mid_reg} + {1'b0, delta_mid_reg} +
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

      // The 24-bit pieces are multiplied in 12-bit halves a cycle early, from
      // the registers that the window sum and the side band are delayed from
      wire [POWER_W-1:0] early_centre = side_reg[SUM_LAT-2][POWER_W-1:0];
      wire [COUNT_W-1:0] early_count = side_reg[SUM_LAT-2][POWER_W+side*COUNT_W+:COUNT_W];
      wire [2*CHUNK-1:0] early_window = {sum_mid_reg, sum_low_d_reg};
      reg [16:0] x_half_reg[0:3];
      reg [19:0] y_half_reg[0:3];
      reg [12:0] x_top_early_reg;
      reg [28:0] x_low_reg;
      reg [28:0] x_mid_reg;
      reg [12:0] x_top_reg;
      reg [31:0] y_low_reg;
      reg [31:0] y_mid_reg;
      reg [21:0] y_top_reg;
      wire [PROD_X_W:0] product_x;
      wire [PROD_Y_W:0] product_y;
      integer half;

      // Multiply the halves
      always @(posedge clk) begin
        for (half = 0; half < 4; half = half + 1) begin
          x_half_reg[half] <= {12'd0, early_count} *
              {5'd0, early_centre[half*HALF_CHUNK+:HALF_CHUNK]};
          y_half_reg[half] <= {12'd0, scale_reg} * {8'd0, early_window[half*HALF_CHUNK+:HALF_CHUNK]};
        end
        x_top_early_reg <= {8'd0, early_count} * {5'd0, early_centre[POWER_W-1:2*CHUNK]};
      end

      // Join the halves
      always @(posedge clk) begin
        x_low_reg <= {x_half_reg[1], 12'd0} + {12'd0, x_half_reg[0]};
        x_mid_reg <= {x_half_reg[3], 12'd0} + {12'd0, x_half_reg[2]};
        x_top_reg <= x_top_early_reg;
        y_low_reg <= {y_half_reg[1], 12'd0} + {12'd0, y_half_reg[0]};
        y_mid_reg <= {y_half_reg[3], 12'd0} + {12'd0, y_half_reg[2]};
        y_top_reg <= {14'd0, scale_reg} * {8'd0, sum_top_reg};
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

      // Compare SCALE Z >= 16 n P(r); the side passes when it fails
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

      assign side_pass[side] = ~compare[CMP_W];
    end
  endgenerate

  localparam CMP_LAT = 6;
  localparam STEP_LAT = SUM_LAT + 1 + CMP_LAT;

  reg [SIDE_W-1:0] side_cmp_reg[0:CMP_LAT-1];

  always @(posedge clk) begin
    side_cmp_reg[0] <= side_prod;
    for (index = 1; index < CMP_LAT; index = index + 1)
    side_cmp_reg[index] <= side_cmp_reg[index-1];
  end

  // Step valid, reset, along the whole side band
  reg [STEP_LAT-1:0] step_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || start) step_valid_reg <= {STEP_LAT{1'b0}};
    else step_valid_reg <= {step_valid_reg[STEP_LAT-2:0], eval_valid_reg};
  end

  // Peak shape of the bin that reaches the compare. The shape of bin b enters
  // the line two cycles after step b + PEAK_MAX, and bin b reaches the compare
  // STEP_LAT + 1 cycles after step b + centre tap, so the line tap follows the
  // centre tap.
  localparam [4:0] SHAPE_BASE = STEP_LAT - 1;

  wire [4:0] shape_delay = shape_tap_reg + SHAPE_BASE;
  wire shape_ok = shape_line_reg[shape_delay];

  // Peak candidate after the compare
  wire [SIDE_W-1:0] side_peak = side_cmp_reg[CMP_LAT-1];
  wire peak_step = step_valid_reg[STEP_LAT-1];
  wire peak_bin_ok = side_peak[SIDE_W-2];
  wire peak_last = side_peak[SIDE_W-3];
  wire [RANGE_W-1:0] peak_pos = side_peak[SIDES*COUNT_W+POWER_W+:RANGE_W];
  wire [COUNT_W-1:0] lead_cells = side_peak[POWER_W+:COUNT_W];
  wire [COUNT_W-1:0] lag_cells = side_peak[POWER_W+COUNT_W+:COUNT_W];
  wire [POWER_W-1:0] peak_power = side_peak[POWER_W-1:0];
  wire detected = ((lead_cells != 0) & side_pass[0]) | ((lag_cells != 0) & side_pass[1]);
  wire peak_found = peak_step & peak_bin_ok & detected & shape_ok;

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
