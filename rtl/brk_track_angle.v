// Bracken-RSP tracker angle step

`include "brk_widths.vh"

module brk_track_angle #(
    parameter NUM_CH = 8,
    parameter BIN_W  = 8
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            start,
    input  wire [       `BRK_SECOND_W-1:0] second,
    input  wire [                     3:0] max_det,
    input  wire [      `BRK_MAX_PEAKS-1:0] det_found,
    input  wire [    `BRK_PEAK_BINS_W-1:0] det_bin,
    output wire                            cv_rd_en,
    output wire [$clog2(NUM_CH)+BIN_W-1:0] cv_rd_addr,
    input  wire [    `BRK_PROF_DATA_W-1:0] cv_rd_data,
    output wire                            vectors_read,
    output wire                            done,
    output wire [  `BRK_PEAK_ANGLES_W-1:0] det_angle,
    output wire [      `BRK_MAX_PEAKS-1:0] det_second_valid,
    output wire [  `BRK_PEAK_ANGLES_W-1:0] det_second_angle,
    output wire                            busy
);

  localparam CH_W = $clog2(NUM_CH);
  localparam DET_W = 3;
  localparam INDEX_W = DET_W + CH_W;
  localparam PART_W = 24;
  localparam COEF_W = 16;
  localparam ACC_W = 48;
  localparam HALF_W = ACC_W / 2;
  localparam POWER_W = 96;
  localparam FIELD_ANGLE_W = 4;
  localparam ADD_CHUNK = 16;
  localparam SQUARE_LAT = 17;
  localparam SUM_LAT = 3;
  localparam POWER_LAT = 6;
  localparam Y_HALF_W = PART_W / 2;
  localparam PIECE_PROD_W = Y_HALF_W + COEF_W;
  localparam [CH_W-1:0] LAST_CH = {CH_W{1'b1}};
  localparam [CH_W-1:0] ANGLE_FLIP = {1'b1, {(CH_W - 1) {1'b0}}};

  // Peaks kept by MAX_DET
  wire [`BRK_MAX_PEAKS-1:0] det_valid;

  genvar peak;
  generate
    for (peak = 0; peak < `BRK_MAX_PEAKS; peak = peak + 1) begin : g_kept
      localparam [3:0] PEAK_ID = peak;
      assign det_valid[peak] = det_found[peak] & (PEAK_ID < max_det);
    end
  endgenerate

  // Channel-vector reads, C per detection
  reg                    reading_reg;
  reg  [      DET_W-1:0] read_det_reg;
  reg  [       CH_W-1:0] read_ch_reg;
  reg  [            1:0] return_valid_reg;
  reg  [    INDEX_W-1:0] return_index0_reg;
  reg  [    INDEX_W-1:0] return_index1_reg;
  reg  [            1:0] return_last_reg;
  reg  [8*NUM_CH*48-1:0] vectors_reg;
  reg  [      DET_W-1:0] det_count_reg;
  wire                   read_last_ch = read_ch_reg == LAST_CH;
  wire [      DET_W-1:0] next_det = read_det_reg + 1'b1;
  wire                   read_last = read_last_ch & ((&read_det_reg) | ~det_valid[next_det]);
  wire                   none = start & ~det_valid[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg      <= 1'b0;
      return_valid_reg <= 2'b00;
      return_last_reg  <= 2'b00;
    end else begin
      if (start & det_valid[0]) reading_reg <= 1'b1;
      else if (reading_reg & read_last) reading_reg <= 1'b0;
      return_valid_reg <= {return_valid_reg[0], reading_reg};
      return_last_reg  <= {return_last_reg[0], reading_reg & read_last};
    end
  end

  // Register the read address from the next detection and channel. The peak
  // list is complete before the start and stays until the next detector
  // start, so its bins are stable from the cycle before the first read.
  reg  [CH_W+BIN_W-1:0] read_addr_reg;
  wire [     DET_W-1:0] read_det_next =
      start ? {DET_W{1'b0}} : (reading_reg & read_last_ch) ? next_det : read_det_reg;
  wire [      CH_W-1:0] read_ch_next =
      start ? {CH_W{1'b0}} : reading_reg ? read_ch_reg + 1'b1 : read_ch_reg;

  always @(posedge clk) begin
    read_det_reg  <= read_det_next;
    read_ch_reg   <= read_ch_next;
    read_addr_reg <= {read_ch_next, det_bin[read_det_next*8+:BIN_W]};
    if (reading_reg & read_last) det_count_reg <= read_det_reg;
    return_index0_reg <= {read_det_reg, read_ch_reg};
    return_index1_reg <= return_index0_reg;
    if (return_valid_reg[1]) vectors_reg[return_index1_reg*48+:48] <= cv_rd_data;
  end

  assign cv_rd_en   = reading_reg;
  assign cv_rd_addr = read_addr_reg;

  reg vectors_read_reg;

  always @(posedge clk) begin
    if (!rst_n) vectors_read_reg <= 1'b0;
    else vectors_read_reg <= return_last_reg[1] | none;
  end

  assign vectors_read = vectors_read_reg;

  // Beam sums, one channel a cycle: detection, then angle, then channel
  reg              computing_reg;
  reg  [DET_W-1:0] step_det_reg;
  reg  [ CH_W-1:0] step_angle_reg;
  reg  [ CH_W-1:0] step_ch_reg;
  wire             step_last_ch = step_ch_reg == LAST_CH;
  wire             step_last_angle = step_angle_reg == LAST_CH;
  wire             step_last = step_last_ch & step_last_angle & (step_det_reg == det_count_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      computing_reg <= 1'b0;
    end else begin
      if (return_last_reg[1]) computing_reg <= 1'b1;
      else if (computing_reg & step_last) computing_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (return_last_reg[1]) begin
      step_det_reg   <= {DET_W{1'b0}};
      step_angle_reg <= {CH_W{1'b0}};
      step_ch_reg    <= {CH_W{1'b0}};
    end else if (computing_reg) begin
      step_ch_reg <= step_ch_reg + 1'b1;
      if (step_last_ch) begin
        step_angle_reg <= step_angle_reg + 1'b1;
        if (step_last_angle) step_det_reg <= step_det_reg + 1'b1;
      end
    end
  end

  // Steering weight and channel vector
  wire [2*COEF_W-1:0] weight;

  brk_rom_steer #(
      .CHANNELS(NUM_CH)
  ) u_steer (
      .clk    (clk),
      .angle  (step_angle_reg ^ ANGLE_FLIP),
      .channel(step_ch_reg),
      .data   (weight)
  );

  localparam TAG_W = DET_W + CH_W + 3;

  reg                mul_valid_reg;
  reg [   TAG_W-1:0] mul_tag_reg;
  reg [2*PART_W-1:0] mul_y_reg;

  always @(posedge clk) begin
    if (!rst_n) mul_valid_reg <= 1'b0;
    else mul_valid_reg <= computing_reg;
  end

  always @(posedge clk) begin
    mul_tag_reg <= {
      step_ch_reg == {CH_W{1'b0}}, step_last_ch, step_last, step_det_reg, step_angle_reg
    };
    mul_y_reg <= vectors_reg[{step_det_reg, step_ch_reg}*48+:48];
  end

  // Real products of the complex multiply, each from two 12-bit halves of y
  reg                      part_valid_reg;
  reg [         TAG_W-1:0] part_tag_reg;
  reg [4*PIECE_PROD_W-1:0] part_low_reg;
  reg [4*PIECE_PROD_W-1:0] part_high_reg;

  always @(posedge clk) begin
    if (!rst_n) part_valid_reg <= 1'b0;
    else part_valid_reg <= mul_valid_reg;
  end

  always @(posedge clk) begin
    part_tag_reg <= mul_tag_reg;
  end

  // Products in the order rr, ii, ri, ir
  wire [4*PART_W-1:0] y_terms = {
    mul_y_reg[2*PART_W-1:PART_W],
    mul_y_reg[PART_W-1:0],
    mul_y_reg[2*PART_W-1:PART_W],
    mul_y_reg[PART_W-1:0]
  };
  wire [4*COEF_W-1:0] a_terms = {
    weight[COEF_W-1:0], weight[2*COEF_W-1:COEF_W], weight[2*COEF_W-1:COEF_W], weight[COEF_W-1:0]
  };

  reg prod_valid_reg;
  reg [TAG_W-1:0] prod_tag_reg;
  reg [4*HALF_W-1:0] term_low_reg;
  reg [4-1:0] term_carry_reg;
  reg [4*(PIECE_PROD_W-Y_HALF_W)-1:0] part_high_top_reg;
  reg [4*(PIECE_PROD_W-HALF_W)-1:0] part_low_top_reg;

  always @(posedge clk) begin
    if (!rst_n) prod_valid_reg <= 1'b0;
    else prod_valid_reg <= part_valid_reg;
  end

  always @(posedge clk) begin
    prod_tag_reg <= part_tag_reg;
  end

  genvar product;
  generate
    for (product = 0; product < 4; product = product + 1) begin : g_product
      wire signed [PART_W-1:0] y = $signed(y_terms[product*PART_W+:PART_W]);
      wire signed [COEF_W-1:0] a = $signed(a_terms[product*COEF_W+:COEF_W]);
      wire signed [Y_HALF_W:0] y_low = $signed({1'b0, y[Y_HALF_W-1:0]});
      wire signed [Y_HALF_W-1:0] y_high = $signed(y[PART_W-1:Y_HALF_W]);
      wire signed [PIECE_PROD_W-1:0] low_full = y_low * a;
      wire signed [PIECE_PROD_W-1:0] high_full = y_high * a;
      wire [PIECE_PROD_W-1:0] low = part_low_reg[product*PIECE_PROD_W+:PIECE_PROD_W];
      wire [PIECE_PROD_W-1:0] high = part_high_reg[product*PIECE_PROD_W+:PIECE_PROD_W];
      wire [Y_HALF_W:0] middle = {1'b0, low[HALF_W-1:Y_HALF_W]} + {1'b0, high[Y_HALF_W-1:0]};

      // Multiply a by both halves of y
      always @(posedge clk) begin
        part_low_reg[product*PIECE_PROD_W+:PIECE_PROD_W]  <= $unsigned(low_full);
        part_high_reg[product*PIECE_PROD_W+:PIECE_PROD_W] <= $unsigned(high_full);
      end

      // Add the halves over the low 24 bits and keep the upper parts apart
      always @(posedge clk) begin
        term_low_reg[product*HALF_W+:HALF_W] <= {middle[Y_HALF_W-1:0], low[Y_HALF_W-1:0]};
        term_carry_reg[product] <= middle[Y_HALF_W];
        part_high_top_reg[product*(PIECE_PROD_W-Y_HALF_W)+:PIECE_PROD_W-Y_HALF_W] <=
            high[PIECE_PROD_W-1:Y_HALF_W];
        part_low_top_reg[product*(PIECE_PROD_W-HALF_W)+:PIECE_PROD_W-HALF_W] <=
            low[PIECE_PROD_W-1:HALF_W];
      end
    end
  endgenerate

  // Four sums over the channels, 24 bits a cycle with the carry registered
  localparam T_FIRST = TAG_W - 1;
  localparam T_LASTCH = TAG_W - 2;

  reg [4*HALF_W-1:0] acc_low_reg;
  reg [       4-1:0] acc_carry_reg;
  reg [4*HALF_W-1:0] acc_high_reg;
  reg [4*HALF_W-1:0] term_high_reg;
  reg                acc_first_reg;
  reg [         1:0] acc_done_reg;
  reg [   TAG_W-1:0] acc_tag_reg;
  reg [   TAG_W-1:0] acc_tag_d_reg;
  reg [4*HALF_W-1:0] acc_low_d_reg;

  // The first channel of an angle loads its term instead of the sum, so the
  // wide select sits after the adder and its fan-out runs beside the carry.
  generate
    for (product = 0; product < 4; product = product + 1) begin : g_acc
      localparam HIGH_TOP_W = PIECE_PROD_W - Y_HALF_W;
      localparam LOW_TOP_W = PIECE_PROD_W - HALF_W;

      wire [HALF_W-1:0] term_low = term_low_reg[product*HALF_W+:HALF_W];
      wire [HIGH_TOP_W-1:0] high_top = part_high_top_reg[product*HIGH_TOP_W+:HIGH_TOP_W];
      wire [LOW_TOP_W-1:0] low_top = part_low_top_reg[product*LOW_TOP_W+:LOW_TOP_W];
      wire [HIGH_TOP_W-1:0] term_top = high_top + {{(HIGH_TOP_W - LOW_TOP_W) {low_top[LOW_TOP_W-1]}}, low_top} +
          {{(HIGH_TOP_W - 1) {1'b0}}, term_carry_reg[product]};
      wire [HALF_W:0] low_sum = {1'b0, acc_low_reg[product*HALF_W+:HALF_W]} + {1'b0, term_low};
      wire [HALF_W-1:0] term_high = term_high_reg[product*HALF_W+:HALF_W];
      wire [HALF_W-1:0] high_sum = acc_high_reg[product*HALF_W+:HALF_W] + term_high +
          {{(HALF_W - 1) {1'b0}}, acc_carry_reg[product]};

      always @(posedge clk) begin
        if (prod_valid_reg) begin
          acc_low_reg[product*HALF_W+:HALF_W] <= prod_tag_reg[T_FIRST] ? term_low : low_sum[HALF_W-1:0];
          acc_carry_reg[product] <= ~prod_tag_reg[T_FIRST] & low_sum[HALF_W];
          term_high_reg[product*HALF_W+:HALF_W] <= {
            {(HALF_W - HIGH_TOP_W) {term_top[HIGH_TOP_W-1]}}, term_top
          };
        end
        if (acc_done_reg[0])
          acc_high_reg[product*HALF_W+:HALF_W] <= acc_first_reg ? term_high : high_sum;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_done_reg <= 2'b00;
    end else begin
      acc_done_reg <= {acc_done_reg[0] & acc_tag_reg[T_LASTCH], prod_valid_reg};
    end
  end

  always @(posedge clk) begin
    if (prod_valid_reg) begin
      acc_first_reg <= prod_tag_reg[T_FIRST];
      acc_tag_reg   <= prod_tag_reg;
    end
    acc_tag_d_reg <= acc_tag_reg;
    acc_low_d_reg <= acc_low_reg;
  end

  // Re = rr - ii and Im = ri + ir once an angle's last channel is in
  wire [4*ACC_W-1:0] sums;

  generate
    for (product = 0; product < 4; product = product + 1) begin : g_sums
      assign sums[product*ACC_W+:ACC_W] = {
        acc_high_reg[product*HALF_W+:HALF_W], acc_low_d_reg[product*HALF_W+:HALF_W]
      };
    end
  endgenerate

  wire [ACC_W:0] beam_re;
  wire [ACC_W:0] beam_im;

  brk_track_add #(
      .WIDTH(ACC_W),
      .CHUNK(ADD_CHUNK)
  ) u_beam_re (
      .clk     (clk),
      .a       (sums[0+:ACC_W]),
      .b       (~sums[ACC_W+:ACC_W]),
      .carry_in(1'b1),
      .sum     (beam_re)
  );

  brk_track_add #(
      .WIDTH(ACC_W),
      .CHUNK(ADD_CHUNK)
  ) u_beam_im (
      .clk     (clk),
      .a       (sums[2*ACC_W+:ACC_W]),
      .b       (sums[3*ACC_W+:ACC_W]),
      .carry_in(1'b0),
      .sum     (beam_im)
  );

  // D(a) = Re^2 + Im^2, exact
  wire [POWER_W-1:0] square_re;
  wire [POWER_W-1:0] square_im;
  wire [  POWER_W:0] beam_power;

  brk_track_square u_square_re (
      .clk   (clk),
      .value (beam_re[ACC_W-1:0]),
      .square(square_re)
  );

  brk_track_square u_square_im (
      .clk   (clk),
      .value (beam_im[ACC_W-1:0]),
      .square(square_im)
  );

  brk_track_add #(
      .WIDTH(POWER_W),
      .CHUNK(ADD_CHUNK)
  ) u_beam_power (
      .clk     (clk),
      .a       (square_re),
      .b       (square_im),
      .carry_in(1'b0),
      .sum     (beam_power)
  );

  // Tag of the angle, delayed to its power
  localparam POWER_DELAY = SUM_LAT + SQUARE_LAT + POWER_LAT;

  reg [POWER_DELAY-1:0] power_valid_reg;
  reg [TAG_W-1:0] power_tag_reg[0:POWER_DELAY-1];
  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      power_valid_reg <= {POWER_DELAY{1'b0}};
    end else begin
      power_valid_reg <= {power_valid_reg[POWER_DELAY-2:0], acc_done_reg[1]};
    end
    power_tag_reg[0] <= acc_tag_d_reg;
    for (index = 1; index < POWER_DELAY; index = index + 1)
    power_tag_reg[index] <= power_tag_reg[index-1];
  end

  wire             power_valid = power_valid_reg[POWER_DELAY-1];
  wire [TAG_W-1:0] power_tag = power_tag_reg[POWER_DELAY-1];

  // Largest D(a), the lowest angle on equal values; chunks compared first
  localparam CHUNKS = POWER_W / 24;

  reg [POWER_W-1:0] best_power_reg;
  reg [   CH_W-1:0] best_angle_reg;
  reg               cmp_valid_reg;
  reg [  TAG_W-1:0] cmp_tag_reg;
  reg [POWER_W-1:0] cmp_power_reg;
  reg [ CHUNKS-1:0] cmp_greater_reg;
  reg [ CHUNKS-1:1] cmp_equal_reg;

  always @(posedge clk) begin
    if (!rst_n) cmp_valid_reg <= 1'b0;
    else cmp_valid_reg <= power_valid;
  end

  genvar chunk;
  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
      always @(posedge clk) begin
        cmp_greater_reg[chunk] <= beam_power[chunk*24+:24] > best_power_reg[chunk*24+:24];
      end

      if (chunk > 0) begin : g_equal
        always @(posedge clk) begin
          cmp_equal_reg[chunk] <= beam_power[chunk*24+:24] == best_power_reg[chunk*24+:24];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    cmp_tag_reg   <= power_tag;
    cmp_power_reg <= beam_power[POWER_W-1:0];
  end

  wire greater = cmp_greater_reg[3] | (cmp_equal_reg[3] & cmp_greater_reg[2]) |
      (cmp_equal_reg[3] & cmp_equal_reg[2] & cmp_greater_reg[1]) |
      (cmp_equal_reg[3] & cmp_equal_reg[2] & cmp_equal_reg[1] & cmp_greater_reg[0]);
  wire first_angle = cmp_tag_reg[CH_W-1:0] == {CH_W{1'b0}};
  wire take = first_angle | greater;
  wire [CH_W-1:0] chosen = take ? cmp_tag_reg[CH_W-1:0] : best_angle_reg;

  always @(posedge clk) begin
    if (cmp_valid_reg & take) begin
      best_power_reg <= cmp_power_reg;
      best_angle_reg <= cmp_tag_reg[CH_W-1:0];
    end
  end

  // Angle code a = index - C/2, as a signed field
  reg [8*FIELD_ANGLE_W-1:0] angle_reg;
  wire [CH_W-1:0] code = chosen ^ ANGLE_FLIP;
  wire cmp_last_angle = cmp_valid_reg & (cmp_tag_reg[CH_W-1:0] == LAST_CH);
  wire [DET_W-1:0] cmp_det = cmp_tag_reg[CH_W+:DET_W];

  always @(posedge clk) begin
    if (cmp_last_angle)
      angle_reg[cmp_det*FIELD_ANGLE_W+:FIELD_ANGLE_W] <= {
        {(FIELD_ANGLE_W - CH_W) {code[CH_W-1]}}, code
      };
  end

  // Beam powers of the last two detections, by detection parity
  reg [2*NUM_CH*POWER_W-1:0] power_buf_reg;

  always @(posedge clk) begin
    if (cmp_valid_reg)
      power_buf_reg[{cmp_det[0], cmp_tag_reg[CH_W-1:0]}*POWER_W+:POWER_W] <= cmp_power_reg;
  end

  // Second pass over a finished detection, two cycles an angle: compare, then
  // keep the strongest local maximum other than the first angle
  reg                pass_active_reg;
  reg                pass_update_reg;
  reg  [   CH_W-1:0] pass_index_reg;
  reg                pass_bank_reg;
  reg  [  DET_W-1:0] pass_det_reg;
  reg                pass_last_reg;
  reg  [   CH_W-1:0] pass_first_reg;
  reg  [POWER_W-1:0] pass_first_power_reg;
  reg                best2_valid_reg;
  reg  [   CH_W-1:0] best2_angle_reg;
  reg  [POWER_W-1:0] best2_power_reg;
  wire               pass_end = pass_update_reg & (pass_index_reg == LAST_CH);

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_active_reg <= 1'b0;
      pass_update_reg <= 1'b0;
    end else begin
      if (cmp_last_angle) pass_active_reg <= 1'b1;
      else if (pass_end) pass_active_reg <= 1'b0;
      pass_update_reg <= pass_active_reg & ~pass_update_reg & ~cmp_last_angle;
    end
  end

  always @(posedge clk) begin
    if (cmp_last_angle) begin
      pass_index_reg       <= {CH_W{1'b0}};
      pass_bank_reg        <= cmp_det[0];
      pass_det_reg         <= cmp_det;
      pass_last_reg        <= cmp_tag_reg[TAG_W-3];
      pass_first_reg       <= chosen;
      pass_first_power_reg <= take ? cmp_power_reg : best_power_reg;
    end else if (pass_update_reg) begin
      pass_index_reg <= pass_index_reg + 1'b1;
    end
  end

  wire [CH_W-1:0] below_index = pass_index_reg - 1'b1;
  wire [CH_W-1:0] above_index = pass_index_reg + 1'b1;
  wire [POWER_W-1:0] pass_power = power_buf_reg[{pass_bank_reg, pass_index_reg}*POWER_W+:POWER_W];
  wire [POWER_W-1:0] below_power = power_buf_reg[{pass_bank_reg, below_index}*POWER_W+:POWER_W];
  wire [POWER_W-1:0] above_power = power_buf_reg[{pass_bank_reg, above_index}*POWER_W+:POWER_W];

  reg [CHUNKS-1:0] over_below_reg;
  reg [CHUNKS-1:1] same_below_reg;
  reg [CHUNKS-1:0] over_above_reg;
  reg [CHUNKS-1:0] same_above_reg;
  reg [CHUNKS-1:0] over_best2_reg;
  reg [CHUNKS-1:1] same_best2_reg;

  generate
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_pass_chunk
      always @(posedge clk) begin
        over_below_reg[chunk] <= pass_power[chunk*24+:24] > below_power[chunk*24+:24];
        over_above_reg[chunk] <= pass_power[chunk*24+:24] > above_power[chunk*24+:24];
        same_above_reg[chunk] <= pass_power[chunk*24+:24] == above_power[chunk*24+:24];
        over_best2_reg[chunk] <= pass_power[chunk*24+:24] > best2_power_reg[chunk*24+:24];
      end

      if (chunk > 0) begin : g_same
        always @(posedge clk) begin
          same_below_reg[chunk] <= pass_power[chunk*24+:24] == below_power[chunk*24+:24];
          same_best2_reg[chunk] <= pass_power[chunk*24+:24] == best2_power_reg[chunk*24+:24];
        end
      end
    end
  endgenerate

  function greater_of;
    input [CHUNKS-1:0] over;
    input [CHUNKS-1:1] same;
    begin
      greater_of = over[3] | (same[3] & over[2]) | (same[3] & same[2] & over[1]) |
          (same[3] & same[2] & same[1] & over[0]);
    end
  endfunction

  reg [POWER_W-1:0] pass_power_reg;

  always @(posedge clk) begin
    pass_power_reg <= pass_power;
  end

  wire above_over = greater_of(over_above_reg, same_above_reg[CHUNKS-1:1]);
  wire local_max = greater_of(over_below_reg, same_below_reg) & (above_over | (&same_above_reg));
  wire candidate = local_max & (pass_index_reg != pass_first_reg);
  wire stronger = ~best2_valid_reg | greater_of(over_best2_reg, same_best2_reg);

  always @(posedge clk) begin
    if (cmp_last_angle) begin
      best2_valid_reg <= 1'b0;
      best2_power_reg <= {POWER_W{1'b0}};
    end else if (pass_update_reg & candidate & stronger) begin
      best2_valid_reg <= 1'b1;
      best2_angle_reg <= pass_index_reg;
      best2_power_reg <= pass_power_reg;
    end
  end

  // Keep the second angle when 16 D(a2) >= SECOND D(a1): SECOND D(a1) from
  // four 24-bit pieces, summed and compared with pipelined adders
  localparam RATIO_W = POWER_W + 4;
  localparam PIECE_W = 28;
  localparam RATIO_ADD_LAT = (RATIO_W + 23) / 24;
  localparam RATIO_LAT = 1 + 2 * RATIO_ADD_LAT;
  localparam RATIO_TAG_W = 1 + 1 + DET_W + CH_W;

  reg [4*PIECE_W-1:0] ratio_piece_reg;
  reg [POWER_W-1:0] ratio_second_reg;
  reg ratio_start_reg;
  reg [RATIO_TAG_W-1:0] ratio_tag_reg;
  reg [POWER_W-1:0] second_delay_reg[0:RATIO_ADD_LAT-1];
  reg [RATIO_TAG_W-1:0] ratio_tag_line_reg[0:RATIO_LAT-1];
  reg [RATIO_LAT-1:0] ratio_valid_reg;
  wire last_update = pass_update_reg & (pass_index_reg == LAST_CH);
  wire final_valid = best2_valid_reg | (candidate & stronger);
  wire [CH_W-1:0] final_angle = (candidate & stronger) ? pass_index_reg : best2_angle_reg;
  wire [POWER_W-1:0] final_power = (candidate & stronger) ? pass_power_reg : best2_power_reg;
  integer piece;

  always @(posedge clk) begin
    for (piece = 0; piece < 4; piece = piece + 1) begin
      ratio_piece_reg[piece*PIECE_W+:PIECE_W] <= {24'd0, second} *
          {4'd0, pass_first_power_reg[piece*24+:24]};
    end
    ratio_second_reg <= final_power;
    ratio_tag_reg <= {pass_last_reg, final_valid, pass_det_reg, final_angle};
  end

  always @(posedge clk) begin
    if (!rst_n) ratio_start_reg <= 1'b0;
    else ratio_start_reg <= last_update;
  end

  wire [RATIO_W-1:0] piece_even = {
    24'd0, ratio_piece_reg[2*PIECE_W+:PIECE_W], 20'd0, ratio_piece_reg[0+:PIECE_W]
  };
  wire [RATIO_W-1:0] piece_odd = {
    ratio_piece_reg[3*PIECE_W+:PIECE_W], 20'd0, ratio_piece_reg[PIECE_W+:PIECE_W], 24'd0
  };
  wire [RATIO_W:0] scaled_first;
  wire [RATIO_W:0] ratio_compare;

  brk_track_add #(
      .WIDTH(RATIO_W),
      .CHUNK(24)
  ) u_scaled_first (
      .clk     (clk),
      .a       (piece_even),
      .b       (piece_odd),
      .carry_in(1'b0),
      .sum     (scaled_first)
  );

  always @(posedge clk) begin
    second_delay_reg[0] <= ratio_second_reg;
    for (index = 1; index < RATIO_ADD_LAT; index = index + 1)
    second_delay_reg[index] <= second_delay_reg[index-1];
  end

  brk_track_add #(
      .WIDTH(RATIO_W),
      .CHUNK(24)
  ) u_ratio_compare (
      .clk     (clk),
      .a       ({second_delay_reg[RATIO_ADD_LAT-1], 4'd0}),
      .b       (~scaled_first[RATIO_W-1:0]),
      .carry_in(1'b1),
      .sum     (ratio_compare)
  );

  always @(posedge clk) begin
    if (!rst_n) ratio_valid_reg <= {RATIO_LAT{1'b0}};
    else ratio_valid_reg <= {ratio_valid_reg[RATIO_LAT-2:0], ratio_start_reg};
    ratio_tag_line_reg[0] <= ratio_tag_reg;
    for (index = 1; index < RATIO_LAT; index = index + 1)
    ratio_tag_line_reg[index] <= ratio_tag_line_reg[index-1];
  end

  // Second angle of each detection
  wire ratio_done = ratio_valid_reg[RATIO_LAT-2];
  wire [RATIO_TAG_W-1:0] ratio_tag = ratio_tag_line_reg[RATIO_LAT-2];
  wire [DET_W-1:0] ratio_det = ratio_tag[CH_W+:DET_W];
  wire [CH_W-1:0] second_code = ratio_tag[CH_W-1:0] ^ ANGLE_FLIP;
  reg [7:0] second_valid_reg;
  reg [8*FIELD_ANGLE_W-1:0] second_angle_reg;
  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      second_valid_reg <= 8'd0;
    end else if (ratio_done) begin
      second_valid_reg[ratio_det] <= ratio_tag[CH_W+DET_W] & (second != 4'd0) &
          ratio_compare[RATIO_W];
    end
    if (ratio_done)
      second_angle_reg[ratio_det*FIELD_ANGLE_W+:FIELD_ANGLE_W] <= {
        {(FIELD_ANGLE_W - CH_W) {second_code[CH_W-1]}}, second_code
      };
  end

  always @(posedge clk) begin
    if (!rst_n) done_reg <= 1'b0;
    else done_reg <= (ratio_done & ratio_tag[RATIO_TAG_W-1]) | none;
  end

  assign done = done_reg;
  assign det_angle = angle_reg;
  assign det_second_valid = second_valid_reg;
  assign det_second_angle = second_angle_reg;
  assign busy      = reading_reg | (|return_valid_reg) | computing_reg | mul_valid_reg |
      part_valid_reg | prod_valid_reg | (|acc_done_reg) | (|power_valid_reg) | cmp_valid_reg |
      pass_active_reg | pass_update_reg | ratio_start_reg | (|ratio_valid_reg) | done_reg;

endmodule
