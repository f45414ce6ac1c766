// Bracken-RSP column moments and envelopes

`include "brk_widths.vh"

module brk_feat_moments (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           in_valid,
    input  wire                           in_first,
    input  wire                           in_last,
    input  wire [   `BRK_BIN_POWER_W-1:0] in_power,
    input  wire [    `BRK_VELOCITY_W-1:0] in_velocity,
    input  wire [`BRK_MOMENT_SHIFT_W-1:0] in_shift,
    input  wire [     `BRK_COL_SUM_W-1:0] in_total,
    output wire                           out_valid,
    output wire [   `BRK_MOMENT_S0_W-1:0] out_sum0,
    output wire [   `BRK_MOMENT_S1_W-1:0] out_sum1,
    output wire [   `BRK_MOMENT_S2_W-1:0] out_sum2,
    output wire [    `BRK_VELOCITY_W-1:0] out_env10,
    output wire [    `BRK_VELOCITY_W-1:0] out_env90
);

  localparam Q_W = 17;
  localparam CUM_W = `BRK_MOMENT_S0_W;
  localparam TOTAL_W = `BRK_COL_SUM_W;
  localparam WORD_W = 22;
  localparam TOTAL_HIGH_W = TOTAL_W - WORD_W;
  localparam TEN_HIGH_W = 14;
  localparam NINE_HIGH_W = 21;
  localparam SUM1_W = `BRK_MOMENT_S1_W;
  localparam PROD2_W = `BRK_MOMENT_S2_W;
  localparam HALF_W = 15;
  localparam Q_LOW_W = 9;
  localparam PART1_W = 7 + Q_LOW_W + 1;
  localparam PART2_W = 13 + Q_LOW_W;
  localparam [6:0] NO_ENVELOPE = 7'd63;

  // Stage 1: shift the bin, square the velocity and start ten times the bin
  reg                valid_1_reg;
  reg                first_1_reg;
  reg                last_1_reg;
  reg  [    Q_W-1:0] q_1_reg;
  reg  [        6:0] velocity_1_reg;
  reg  [       12:0] velocity_sq_1_reg;
  reg  [   WORD_W:0] ten_low_1_reg;
  reg  [       12:0] power_high_1_reg;
  reg  [   WORD_W:0] nine_low_1_reg;
  reg  [TOTAL_W-1:0] total_1_reg;
  wire [       31:0] shifted;
  wire [       12:0] velocity_wide;

  assign shifted       = in_power >> in_shift;
  assign velocity_wide = {{6{in_velocity[6]}}, in_velocity};

  always @(posedge clk) begin
    if (!rst_n) valid_1_reg <= 1'b0;
    else valid_1_reg <= in_valid;
  end

  always @(posedge clk) begin
    first_1_reg       <= in_first;
    last_1_reg        <= in_last;
    q_1_reg           <= shifted[Q_W-1:0];
    velocity_1_reg    <= in_velocity;
    velocity_sq_1_reg <= velocity_wide * velocity_wide;
    ten_low_1_reg     <= {1'b0, in_power[18:0], 3'd0} + {1'b0, in_power[20:0], 1'b0};
    power_high_1_reg  <= in_power[31:19];
    nine_low_1_reg    <= {1'b0, in_total[18:0], 3'd0} + {1'b0, in_total[WORD_W-1:0]};
    total_1_reg       <= in_total;
  end

  // Stage 2: running sum, weighted products and the low excess words
  //
  // The envelopes follow the exact excesses 10 C(v) - S0 and 10 C(v) - 9 S0 as
  // 44-bit words split at bit 22. The high word runs one stage behind the low
  // word and takes its carry, so that no adder is wider than 22 bits.
  reg                               valid_2_reg;
  reg                               first_2_reg;
  reg                               last_2_reg;
  reg         [          CUM_W-1:0] cum_2_reg;
  reg signed  [        PART1_W-1:0] prod1_low_2_reg;
  reg signed  [ SUM1_W-Q_LOW_W-1:0] prod1_high_2_reg;
  reg         [        PART2_W-1:0] prod2_low_2_reg;
  reg         [PROD2_W-Q_LOW_W-1:0] prod2_high_2_reg;
  reg         [                6:0] velocity_2_reg;
  wire signed [                6:0] velocity_signed = $signed(velocity_1_reg);
  wire signed [          Q_LOW_W:0] q_low = $signed({1'b0, q_1_reg[Q_LOW_W-1:0]});
  wire signed [      Q_W-Q_LOW_W:0] q_high = $signed({1'b0, q_1_reg[Q_W-1:Q_LOW_W]});
  reg         [         WORD_W-1:0] excess10_low_2_reg;
  reg         [         WORD_W-1:0] excess90_low_2_reg;
  reg                               excess10_carry_2_reg;
  reg                               excess90_carry_2_reg;
  reg         [     TEN_HIGH_W-1:0] ten_high_2_reg;
  reg         [    NINE_HIGH_W-1:0] nine_high_2_reg;
  reg         [   TOTAL_HIGH_W-1:0] total_high_2_reg;
  wire        [           WORD_W:0] excess10_low_next;
  wire        [           WORD_W:0] excess90_low_next;

  // Start each excess at minus the level, with the carry-in completing the negation
  assign excess10_low_next = (first_1_reg ? {1'b0, ~total_1_reg[WORD_W-1:0]} :
                                            {1'b0, excess10_low_2_reg}) +
      {1'b0, ten_low_1_reg[WORD_W-1:0]} + {{WORD_W{1'b0}}, first_1_reg};
  assign excess90_low_next = (first_1_reg ? {1'b0, ~nine_low_1_reg[WORD_W-1:0]} :
                                            {1'b0, excess90_low_2_reg}) +
      {1'b0, ten_low_1_reg[WORD_W-1:0]} + {{WORD_W{1'b0}}, first_1_reg};

  always @(posedge clk) begin
    if (!rst_n) valid_2_reg <= 1'b0;
    else valid_2_reg <= valid_1_reg;
  end

  always @(posedge clk) begin
    first_2_reg <= first_1_reg;
    last_2_reg  <= last_1_reg;
    if (valid_1_reg) begin
      cum_2_reg            <= (first_1_reg ? {CUM_W{1'b0}} : cum_2_reg) + {1'b0, q_1_reg};
      excess10_low_2_reg   <= excess10_low_next[WORD_W-1:0];
      excess10_carry_2_reg <= excess10_low_next[WORD_W];
      excess90_low_2_reg   <= excess90_low_next[WORD_W-1:0];
      excess90_carry_2_reg <= excess90_low_next[WORD_W];
    end
    prod1_low_2_reg <= velocity_signed * q_low;
    prod1_high_2_reg <= velocity_signed * q_high;
    prod2_low_2_reg <= {{(PART2_W - 13) {1'b0}}, velocity_sq_1_reg} * {{(PART2_W - Q_LOW_W) {1'b0}}, q_1_reg[Q_LOW_W-1:0]};
    prod2_high_2_reg <= {{(PROD2_W - Q_LOW_W - 13) {1'b0}}, velocity_sq_1_reg} *
        {{(PROD2_W - Q_W) {1'b0}}, q_1_reg[Q_W-1:Q_LOW_W]};
    velocity_2_reg <= velocity_1_reg;
    ten_high_2_reg <= {1'b0, power_high_1_reg} + {3'd0, power_high_1_reg[12:2]} +
        {{(TEN_HIGH_W - 1) {1'b0}}, ten_low_1_reg[WORD_W]};
    nine_high_2_reg <= {1'b0, total_1_reg[TOTAL_W-1:19]} + {4'd0, total_1_reg[TOTAL_W-1:WORD_W]} +
        {{(NINE_HIGH_W - 1) {1'b0}}, nine_low_1_reg[WORD_W]};
    total_high_2_reg <= total_1_reg[TOTAL_W-1:WORD_W];
  end

  // Join the product halves and the high excess words
  reg               valid_join_reg;
  reg               first_join_reg;
  reg               last_join_reg;
  reg [  CUM_W-1:0] cum_join_reg;
  reg [ SUM1_W-1:0] prod1_join_reg;
  reg [PROD2_W-1:0] prod2_join_reg;
  reg [        6:0] velocity_join_reg;
  reg [ WORD_W-1:0] excess10_high_join_reg;
  reg [ WORD_W-1:0] excess90_high_join_reg;

  always @(posedge clk) begin
    if (!rst_n) valid_join_reg <= 1'b0;
    else valid_join_reg <= valid_2_reg;
  end

  always @(posedge clk) begin
    first_join_reg <= first_2_reg;
    last_join_reg <= last_2_reg;
    cum_join_reg <= cum_2_reg;
    prod1_join_reg    <= {{(SUM1_W - PART1_W) {prod1_low_2_reg[PART1_W-1]}}, prod1_low_2_reg} +
        {prod1_high_2_reg, {Q_LOW_W{1'b0}}};
    prod2_join_reg    <= {{(PROD2_W - PART2_W) {1'b0}}, prod2_low_2_reg} +
        {prod2_high_2_reg, {Q_LOW_W{1'b0}}};
    velocity_join_reg <= velocity_2_reg;
    if (valid_2_reg) begin
      excess10_high_join_reg <= (first_2_reg ? ~{{(WORD_W - TOTAL_HIGH_W) {1'b0}}, total_high_2_reg} :
                                               excess10_high_join_reg) +
          {{(WORD_W - TEN_HIGH_W) {1'b0}}, ten_high_2_reg} +
          {{(WORD_W - 1) {1'b0}}, excess10_carry_2_reg};
      excess90_high_join_reg <= (first_2_reg ? ~{{(WORD_W - NINE_HIGH_W) {1'b0}}, nine_high_2_reg} :
                                               excess90_high_join_reg) +
          {{(WORD_W - TEN_HIGH_W) {1'b0}}, ten_high_2_reg} +
          {{(WORD_W - 1) {1'b0}}, excess90_carry_2_reg};
    end
  end

  // Stage 3: moment sums, the second split across a carry register, and the crossings
  reg               valid_3_reg;
  reg               first_3_reg;
  reg               last_3_reg;
  reg  [ CUM_W-1:0] cum_3_reg;
  reg               hit10_3_reg;
  reg               hit90_3_reg;
  reg  [SUM1_W-1:0] sum1_3_reg;
  reg  [HALF_W-1:0] sum2_low_3_reg;
  reg  [HALF_W-1:0] sum2_high_3_reg;
  reg               sum2_carry_3_reg;
  reg  [       6:0] velocity_3_reg;
  wire [  HALF_W:0] sum2_low_next;

  assign sum2_low_next = (first_join_reg ? {(HALF_W + 1) {1'b0}} : {1'b0, sum2_low_3_reg}) +
      {1'b0, prod2_join_reg[HALF_W-1:0]};

  always @(posedge clk) begin
    if (!rst_n) valid_3_reg <= 1'b0;
    else valid_3_reg <= valid_join_reg;
  end

  always @(posedge clk) begin
    first_3_reg    <= first_join_reg;
    last_3_reg     <= last_join_reg;
    cum_3_reg      <= cum_join_reg;
    hit10_3_reg    <= ~excess10_high_join_reg[WORD_W-1];
    hit90_3_reg    <= ~excess90_high_join_reg[WORD_W-1];
    velocity_3_reg <= velocity_join_reg;
    if (valid_join_reg) begin
      sum1_3_reg       <= (first_join_reg ? {SUM1_W{1'b0}} : sum1_3_reg) + prod1_join_reg;
      sum2_low_3_reg   <= sum2_low_next[HALF_W-1:0];
      sum2_carry_3_reg <= sum2_low_next[HALF_W];
      if (first_join_reg) sum2_high_3_reg <= prod2_join_reg[PROD2_W-1:HALF_W];
      else begin
        sum2_high_3_reg <= sum2_high_3_reg + prod2_join_reg[PROD2_W-1:HALF_W] +
            {{(HALF_W - 1) {1'b0}}, sum2_carry_3_reg};
      end
    end
  end

  // Stage 4: envelope crossings and the column totals
  reg        found10_reg;
  reg        found90_reg;
  reg  [6:0] env10_reg;
  reg  [6:0] env90_reg;
  reg        found10_next;
  reg        found90_next;
  reg  [6:0] env10_next;
  reg  [6:0] env90_next;
  wire       hit10;
  wire       hit90;

  assign hit10 = hit10_3_reg;
  assign hit90 = hit90_3_reg;

  always @(*) begin
    found10_next = first_3_reg ? hit10 : (found10_reg | hit10);
    found90_next = first_3_reg ? hit90 : (found90_reg | hit90);
    env10_next   = env10_reg;
    env90_next   = env90_reg;
    if (first_3_reg) begin
      env10_next = hit10 ? velocity_3_reg : NO_ENVELOPE;
      env90_next = hit90 ? velocity_3_reg : NO_ENVELOPE;
    end else begin
      if (hit10 && !found10_reg) env10_next = velocity_3_reg;
      if (hit90 && !found90_reg) env90_next = velocity_3_reg;
    end
  end

  reg               out_valid_reg;
  reg [  CUM_W-1:0] out_sum0_reg;
  reg [ SUM1_W-1:0] out_sum1_reg;
  reg [PROD2_W-1:0] out_sum2_reg;
  reg [        6:0] out_env10_reg;
  reg [        6:0] out_env90_reg;

  always @(posedge clk) begin
    if (!rst_n) out_valid_reg <= 1'b0;
    else out_valid_reg <= valid_3_reg & last_3_reg;
  end

  always @(posedge clk) begin
    if (valid_3_reg) begin
      found10_reg <= found10_next;
      found90_reg <= found90_next;
      env10_reg   <= env10_next;
      env90_reg   <= env90_next;
    end
    if (valid_3_reg && last_3_reg) begin
      out_sum0_reg <= cum_3_reg;
      out_sum1_reg <= sum1_3_reg;
      out_sum2_reg <= {sum2_high_3_reg + {{(HALF_W - 1) {1'b0}}, sum2_carry_3_reg}, sum2_low_3_reg};
      out_env10_reg <= env10_next;
      out_env90_reg <= env90_next;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_sum0  = out_sum0_reg;
  assign out_sum1  = out_sum1_reg;
  assign out_sum2  = out_sum2_reg;
  assign out_env10 = out_env10_reg;
  assign out_env90 = out_env90_reg;

endmodule
