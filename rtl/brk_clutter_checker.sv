// Bracken-RSP clutter filter checker

`include "brk_widths.vh"

module brk_clutter_checker #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8,
    parameter HP_AW            = 8
) (
    input wire                                            clk,
    input wire                                            rst_n,
    input wire                                            desc_valid,
    input wire [                         `BRK_DESC_W-1:0] desc_data,
    input wire                                            desc_pop,
    input wire [                                     3:0] desc_count_reg,
    input wire                                            head_valid,
    input wire                                            head_gap,
    input wire                                            cv_done,
    input wire                                            param_push,
    input wire                                            chirp_start,
    input wire [                                     2:0] param_count_reg,
    input wire                                            run_start,
    input wire                                            push_hop_start,
    input wire [                          `BRK_HOP_W-1:0] push_hop,
    input wire                                            prof_valid,
    input wire                                            prof_lane,
    input wire                                            prof_bank,
    input wire                                            prof_fresh,
    input wire                                            prof_frame,
    input wire [        `BRK_BIN_W(SAMPLES_PER_RAMP)-1:0] prof_bin,
    input wire                                            bf_cv_rd_en,
    input wire                                            trk_cv_rd_en,
    input wire                                            cv_rd_en,
    input wire [`BRK_CV_AW(NUM_TX, SAMPLES_PER_RAMP)-1:0] cv_rd_addr,
    input wire                                            obs_cv_valid,
    input wire [`BRK_CV_AW(NUM_TX, SAMPLES_PER_RAMP)-1:0] obs_cv_addr,
    input wire [                    `BRK_PROF_DATA_W-1:0] obs_cv_data,
    input wire [`BRK_CV_AW(NUM_TX, SAMPLES_PER_RAMP)-2:0] point_word,
    input wire                                            bg_rd_en,
    input wire                                            bg_wr_en,
    input wire                                            bg_port_en,
    input wire                                            bg_port_we,
    input wire [`BRK_CV_AW(NUM_TX, SAMPLES_PER_RAMP)-2:0] bg_port_addr,
    input wire                                            bg_hold_valid,
    input wire                                            power_rd_en,
    input wire                                            power_rd_bank,
    input wire [        `BRK_BIN_W(SAMPLES_PER_RAMP)-1:0] power_rd_addr,
    input wire [                                     1:0] hp_port_rd_en,
    input wire [                                     1:0] hp_port_en,
    input wire [                                     1:0] hp_port_we,
    input wire [                             2*HP_AW-1:0] hp_port_addr,
    input wire [                                     1:0] hp_hold_valid,
    input wire                                            hp_rd_en,
    input wire                                            hp_rd_bank,
    input wire [        `BRK_BIN_W(SAMPLES_PER_RAMP)-1:0] hp_rd_addr,
    input wire                                            obs_hp_valid,
    input wire                                            obs_hp_bank,
    input wire [        `BRK_BIN_W(SAMPLES_PER_RAMP)-1:0] obs_hp_addr,
    input wire [                        `BRK_POWER_W-1:0] obs_hp_data,
    input wire                                            done_valid_reg,
    input wire [                         `BRK_DESC_W-1:0] done_desc_reg,
    input wire                                            hp_pending_reg,
    input wire                                            tail_enter,
    input wire                                            tail_leave,
    input wire                                            tail_count_reg,
    input wire                                            busy
);

  // Sample the reset for the disable conditions. They read rst_n after the
  // clock edge, so without this an attempt that starts in a one-cycle reset
  // would run on.
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam CV_AW = $clog2(2 * NUM_TX * SAMPLES_PER_RAMP);
  localparam DESC_DEPTH = `BRK_CLUT_DESC_DEPTH;
  localparam PARAM_DEPTH = 4;
  localparam WORD_AW = CV_AW - 1;
  localparam WORDS = 1 << WORD_AW;
  localparam WRITE_AGE_MAX = 9;
  localparam DESC_GAP = 37;
  localparam DESC_ALPHA_LSB = 45;
  localparam DESC_LAST = 50;

  // Descriptor and parameter FIFOs
  desc_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      desc_valid |-> (desc_count_reg < DESC_DEPTH) || desc_pop);

  desc_pop_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) desc_pop |-> head_valid);

  chirp_end_matches_head :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) cv_done |-> head_valid && !head_gap);

  param_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      param_push |-> (param_count_reg < PARAM_DEPTH) || chirp_start);

  chirp_has_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) chirp_start |-> param_count_reg != 0);

  chirp_starts_at_bin_zero :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      chirp_start |-> prof_valid && !prof_lane && prof_bin == 0);

  shift_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      desc_valid && !desc_data[DESC_GAP] |->
      desc_data[DESC_ALPHA_LSB+:4] >= 4 && desc_data[DESC_ALPHA_LSB+:4] <= 10);

  // Shared read ports
  one_channel_vector_reader :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !(bf_cv_rd_en && trk_cv_rd_en));

  channel_vector_no_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !(cv_rd_en && obs_cv_valid));

  hop_power_bank_not_shared :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      !(power_rd_en && hp_rd_en && power_rd_bank == hp_rd_bank));

  hop_power_no_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      !(hp_rd_en && obs_hp_valid && hp_rd_bank == obs_hp_bank));

  hop_power_no_read_of_held_write :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      !(hp_rd_en && hp_hold_valid[hp_rd_bank]));

  hop_power_reads_apart :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) power_rd_en |=> !power_rd_en);

  generate
    genvar bank;
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      hop_power_hold_drains :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset)
          hp_hold_valid[bank] |->
          !hp_port_rd_en[bank] && !(obs_hp_valid && obs_hp_bank == bank));
    end
  endgenerate

  // Points come in pairs, lane b in the cycle after lane a
  logic                                    lane_a_seen;
  logic [`BRK_BIN_W(SAMPLES_PER_RAMP)-1:0] lane_a_bin;
  logic                                    lane_a_frame;

  always_ff @(posedge clk) begin
    lane_a_seen  <= prof_valid && !prof_lane;
    lane_a_bin   <= prof_bin;
    lane_a_frame <= prof_frame;
  end

  lane_b_follows_lane_a :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      lane_a_seen |-> prof_valid && prof_lane && prof_bin == lane_a_bin &&
      prof_frame == lane_a_frame);

  lane_b_after_lane_a :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      prof_valid && prof_lane |-> lane_a_seen);

  // Background schedule: each pair's word is taken at lane a, read in the
  // next cycle unless seeded, and written exactly once within nine cycles
  // before the word is taken again
  logic        [WORDS-1:0] pending;
  int unsigned             taken_at                              [WORDS];
  int unsigned             now;
  wire                     pair_taken = prof_valid && !prof_lane;
  wire                     port_read = bg_port_en && !bg_port_we;
  wire                     port_write = bg_port_en && bg_port_we;

  always_ff @(posedge clk) begin
    now <= now + 1;
    if (!rst_n) begin
      pending <= '0;
    end else begin
      if (port_write) pending[bg_port_addr] <= 1'b0;
      if (pair_taken) begin
        pending[point_word]  <= 1'b1;
        taken_at[point_word] <= now;
      end
    end
  end

  background_read_of_taken_pair :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      port_read |-> pending[bg_port_addr] && taken_at[bg_port_addr] == now - 1);

  background_write_of_pending_word :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      port_write |-> pending[bg_port_addr] && now - taken_at[bg_port_addr] <= WRITE_AGE_MAX);

  background_update_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      pair_taken |-> !pending[point_word] || (port_write && bg_port_addr == point_word));

  background_written_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !busy |-> pending == '0);

  background_reads_apart :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) bg_rd_en |=> !bg_rd_en);

  background_hold_drains :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      bg_hold_valid |-> !bg_rd_en && !bg_wr_en);

  // Hop start: the first complete chirp after a reset or a run start starts
  // its hop's sum, and after that every chirp whose hop differs from the last
  // complete chirp's. A stop inside a hop leaves no state that the next run's
  // hop 0 could add to.
  logic                  pushed_since_start;
  logic [`BRK_HOP_W-1:0] pushed_hop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_since_start <= 1'b0;
    end else if (param_push) begin
      pushed_since_start <= 1'b1;
      pushed_hop <= push_hop;
    end else if (run_start) begin
      pushed_since_start <= 1'b0;
    end
  end

  // No descriptor in the start cycle, because the unit registers the start
  no_descriptor_at_run_start :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) run_start |-> !desc_valid);

  hop_start_after_run_start :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      param_push && (run_start || !pushed_since_start) |-> push_hop_start);

  hop_start_on_new_hop :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      param_push && !run_start && pushed_since_start |->
      push_hop_start == (push_hop != pushed_hop));

  // Hop-power schedule: each bin's word of the chirp's bank is taken at lane
  // b, read 10 cycles later unless the chirp starts its hop, and written
  // exactly once 15 or 16 cycles after lane b, before the bin is taken again.
  // The tracker reads a bank only while none of its words is owed a write.
  localparam HP_WORDS = 1 << HP_AW;
  localparam POWER_READ_AGE = 10;
  localparam POWER_WRITE_AGE_MIN = 15;
  localparam POWER_WRITE_AGE_MAX = 16;

  logic        [HP_WORDS-1:0] power_pending                         [2];
  logic        [HP_WORDS-1:0] power_fresh                           [2];
  int unsigned                power_taken_at                        [2] [HP_WORDS];
  wire                        power_taken = prof_valid && prof_lane;
  wire         [   HP_AW-1:0] power_bin = HP_AW'(prof_bin);
  wire         [   HP_AW-1:0] power_rd_word = HP_AW'(power_rd_addr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_pending <= '{default: '0};
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (hp_port_en[b] && hp_port_we[b]) power_pending[b][hp_port_addr[b*HP_AW+:HP_AW]] <= 1'b0;
      end
      if (power_taken) begin
        power_pending[prof_bank][power_bin]  <= 1'b1;
        power_fresh[prof_bank][power_bin]    <= prof_fresh;
        power_taken_at[prof_bank][power_bin] <= now;
      end
    end
  end

  hop_power_read_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      power_rd_en |-> power_pending[power_rd_bank][power_rd_word] &&
      !power_fresh[power_rd_bank][power_rd_word] &&
      now - power_taken_at[power_rd_bank][power_rd_word] == POWER_READ_AGE);

  hop_power_update_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      power_taken |-> !power_pending[prof_bank][power_bin] ||
      (hp_port_en[prof_bank] && hp_port_we[prof_bank] &&
       hp_port_addr[prof_bank*HP_AW+:HP_AW] == power_bin));

  hop_power_written_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      !busy |-> power_pending[0] == '0 && power_pending[1] == '0);

  hop_power_read_of_settled_bank :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      hp_rd_en |-> power_pending[hp_rd_bank] == '0);

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_power_write
      wire [HP_AW-1:0] word = hp_port_addr[bank*HP_AW+:HP_AW];

      hop_power_write_of_pending_word :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset)
          hp_port_en[bank] && hp_port_we[bank] |-> power_pending[bank][word] &&
          now - power_taken_at[bank][word] >= POWER_WRITE_AGE_MIN &&
          now - power_taken_at[bank][word] <= POWER_WRITE_AGE_MAX);
    end
  endgenerate

  // Hop done bookkeeping
  one_hop_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      done_valid_reg && done_desc_reg[DESC_LAST] |-> !hp_pending_reg);

  one_chirp_tail_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      tail_enter |-> !tail_count_reg || tail_leave);

  tail_leave_expected :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) tail_leave |-> tail_count_reg);

  busy_while_queued :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) head_valid |-> busy);

endmodule

bind brk_clutter brk_clutter_checker #(
    .NUM_TX          (NUM_TX),
    .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
    .NUM_SLOTS       (NUM_SLOTS),
    .HP_AW           (HP_AW)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .desc_valid     (desc_valid),
    .desc_data      (desc_data),
    .desc_pop       (desc_pop),
    .desc_count_reg (desc_count_reg),
    .head_valid     (head_valid),
    .head_gap       (head_gap),
    .cv_done        (cv_done),
    .param_push     (param_push),
    .chirp_start    (chirp_start),
    .param_count_reg(param_count_reg),
    .run_start      (run_start),
    .push_hop_start (push_hop_start),
    .push_hop       (desc_data[DESC_HOP_LSB+:HOP_W]),
    .prof_valid     (prof_valid),
    .prof_lane      (prof_lane),
    .prof_bank      (point_tag[TG_BANK]),
    .prof_fresh     (point_tag[TG_FRESH]),
    .prof_frame     (prof_frame),
    .prof_bin       (prof_bin),
    .bf_cv_rd_en    (bf_cv_rd_en),
    .trk_cv_rd_en   (trk_cv_rd_en),
    .cv_rd_en       (cv_rd_en),
    .cv_rd_addr     (cv_rd_addr),
    .obs_cv_valid   (cv_wr_en),
    .obs_cv_addr    (cv_wr_addr),
    .obs_cv_data    (out_y_reg),
    .point_word     (point_word),
    .bg_rd_en       (bg_rd_en),
    .bg_wr_en       (bg_wr_en),
    .bg_port_en     (u_background.port_en),
    .bg_port_we     (u_background.port_we),
    .bg_port_addr   (u_background.port_addr),
    .bg_hold_valid  (bg_hold_valid),
    .power_rd_en    (power_rd_en),
    .power_rd_bank  (power_rd_bank),
    .power_rd_addr  (power_rd_addr),
    .hp_port_rd_en  (bank_rd_en),
    .hp_port_en     ({g_bank[1].u_hop_power.port_en, g_bank[0].u_hop_power.port_en}),
    .hp_port_we     ({g_bank[1].u_hop_power.port_we, g_bank[0].u_hop_power.port_we}),
    .hp_port_addr   ({g_bank[1].u_hop_power.port_addr, g_bank[0].u_hop_power.port_addr}),
    .hp_hold_valid  (bank_hold_valid),
    .hp_rd_en       (hp_rd_en),
    .hp_rd_bank     (hp_rd_bank),
    .hp_rd_addr     (hp_rd_addr),
    .obs_hp_valid   (power_wr_valid),
    .obs_hp_bank    (power_wr_bank),
    .obs_hp_addr    (power_wr_addr),
    .obs_hp_data    (power_wr_data),
    .done_valid_reg (done_valid_reg),
    .done_desc_reg  (done_desc_reg),
    .hp_pending_reg (hp_pending_reg),
    .tail_enter     (tail_enter),
    .tail_leave     (tail_leave),
    .tail_count_reg (tail_count_reg),
    .busy           (busy)
);
