// Bracken-RSP feature extraction and spectrogram stream

`include "brk_widths.vh"

module brk_feat #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 run_start,
    input  wire                                 hop_evt_valid,
    input  wire                                 hop_evt_start,
    input  wire [`BRK_HOP_CFG_W(NUM_SLOTS)-1:0] hop_evt_cfg,
    input  wire                                 col_bin_valid,
    input  wire [         `BRK_BIN_POWER_W-1:0] col_bin_data,
    input  wire [           `BRK_STFT_LOG2-1:0] col_bin_index,
    input  wire                                 col_done_valid,
    input  wire [          `BRK_COL_INFO_W-1:0] col_info,
    output wire                                 col_rd_en,
    output wire [          `BRK_COL_BANK_W-1:0] col_rd_bank,
    output wire [           `BRK_STFT_LOG2-1:0] col_rd_addr,
    input  wire [         `BRK_BIN_POWER_W-1:0] col_rd_data,
    output wire                                 col_release,
    output wire                                 feat_valid,
    output wire [              `BRK_FEAT_W-1:0] feat_data,
    output wire                                 cen_valid,
    output wire [        `BRK_SLOT_FIELD_W-1:0] cen_slot,
    output wire [               `BRK_GEN_W-1:0] cen_gen,
    output wire [          `BRK_CENTROID_W-1:0] cen_value,
    output wire                                 cen_done,
    output wire                                 m_axis_spec_tvalid,
    input  wire                                 m_axis_spec_tready,
    output wire [         `BRK_SPEC_DATA_W-1:0] m_axis_spec_tdata,
    output wire                                 m_axis_spec_tlast,
    output wire                                 spec_drop,
    output wire                                 busy
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam SPEC_FIFO_BEATS = (NUM_SLOTS > 2) ? 2048 : 512;
  localparam [SLOT_W-1:0] LAST_SLOT = {SLOT_W{1'b1}};
  localparam SUM_W = `BRK_COL_SUM_W;
  localparam LOW_W = 20;
  localparam HIGH_W = SUM_W - LOW_W;
  localparam SHIFT_W = `BRK_MOMENT_SHIFT_W;
  localparam S0P_W = `BRK_MOMENT_S0_W;
  localparam S1_W = `BRK_MOMENT_S1_W;
  localparam S2_W = `BRK_MOMENT_S2_W;
  localparam CENT_Q_W = 11;
  localparam SPREAD_Q_W = 17;
  localparam CTX_DEPTH = 4;
  localparam CTX_AW = 2;
  localparam ENV_W = `BRK_VELOCITY_W;
  localparam [6:0] SHIFT_BASE = 7'd16;
  localparam LENGTH_FIRST = 17;
  localparam [7:0] CENT_MAX = 8'd63;
  localparam [7:0] CENT_MIN = 8'hc0;

  // Per-hop settings of the hop that ended last
  reg [7:0] band0_low_reg;
  reg [7:0] band0_high_reg;
  reg [7:0] band1_low_reg;
  reg [7:0] band1_high_reg;
  reg [ENERGY_W-1:0] floor_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      band0_low_reg  <= 8'd0;
      band0_high_reg <= 8'd0;
      band1_low_reg  <= 8'd0;
      band1_high_reg <= 8'd0;
      floor_reg      <= {ENERGY_W{1'b0}};
    end else if (hop_evt_valid || hop_evt_start) begin
      band0_low_reg  <= hop_evt_cfg[HC_B0_LO_LSB+:8];
      band0_high_reg <= hop_evt_cfg[HC_B0_HI_LSB+:8];
      band1_low_reg  <= hop_evt_cfg[HC_B1_LO_LSB+:8];
      band1_high_reg <= hop_evt_cfg[HC_B1_HI_LSB+:8];
      floor_reg      <= hop_evt_cfg[HC_FLOOR_LSB+:ENERGY_W];
    end
  end

  // Band membership of each written bin
  reg  [STFT_LOG2-1:0] bin_count_reg;
  wire [STFT_LOG2-1:0] bin_velocity;
  wire                 in_band0;
  wire                 in_band1;

  assign bin_velocity = {STFT_LOG2{1'b0}} - col_bin_index;
  assign in_band0 = ($signed(
      {bin_velocity[6], bin_velocity[6:0]}
  ) >= $signed(
      band0_low_reg
  )) && ($signed(
      {bin_velocity[6], bin_velocity[6:0]}
  ) <= $signed(
      band0_high_reg
  ));
  assign in_band1 = ($signed(
      {bin_velocity[6], bin_velocity[6:0]}
  ) >= $signed(
      band1_low_reg
  )) && ($signed(
      {bin_velocity[6], bin_velocity[6:0]}
  ) <= $signed(
      band1_high_reg
  ));

  reg                   bin_valid_reg;
  reg                   bin_first_reg;
  reg                   bin_last_reg;
  reg [BIN_POWER_W-1:0] bin_power_reg;
  reg                   bin_band0_reg;
  reg                   bin_band1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bin_count_reg <= {STFT_LOG2{1'b0}};
      bin_valid_reg <= 1'b0;
    end else begin
      if (col_bin_valid) bin_count_reg <= bin_count_reg + 1'b1;
      bin_valid_reg <= col_bin_valid;
    end
  end

  always @(posedge clk) begin
    bin_first_reg <= (bin_count_reg == {STFT_LOG2{1'b0}});
    bin_last_reg  <= (bin_count_reg == {STFT_LOG2{1'b1}});
    bin_power_reg <= col_bin_data;
    bin_band0_reg <= in_band0;
    bin_band1_reg <= in_band1;
  end

  // Column sums, each split across a carry register
  reg  [ LOW_W-1:0] sum_low_reg   [0:2];
  reg  [HIGH_W-1:0] sum_high_reg  [0:2];
  reg  [       2:0] sum_carry_reg;
  reg               sum_last_reg;
  wire [       2:0] sum_take;

  assign sum_take = {bin_band1_reg, bin_band0_reg, 1'b1};

  integer sum_index;
  always @(posedge clk) begin
    if (!rst_n) sum_last_reg <= 1'b0;
    else sum_last_reg <= bin_valid_reg & bin_last_reg;
  end

  always @(posedge clk) begin
    for (sum_index = 0; sum_index < 3; sum_index = sum_index + 1) begin
      if (bin_valid_reg) begin
        {sum_carry_reg[sum_index], sum_low_reg[sum_index]} <=
            (bin_first_reg ? {(LOW_W + 1) {1'b0}} : {1'b0, sum_low_reg[sum_index]}) +
            (sum_take[sum_index] ? {1'b0, bin_power_reg[LOW_W-1:0]} : {(LOW_W + 1) {1'b0}});
        sum_high_reg[sum_index] <=
            (bin_first_reg ? {HIGH_W{1'b0}} :
             sum_high_reg[sum_index] + {{(HIGH_W - 1) {1'b0}}, sum_carry_reg[sum_index]}) +
            (sum_take[sum_index] ? {{(HIGH_W + LOW_W - BIN_POWER_W) {1'b0}},
                                    bin_power_reg[BIN_POWER_W-1:LOW_W]} : {HIGH_W{1'b0}});
      end
    end
  end

  // Close the sums after the last bin
  reg [     SUM_W-1:0] total_sum_reg;
  reg [     SUM_W-1:0] band0_sum_reg;
  reg [     SUM_W-1:0] band1_sum_reg;
  reg                  sums_valid_reg;
  reg [COL_INFO_W-1:0] info_reg;
  reg [  ENERGY_W-1:0] column_floor_reg;

  always @(posedge clk) begin
    if (!rst_n) sums_valid_reg <= 1'b0;
    else sums_valid_reg <= sum_last_reg;
  end

  always @(posedge clk) begin
    if (sum_last_reg) begin
      total_sum_reg <= {
        sum_high_reg[0] + {{(HIGH_W - 1) {1'b0}}, sum_carry_reg[0]}, sum_low_reg[0]
      };
      band0_sum_reg <= {
        sum_high_reg[1] + {{(HIGH_W - 1) {1'b0}}, sum_carry_reg[1]}, sum_low_reg[1]
      };
      band1_sum_reg <= {
        sum_high_reg[2] + {{(HIGH_W - 1) {1'b0}}, sum_carry_reg[2]}, sum_low_reg[2]
      };
    end
    if (col_done_valid) begin
      info_reg         <= col_info;
      column_floor_reg <= floor_reg;
    end
  end

  // Energy codes and the moment shift
  wire [ENERGY_W-1:0] total_code;
  wire [ENERGY_W-1:0] band0_code;
  wire [ENERGY_W-1:0] band1_code;

  brk_feat_code u_code_total (
      .clk  (clk),
      .value(total_sum_reg),
      .scale(info_reg[CI_SCALE_LSB+:SCALE_W]),
      .code (total_code)
  );

  brk_feat_code u_code_band0 (
      .clk  (clk),
      .value(band0_sum_reg),
      .scale(info_reg[CI_SCALE_LSB+:SCALE_W]),
      .code (band0_code)
  );

  brk_feat_code u_code_band1 (
      .clk  (clk),
      .value(band1_sum_reg),
      .scale(info_reg[CI_SCALE_LSB+:SCALE_W]),
      .code (band1_code)
  );

  reg     [        3:0] prep_valid_reg;
  reg     [SHIFT_W-1:0] shift_reg;
  reg                   zero_reg;
  reg                   below_reg;
  reg     [SHIFT_W-1:0] total_length;

  // Find sh, the bit length of S0 / 2^17
  integer               length_bit;
  always @(*) begin
    total_length = {SHIFT_W{1'b0}};
    for (length_bit = LENGTH_FIRST; length_bit < SUM_W; length_bit = length_bit + 1) begin
      if (total_sum_reg[length_bit])
        total_length = length_bit[SHIFT_W-1:0] - SHIFT_BASE[SHIFT_W-1:0];
    end
  end

  // Start once both the sums and the column information are in, because the
  // column engine may signal the column's end a few cycles after its last bin
  reg  sums_ready_reg;
  reg  info_ready_reg;
  wire prep_start;

  assign prep_start = (sums_ready_reg | sums_valid_reg) & info_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sums_ready_reg <= 1'b0;
      info_ready_reg <= 1'b0;
    end else begin
      sums_ready_reg <= (sums_ready_reg | sums_valid_reg) & ~prep_start;
      info_ready_reg <= col_done_valid | (info_ready_reg & ~prep_start);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) prep_valid_reg <= 4'd0;
    else prep_valid_reg <= {prep_valid_reg[2:0], prep_start};
  end

  always @(posedge clk) begin
    if (prep_valid_reg[1]) begin
      zero_reg  <= (total_sum_reg == {SUM_W{1'b0}});
      below_reg <= (total_code < column_floor_reg);
      shift_reg <= total_length;
    end
  end

  // Column contexts, from the sums to the feature output
  reg  [COL_INFO_W-1:0] ctx_info_reg      [0:CTX_DEPTH-1];
  reg  [  ENERGY_W-1:0] ctx_total_code_reg[0:CTX_DEPTH-1];
  reg  [  ENERGY_W-1:0] ctx_band0_code_reg[0:CTX_DEPTH-1];
  reg  [  ENERGY_W-1:0] ctx_band1_code_reg[0:CTX_DEPTH-1];
  reg  [ CTX_DEPTH-1:0] ctx_below_reg;
  reg  [ CTX_DEPTH-1:0] ctx_zero_reg;
  reg  [   SHIFT_W-1:0] ctx_shift_reg     [0:CTX_DEPTH-1];
  reg  [     SUM_W-1:0] ctx_total_reg     [0:CTX_DEPTH-1];
  reg  [    CTX_AW-1:0] ctx_wr_reg;
  reg  [    CTX_AW-1:0] ctx_issue_reg;
  reg  [    CTX_AW-1:0] ctx_retire_reg;
  reg  [      CTX_AW:0] ctx_count_reg;
  reg  [      CTX_AW:0] ctx_waiting_reg;
  wire                  ctx_push;
  wire                  ctx_issue;
  wire                  ctx_retire;

  assign ctx_push = prep_valid_reg[3];

  always @(posedge clk) begin
    if (ctx_push) begin
      ctx_info_reg[ctx_wr_reg]       <= info_reg;
      ctx_total_code_reg[ctx_wr_reg] <= total_code;
      ctx_band0_code_reg[ctx_wr_reg] <= band0_code;
      ctx_band1_code_reg[ctx_wr_reg] <= band1_code;
      ctx_below_reg[ctx_wr_reg]      <= below_reg;
      ctx_zero_reg[ctx_wr_reg]       <= zero_reg;
      ctx_shift_reg[ctx_wr_reg]      <= shift_reg;
      ctx_total_reg[ctx_wr_reg]      <= total_sum_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_wr_reg      <= {CTX_AW{1'b0}};
      ctx_issue_reg   <= {CTX_AW{1'b0}};
      ctx_retire_reg  <= {CTX_AW{1'b0}};
      ctx_count_reg   <= {(CTX_AW + 1) {1'b0}};
      ctx_waiting_reg <= {(CTX_AW + 1) {1'b0}};
    end else begin
      if (ctx_push) ctx_wr_reg <= ctx_wr_reg + 1'b1;
      if (ctx_issue) ctx_issue_reg <= ctx_issue_reg + 1'b1;
      if (ctx_retire) ctx_retire_reg <= ctx_retire_reg + 1'b1;
      ctx_count_reg <= ctx_count_reg + {{CTX_AW{1'b0}}, ctx_push} - {{CTX_AW{1'b0}}, ctx_retire};
      ctx_waiting_reg <= ctx_waiting_reg + {{CTX_AW{1'b0}}, ctx_push} - {{CTX_AW{1'b0}}, ctx_issue};
    end
  end

  // Read pass in velocity order, v = -64 first
  reg                  reading_reg;
  reg  [STFT_LOG2-1:0] read_index_reg;
  reg  [   CTX_AW-1:0] read_ctx_reg;
  reg                  release_reg;
  wire                 read_last;
  wire [STFT_LOG2-1:0] read_addr;

  assign read_last = reading_reg & (read_index_reg == {STFT_LOG2{1'b1}});
  assign ctx_issue = (ctx_waiting_reg != {(CTX_AW + 1) {1'b0}}) & (~reading_reg | read_last);
  assign read_addr = 7'd64 - read_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg    <= 1'b0;
      read_index_reg <= {STFT_LOG2{1'b0}};
      release_reg    <= 1'b0;
    end else begin
      release_reg <= read_last;
      if (ctx_issue) begin
        reading_reg    <= 1'b1;
        read_index_reg <= {STFT_LOG2{1'b0}};
      end else if (read_last) begin
        reading_reg <= 1'b0;
      end else if (reading_reg) begin
        read_index_reg <= read_index_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ctx_issue) read_ctx_reg <= ctx_issue_reg;
  end

  // Read tags, two cycles to the data
  reg [          1:0] tag_valid_reg;
  reg [          1:0] tag_first_reg;
  reg [          1:0] tag_last_reg;
  reg [STFT_LOG2-1:0] tag_velocity_reg[0:1];
  reg [   CTX_AW-1:0] tag_ctx_reg     [0:1];

  always @(posedge clk) begin
    if (!rst_n) tag_valid_reg <= 2'b00;
    else tag_valid_reg <= {tag_valid_reg[0], reading_reg};
  end

  always @(posedge clk) begin
    tag_first_reg       <= {tag_first_reg[0], read_index_reg == {STFT_LOG2{1'b0}}};
    tag_last_reg        <= {tag_last_reg[0], read_index_reg == {STFT_LOG2{1'b1}}};
    tag_velocity_reg[0] <= {~read_index_reg[6], read_index_reg[5:0]};
    tag_velocity_reg[1] <= tag_velocity_reg[0];
    tag_ctx_reg[0]      <= read_ctx_reg;
    tag_ctx_reg[1]      <= tag_ctx_reg[0];
  end

  // Moments and envelopes
  wire [CTX_AW-1:0] arrive_ctx;
  wire              moments_valid;
  wire [ S0P_W-1:0] moments_sum0;
  wire [  S1_W-1:0] moments_sum1;
  wire [  S2_W-1:0] moments_sum2;
  wire [ ENV_W-1:0] moments_env10;
  wire [ ENV_W-1:0] moments_env90;

  assign arrive_ctx = tag_ctx_reg[1];

  brk_feat_moments u_moments (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (tag_valid_reg[1]),
      .in_first   (tag_first_reg[1]),
      .in_last    (tag_last_reg[1]),
      .in_power   (col_rd_data),
      .in_velocity(tag_velocity_reg[1]),
      .in_shift   (ctx_shift_reg[arrive_ctx]),
      .in_total   (ctx_total_reg[arrive_ctx]),
      .out_valid  (moments_valid),
      .out_sum0   (moments_sum0),
      .out_sum1   (moments_sum1),
      .out_sum2   (moments_sum2),
      .out_env10  (moments_env10),
      .out_env90  (moments_env90)
  );

  // Spectrogram stream of live columns
  wire [COL_INFO_W-1:0] arrive_info;
  wire                  arrive_live;
  wire [          31:0] header_beat;

  assign arrive_info = ctx_info_reg[arrive_ctx];
  assign arrive_live = tag_valid_reg[1] & arrive_info[CI_LIVE];
  assign header_beat = {
    arrive_info[CI_GAPS_LSB+:8],
    1'b0,
    arrive_info[CI_SCALE_LSB+:SCALE_W],
    2'd0,
    arrive_info[CI_VALID],
    arrive_info[CI_LIVE],
    arrive_info[CI_GEN_LSB+:GEN_W],
    arrive_info[CI_SLOT_LSB+:4]
  };

  brk_feat_stream #(
      .DEPTH_BEATS(SPEC_FIFO_BEATS)
  ) u_stream (
      .clk          (clk),
      .rst_n        (rst_n),
      .open_valid   (arrive_live & tag_first_reg[1]),
      .open_word    ({header_beat, arrive_info[CI_HOP_LSB+:HOP_W]}),
      .bin_valid    (arrive_live),
      .bin_data     (col_rd_data),
      .drop         (spec_drop),
      .m_axis_tvalid(m_axis_spec_tvalid),
      .m_axis_tready(m_axis_spec_tready),
      .m_axis_tdata (m_axis_spec_tdata),
      .m_axis_tlast (m_axis_spec_tlast)
  );

  // Centroid and spread dividers
  reg                   divide_start_reg;
  reg  [      S1_W-1:0] abs_sum1_reg;
  reg                   negative_reg;
  wire                  centroid_done;
  wire [  CENT_Q_W-1:0] centroid_quotient;
  wire                  spread_done;
  wire [SPREAD_Q_W-1:0] spread_quotient;

  always @(posedge clk) begin
    if (!rst_n) divide_start_reg <= 1'b0;
    else divide_start_reg <= moments_valid;
  end

  always @(posedge clk) begin
    if (moments_valid) begin
      abs_sum1_reg <= moments_sum1[S1_W-1] ? {S1_W{1'b0}} - moments_sum1 : moments_sum1;
      negative_reg <= moments_sum1[S1_W-1];
    end
  end

  brk_divider #(
      .DIVIDEND_W(S1_W + 4),
      .DIVISOR_W (S0P_W),
      .QUOTIENT_W(CENT_Q_W)
  ) u_centroid_divider (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (divide_start_reg),
      .dividend({abs_sum1_reg, 4'd0}),
      .divisor (moments_sum0),
      .done    (centroid_done),
      .quotient(centroid_quotient)
  );

  brk_divider #(
      .DIVIDEND_W(S2_W + 4),
      .DIVISOR_W (S0P_W),
      .QUOTIENT_W(SPREAD_Q_W)
  ) u_spread_divider (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (divide_start_reg),
      .dividend({moments_sum2, 4'd0}),
      .divisor (moments_sum0),
      .done    (spread_done),
      .quotient(spread_quotient)
  );

  // Centroid, spread and the returned centroid
  wire [COL_INFO_W-1:0] retire_info;
  wire                  retire_valid;
  wire                  neutral;
  reg                   square_valid_reg;
  reg  [          11:0] centroid_reg;
  reg  [          20:0] square_reg;
  reg  [SPREAD_Q_W-1:0] spread_quotient_reg;
  reg  [  CENT_Q_W-1:0] centroid_quotient_reg;

  always @(posedge clk) begin
    if (centroid_done) centroid_quotient_reg <= centroid_quotient;
  end

  assign retire_info = ctx_info_reg[ctx_retire_reg];
  assign retire_valid = retire_info[CI_VALID];
  assign neutral = ~retire_valid | ctx_below_reg[ctx_retire_reg] | ctx_zero_reg[ctx_retire_reg];

  always @(posedge clk) begin
    if (!rst_n) square_valid_reg <= 1'b0;
    else square_valid_reg <= spread_done;
  end

  always @(posedge clk) begin
    if (spread_done) begin
      centroid_reg <= negative_reg ? 12'd0 - {1'b0, centroid_quotient_reg} :
          {1'b0, centroid_quotient_reg};
      square_reg <= centroid_quotient_reg * centroid_quotient_reg;
      spread_quotient_reg <= spread_quotient;
    end
  end

  reg              final_valid_reg;
  reg  [     11:0] final_centroid_reg;
  reg  [     15:0] final_spread_reg;
  reg  [ENV_W-1:0] final_env10_reg;
  reg  [ENV_W-1:0] final_env90_reg;
  reg  [      7:0] final_returned_reg;
  wire [     17:0] spread_difference;
  wire [      7:0] centroid_shifted;
  wire             centroid_round;
  wire [      8:0] returned;

  assign spread_difference = {1'b0, spread_quotient_reg} - {1'b0, square_reg[20:4]};
  assign centroid_shifted  = centroid_reg[11:4];
  assign centroid_round    = centroid_reg[3] & ((|centroid_reg[2:0]) | centroid_reg[4]);
  assign returned          = {centroid_shifted[7], centroid_shifted} + {8'd0, centroid_round};

  always @(posedge clk) begin
    if (!rst_n) final_valid_reg <= 1'b0;
    else final_valid_reg <= square_valid_reg;
  end

  always @(posedge clk) begin
    if (square_valid_reg) begin
      if (neutral) begin
        final_centroid_reg <= 12'd0;
        final_spread_reg   <= 16'd0;
        final_env10_reg    <= {ENV_W{1'b0}};
        final_env90_reg    <= {ENV_W{1'b0}};
        final_returned_reg <= 8'd0;
      end else begin
        final_centroid_reg <= centroid_reg;
        if (spread_difference[17]) final_spread_reg <= 16'd0;
        else if (spread_difference[16]) final_spread_reg <= 16'hffff;
        else final_spread_reg <= spread_difference[15:0];
        final_env10_reg <= moments_env10;
        final_env90_reg <= moments_env90;
        if (!returned[8] && returned[7:6] != 2'b00) final_returned_reg <= CENT_MAX;
        else if (returned[8] && returned[7:6] != 2'b11) final_returned_reg <= CENT_MIN;
        else final_returned_reg <= returned[7:0];
      end
    end
  end

  // Register the start for the history clear. A start comes only while no
  // column context is held, so no entry reaches the history in the cycle
  // after it.
  reg        start_reg;
  wire       swing_valid;
  wire [6:0] swing;

  always @(posedge clk) begin
    if (!rst_n) start_reg <= 1'b0;
    else start_reg <= run_start;
  end

  // History and swing
  brk_feat_history #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_history (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (start_reg),
      .in_valid     (final_valid_reg),
      .in_slot      (retire_info[CI_SLOT_LSB+:SLOT_W]),
      .in_generation(retire_info[CI_GEN_LSB+:GEN_W]),
      .in_push      (retire_valid),
      .in_entry     (final_env10_reg),
      .out_valid    (swing_valid),
      .out_swing    (swing)
  );

  // Feature set, centroid return and release
  reg              feat_valid_reg;
  reg [FEAT_W-1:0] feat_data_reg;
  reg              cen_valid_reg;
  reg [       3:0] cen_slot_reg;
  reg [ GEN_W-1:0] cen_gen_reg;
  reg [       7:0] cen_value_reg;
  reg              cen_done_reg;
  reg [FEAT_W-1:0] feat_word;

  assign ctx_retire = swing_valid;

  always @(*) begin
    feat_word                        = {FEAT_W{1'b0}};
    feat_word[FT_HOP_LSB+:HOP_W]     = retire_info[CI_HOP_LSB+:HOP_W];
    feat_word[FT_SLOT_LSB+:4]        = retire_info[CI_SLOT_LSB+:4];
    feat_word[FT_GEN_LSB+:GEN_W]     = retire_info[CI_GEN_LSB+:GEN_W];
    feat_word[FT_LIVE]               = retire_info[CI_LIVE];
    feat_word[FT_MANUAL]             = retire_info[CI_MANUAL];
    feat_word[FT_VALID]              = retire_valid;
    feat_word[FT_SCALE_LSB+:SCALE_W] = retire_info[CI_SCALE_LSB+:SCALE_W];
    feat_word[FT_GAPS_LSB+:8]        = retire_info[CI_GAPS_LSB+:8];
    feat_word[FT_RANGE_LSB+:8]       = retire_info[CI_RANGE_LSB+:8];
    feat_word[FT_ANGLE_LSB+:4]       = retire_info[CI_ANGLE_LSB+:4];
    feat_word[FT_SPAN_LSB+:4]        = retire_info[CI_SPAN_LSB+:4];
    feat_word[FT_CLIP_LSB+:4]        = retire_info[CI_CLIP_LSB+:4];
    if (retire_valid) begin
      feat_word[FT_FLOOR]              = ctx_below_reg[ctx_retire_reg];
      feat_word[FT_ETOT_LSB+:ENERGY_W] = ctx_total_code_reg[ctx_retire_reg];
      feat_word[FT_EB0_LSB+:ENERGY_W]  = ctx_band0_code_reg[ctx_retire_reg];
      feat_word[FT_EB1_LSB+:ENERGY_W]  = ctx_band1_code_reg[ctx_retire_reg];
      feat_word[FT_CENT_LSB+:12]       = final_centroid_reg;
      feat_word[FT_SPREAD_LSB+:16]     = final_spread_reg;
      feat_word[FT_ENV10_LSB+:8]       = {final_env10_reg[ENV_W-1], final_env10_reg};
      feat_word[FT_ENV90_LSB+:8]       = {final_env90_reg[ENV_W-1], final_env90_reg};
      feat_word[FT_SWING_LSB+:ENV_W]   = swing;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      feat_valid_reg <= 1'b0;
      cen_valid_reg  <= 1'b0;
      cen_done_reg   <= 1'b0;
    end else begin
      feat_valid_reg <= swing_valid;
      cen_valid_reg  <= swing_valid & retire_valid;
      cen_done_reg   <= feat_valid_reg & (feat_data_reg[FT_SLOT_LSB+:SLOT_W] == LAST_SLOT);
    end
  end

  always @(posedge clk) begin
    if (swing_valid) begin
      feat_data_reg <= feat_word;
      cen_slot_reg  <= retire_info[CI_SLOT_LSB+:4];
      cen_gen_reg   <= retire_info[CI_GEN_LSB+:GEN_W];
      cen_value_reg <= final_returned_reg;
    end
  end

  assign col_rd_en = reading_reg;
  assign col_rd_bank = ctx_info_reg[read_ctx_reg][CI_BANK_LSB+:2];
  assign col_rd_addr = read_addr;
  assign col_release = release_reg;
  assign feat_valid = feat_valid_reg;
  assign feat_data = feat_data_reg;
  assign cen_valid = cen_valid_reg;
  assign cen_slot = cen_slot_reg;
  assign cen_gen = cen_gen_reg;
  assign cen_value = cen_value_reg;
  assign cen_done = cen_done_reg;
  assign busy        = (bin_count_reg != {STFT_LOG2{1'b0}}) | bin_valid_reg | sum_last_reg |
      sums_valid_reg | sums_ready_reg | info_ready_reg | (|prep_valid_reg) | (ctx_count_reg != {(CTX_AW + 1) {1'b0}});

endmodule
