// Bracken-RSP tracker and track table checker

`include "brk_widths.vh"

module brk_track_checker #(
    parameter NUM_SLOTS = 8
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire                               hop_evt_valid,
    input wire                               hop_evt_start,
    input wire                               hop_evt_complete,
    input wire                               swap_req,
    input wire                               swap_ack,
    input wire [`BRK_TABLE_W(NUM_SLOTS)-1:0] track_table,
    input wire                               bf_sample_valid,
    input wire                               bf_sample_last,
    input wire                               bf_sample_gap,
    input wire                               trk_cv_rd_en,
    input wire                               hp_rd_en,
    input wire                               hp_rd_bank,
    input wire                               hp_done_valid,
    input wire                               hp_done_last_gap,
    input wire [                        1:0] hp_bank_busy,
    input wire                               cv_hold,
    input wire [                        2:0] phase_reg,
    input wire                               run_reg,
    input wire                               last_sample_reg,
    input wire                               core_vectors_read,
    input wire                               power_wait_reg,
    input wire                               working_reg,
    input wire                               core_busy,
    input wire                               core_start,
    input wire                               power_done_now
);

  // Sample the reset for the disable conditions. They read rst_n after the
  // clock edge, so without this an attempt that starts in a one-cycle reset
  // would run on.
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_POWER = 3'd1;
  localparam [2:0] PH_READY = 3'd5;

  // Swap handshake and table stability
  ack_is_a_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) swap_ack |=> !swap_ack);

  ack_answers_request :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) swap_ack |-> $past(swap_req));

  table_changes_only_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      !swap_ack && !(hop_evt_valid && hop_evt_start) |=> $stable(
      track_table
  ));

  // The closed hop's set reaches cfg_reg one cycle after the hop-end event,
  // which no swap may use
  no_swap_at_hop_end :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      hop_evt_valid && !hop_evt_start |-> !swap_ack);

  // Hop order
  hop_end_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      hop_evt_valid && !hop_evt_start |-> phase_reg == PH_IDLE);

  // Compare the hop-end flag and the hop-power gap flag with the samples the
  // beamformer saw, which reach it by another path
  logic end_complete;
  logic seen_complete;
  logic power_last_gap;

  always_ff @(posedge clk) begin
    if (!rst_n || (hop_evt_valid && hop_evt_start)) begin
      end_complete   <= 1'b0;
      seen_complete  <= 1'b0;
      power_last_gap <= 1'b0;
    end else begin
      if (hop_evt_valid) end_complete <= hop_evt_complete;
      if (bf_sample_valid) seen_complete <= !bf_sample_last && (seen_complete || !bf_sample_gap);
      if (hp_done_valid) power_last_gap <= hp_done_last_gap;
    end
  end

  hop_complete_matches_samples :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      bf_sample_valid && bf_sample_last |-> end_complete == (seen_complete || !bf_sample_gap));

  power_gap_matches_last_sample :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      bf_sample_valid && bf_sample_last |-> power_last_gap == bf_sample_gap);

  // Channel-vector hold
  hold_only_for_run :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) cv_hold |-> run_reg);

  hold_ends_before_reads :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) trk_cv_rd_en |-> !cv_hold);

  // Reads of shared memories
  vectors_read_after_last_sample :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) trk_cv_rd_en |-> last_sample_reg);

  power_read_of_held_bank :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) hp_rd_en |-> hp_bank_busy[hp_rd_bank]);

  one_release_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) core_vectors_read |-> !bf_sample_valid);

  // Phase copies, and the work of the pieces inside the working phases,
  // which lets busy leave out their own busy flags
  power_wait_follows_phase :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      power_wait_reg == (phase_reg == PH_POWER));

  working_follows_phase :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      working_reg == (phase_reg != PH_IDLE && phase_reg != PH_READY));

  core_works_in_working_phases :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) core_busy |-> working_reg);

  // The detector starts from the registered phase, which equals the phase
  // look-ahead while no hop-power done comes in a hop-end event cycle
  detector_start_without_look_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) core_start == power_done_now);

  hop_end_complete_flag_known :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) hop_evt_valid |-> !$isunknown(
      hop_evt_complete
  ));

endmodule

bind brk_track brk_track_checker #(
    .NUM_SLOTS(NUM_SLOTS)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .hop_evt_valid    (run_start | hop_end_valid),
    .hop_evt_start    (run_start),
    .hop_evt_complete (hop_end_complete),
    .swap_req         (swap_req),
    .swap_ack         (swap_ack),
    .track_table      (track_table),
    .bf_sample_valid  (bf_sample_valid),
    .bf_sample_last   (bf_sample_last),
    .bf_sample_gap    (bf_sample_gap),
    .trk_cv_rd_en     (trk_cv_rd_en),
    .hp_rd_en         (hp_rd_en),
    .hp_rd_bank       (hp_rd_bank),
    .hp_done_valid    (hp_done_valid),
    .hp_done_last_gap (hp_done_last_gap),
    .hp_bank_busy     (hp_bank_busy),
    .cv_hold          (cv_hold | (hop_end_valid & run_next)),
    .phase_reg        (phase_reg),
    .run_reg          (run_now),
    .last_sample_reg  (last_sample_reg),
    .core_vectors_read(core_vectors_read),
    .power_wait_reg   (power_wait_reg),
    .working_reg      (working_reg),
    .core_busy        (core_busy),
    .core_start       (core_start),
    .power_done_now   ((phase_now == PH_POWER) & hp_done_valid)
);

module brk_track_cfar_checker (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          cand_valid_reg,
    input wire [    `BRK_MAX_PEAKS-1:0] list_valid_reg,
    input wire [`BRK_PEAK_POWERS_W-1:0] list_power_reg
);

  // Sample the reset for the disable conditions, as in the checker above
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // The insertion takes two cycles, so peaks must be two bins apart
  peaks_not_adjacent :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) cand_valid_reg |=> !cand_valid_reg);

  generate
    genvar entry;
    for (entry = 0; entry < `BRK_MAX_PEAKS - 1; entry = entry + 1) begin : g_entry
      list_filled_from_top :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset)
          list_valid_reg[entry+1] |-> list_valid_reg[entry]);

      list_sorted :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset)
          list_valid_reg[entry+1] |->
          list_power_reg[entry*`BRK_POWER_W+:`BRK_POWER_W] >=
          list_power_reg[(entry+1)*`BRK_POWER_W+:`BRK_POWER_W]);
    end
  endgenerate

endmodule

bind brk_track_cfar brk_track_cfar_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .cand_valid_reg(cand_valid_reg),
    .list_valid_reg(list_valid_reg),
    .list_power_reg(list_power_reg)
);
