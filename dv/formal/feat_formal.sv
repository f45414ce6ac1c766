// Feature read pass formal harness

`include "brk_widths.vh"

module feat_formal #(
    parameter NUM_TX           = 1,
    parameter SAMPLES_PER_RAMP = 256,
    parameter NUM_SLOTS        = 2
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire                                 run_start,
    input wire                                 hop_evt_valid,
    input wire                                 hop_evt_start,
    input wire [`BRK_HOP_CFG_W(NUM_SLOTS)-1:0] hop_evt_cfg,
    input wire                                 col_bin_valid,
    input wire [         `BRK_BIN_POWER_W-1:0] col_bin_data,
    input wire [           `BRK_STFT_LOG2-1:0] col_bin_index,
    input wire                                 col_done_valid,
    input wire [          `BRK_COL_INFO_W-1:0] col_info,
    input wire [         `BRK_BIN_POWER_W-1:0] col_rd_data,
    input wire                                 m_axis_spec_tready
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam [8:0] RELEASE_AGE = 9'd255;

  wire       col_rd_en;
  wire [1:0] col_rd_bank;
  wire [6:0] col_rd_addr;
  wire       col_release;

  brk_feat #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_feat (
      .clk               (clk),
      .rst_n             (rst_n),
      .run_start         (run_start),
      .hop_evt_valid     (hop_evt_valid),
      .hop_evt_start     (hop_evt_start),
      .hop_evt_cfg       (hop_evt_cfg),
      .col_bin_valid     (col_bin_valid),
      .col_bin_data      (col_bin_data),
      .col_bin_index     (col_bin_index),
      .col_done_valid    (col_done_valid),
      .col_info          (col_info),
      .col_rd_en         (col_rd_en),
      .col_rd_bank       (col_rd_bank),
      .col_rd_addr       (col_rd_addr),
      .col_rd_data       (col_rd_data),
      .col_release       (col_release),
      .feat_valid        (),
      .feat_data         (),
      .cen_valid         (),
      .cen_slot          (),
      .cen_gen           (),
      .cen_value         (),
      .cen_done          (),
      .m_axis_spec_tvalid(),
      .m_axis_spec_tready(m_axis_spec_tready),
      .m_axis_spec_tdata (),
      .m_axis_spec_tlast (),
      .spec_drop         (),
      .busy              ()
  );

  // Start in reset
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // Column engine contract: bins in frames of 128 from reset, with any gaps,
  // and col_done in the cycle after the last bin of each frame
  reg [6:0] frame_pos_reg;
  reg       last_bin_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_pos_reg <= 7'd0;
      last_bin_reg  <= 1'b0;
    end else begin
      if (col_bin_valid) frame_pos_reg <= frame_pos_reg + 1'b1;
      last_bin_reg <= col_bin_valid && frame_pos_reg == 7'd127;
    end
  end

  always @(*) begin
    if (!init_reg && rst_n) assume (col_done_valid == last_bin_reg);
  end

  // Finished columns not yet released, oldest first, with bank and age
  reg  [1:0] held_count_reg;
  reg  [1:0] held_bank_reg [0:2];
  reg  [8:0] held_age_reg  [0:2];
  wire [1:0] push_slot = held_count_reg - {1'b0, col_release};

  always @(posedge clk) begin
    if (!rst_n) begin
      held_count_reg <= 2'd0;
    end else begin
      held_count_reg <= held_count_reg + {1'b0, col_done_valid} - {1'b0, col_release};
      if (col_release) begin
        held_bank_reg[0] <= held_bank_reg[1];
        held_bank_reg[1] <= held_bank_reg[2];
        held_age_reg[0]  <= held_age_reg[1] + 1'b1;
        held_age_reg[1]  <= held_age_reg[2] + 1'b1;
      end else begin
        held_age_reg[0] <= held_age_reg[0] + 1'b1;
        held_age_reg[1] <= held_age_reg[1] + 1'b1;
      end
      held_age_reg[2] <= held_age_reg[2] + 1'b1;
      if (col_done_valid) begin
        held_bank_reg[push_slot] <= col_info[CI_BANK_LSB+:2];
        held_age_reg[push_slot]  <= 9'd0;
      end
    end
  end

  // Read pass position
  reg [6:0] read_run_reg;
  reg       past_read_last_reg;
  reg       past_read_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_run_reg       <= 7'd0;
      past_read_last_reg <= 1'b0;
      past_read_reg      <= 1'b0;
    end else begin
      if (col_rd_en) read_run_reg <= read_run_reg + 1'b1;
      past_read_last_reg <= col_rd_en && read_run_reg == 7'd127;
      past_read_reg      <= col_rd_en && read_run_reg != 7'd127;
    end
  end

  // Place each held column in the read path by its age: the sums close at
  // age 0 and 1, the preparation runs at ages 2 to 5, the context waits at
  // age 6, the read pass runs at ages 7 to 134 and the release comes at 135
  wire [1:0] newest = held_count_reg - 2'd1;
  wire [8:0] newest_age = held_age_reg[newest];
  wire [8:0] oldest_age = held_age_reg[0];
  wire       any_held = held_count_reg != 2'd0;
  wire       reading = u_feat.reading_reg;
  wire [6:0] read_index = u_feat.read_index_reg;
  wire [1:0] ctx_wr = u_feat.ctx_wr_reg;
  wire [1:0] ctx_issue = u_feat.ctx_issue_reg;
  wire [1:0] read_ctx = u_feat.read_ctx_reg;
  wire [2:0] ctx_waiting = u_feat.ctx_waiting_reg;
  wire [3:0] prep = u_feat.prep_valid_reg;
  wire [1:0] read_bank = u_feat.ctx_info_reg[read_ctx][CI_BANK_LSB+:2];
  wire [1:0] wait_bank = u_feat.ctx_info_reg[ctx_issue][CI_BANK_LSB+:2];
  wire [1:0] info_bank = u_feat.info_reg[CI_BANK_LSB+:2];
  wire       oldest_reads = any_held && oldest_age >= 9'd7 && oldest_age <= 9'd134;
  wire       newest_reads = held_count_reg == 2'd2 && newest_age == 9'd7;
  wire [8:0] reader_age = oldest_reads ? oldest_age : newest_age;
  wire [1:0] reader_bank = oldest_reads ? held_bank_reg[0] : held_bank_reg[1];

  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      i_bins : assert (u_feat.bin_count_reg == frame_pos_reg &&
                       (u_feat.bin_valid_reg && u_feat.bin_last_reg) == last_bin_reg);
      i_count : assert (held_count_reg <= 2'd2);
      i_sum_last : assert (u_feat.sum_last_reg == (any_held && newest_age == 9'd0));
      i_sums : assert (u_feat.sums_valid_reg == (any_held && newest_age == 9'd1) &&
                       !u_feat.sums_ready_reg);
      i_info : assert (u_feat.info_ready_reg == (any_held && newest_age <= 9'd1));
      i_prep0 : assert (prep[0] == (any_held && newest_age == 9'd2));
      i_prep1 : assert (prep[1] == (any_held && newest_age == 9'd3));
      i_prep2 : assert (prep[2] == (any_held && newest_age == 9'd4));
      i_prep3 : assert (prep[3] == (any_held && newest_age == 9'd5));
      i_waiting : assert (ctx_waiting == {2'b00, any_held && newest_age == 9'd6});
      i_ctx_wr : assert (ctx_wr == ctx_issue + ctx_waiting[1:0]);
      i_reading : assert (reading == (oldest_reads || newest_reads));
      if (reading) begin
        i_read_index : assert ({2'b00, read_index} == reader_age - 9'd7 && read_run_reg == read_index);
        i_read_ctx : assert (read_ctx == ctx_issue - 2'd1 && read_bank == reader_bank);
      end else begin
        i_read_idle : assert (read_run_reg == 7'd0);
      end
      i_release : assert (u_feat.release_reg == (any_held && oldest_age == 9'd135));
      i_past : assert (past_read_last_reg == u_feat.release_reg &&
                       past_read_reg == (reading && read_index != 7'd0));
      if (any_held && newest_age <= 9'd5) i_info_bank : assert (info_bank == held_bank_reg[newest]);
      if (any_held && newest_age == 9'd6) i_wait_bank : assert (wait_bank == held_bank_reg[newest]);
      if (any_held) i_oldest_age : assert (oldest_age <= 9'd135);
      if (held_count_reg == 2'd2) begin
        i_two : assert (newest_age <= 9'd7 && oldest_age >= newest_age + 9'd128);
      end
      if (any_held && newest_age < 9'd127) i_frame : assert ({2'b00, frame_pos_reg} <= newest_age + 9'd1);
    end
  end

  // Each finished column is read once, all 128 addresses in velocity order
  // from its own bank, then released, and released in time
  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      a_held : assert (held_count_reg != 2'd3);
      if (col_release) a_release_held : assert (held_count_reg != 2'd0);
      a_release_pass : assert (col_release == past_read_last_reg);
      if (past_read_reg) a_pass_whole : assert (col_rd_en);
      if (held_count_reg != 2'd0) a_release_age : assert (held_age_reg[0] <= RELEASE_AGE);
      if (col_rd_en) begin
        a_read_addr : assert (col_rd_addr == 7'd64 - read_run_reg);
        a_read_bank : assert ((!col_release && held_count_reg != 2'd0 && col_rd_bank == held_bank_reg[0]) ||
                              (col_release && held_count_reg > 2'd1 && col_rd_bank == held_bank_reg[1]));
      end
    end
  end

endmodule
