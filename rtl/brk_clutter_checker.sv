// Bracken-RSP clutter filter checker

`include "brk_widths.vh"

module brk_clutter_checker #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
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
    input wire                                            prof_valid,
    input wire                                            prof_lane,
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
    input wire [                                     1:0] hp_port_rd_en,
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
  localparam DESC_DEPTH = 8;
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
    .NUM_SLOTS       (NUM_SLOTS)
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
    .prof_valid     (prof_valid),
    .prof_lane      (prof_lane),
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
    .hp_port_rd_en  (bank_rd_en),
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
