// Bracken-RSP event checker

`include "brk_widths.vh"

module brk_event_checker #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input wire                                     clk,
    input wire                                     rst_n,
    input wire                                     run_start,
    input wire                                     feat_valid,
    input wire [                  `BRK_FEAT_W-1:0] feat_data,
    input wire [      `BRK_TABLE_W(NUM_SLOTS)-1:0] track_table,
    input wire [`BRK_SLOT_STATES_W(NUM_SLOTS)-1:0] slot_state,
    input wire [`BRK_SLOT_STATES_W(NUM_SLOTS)-1:0] stored_state,
    input wire [                    NUM_SLOTS-1:0] slot_held,
    input wire [                    NUM_SLOTS-1:0] alarm_slots,
    input wire [                              1:0] entry_valid,
    input wire                                     busy,
    input wire                                     m_axis_evt_tvalid,
    input wire                                     m_axis_evt_tready,
    input wire [              `BRK_EVT_DATA_W-1:0] m_axis_evt_tdata,
    input wire                                     m_axis_evt_tlast,
    input wire                                     update,
    input wire [            `BRK_SLOT_FIELD_W-1:0] update_slot,
    input wire [                   `BRK_GEN_W-1:0] update_gen,
    input wire                                     update_live,
    input wire [              `BRK_EV_STATE_W-1:0] update_base,
    input wire [              `BRK_EV_STATE_W-1:0] update_next,
    input wire                                     fifo_wr,
    input wire                                     beat_first,
    input wire                                     drop_hold,
    input wire [                              6:0] fifo_count
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  // Sample the reset for the disable conditions. They read rst_n after the
  // clock edge, so without this an attempt that starts in a one-cycle reset
  // would run on.
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // Table entries of the cycle before, for the slots that a swap renews
  logic [    GEN_W-1:0] table_gen  [NUM_SLOTS];
  logic [    GEN_W-1:0] past_gen   [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] table_live;
  logic [NUM_SLOTS-1:0] renewed;
  logic [NUM_SLOTS-1:0] kept;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      table_gen[slot]  = track_table[TT_W*slot+TT_GEN_LSB+:GEN_W];
      table_live[slot] = track_table[TT_W*slot+TT_LIVE];
      renewed[slot]    = !table_live[slot] || table_gen[slot] != past_gen[slot];
      kept[slot]       = table_live[slot] && table_gen[slot][0] == past_gen[slot][0];
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) past_gen[slot] <= table_gen[slot];
  end

  // No ALARM without CANDIDATE then STILL_CHECK in the same generation
  logic [NUM_SLOTS-1:0] saw_candidate;
  logic [NUM_SLOTS-1:0] saw_still;

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      saw_candidate <= '0;
      saw_still     <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (renewed[slot]) begin
          saw_candidate[slot] <= 1'b0;
          saw_still[slot]     <= 1'b0;
        end
      end
      if (update) begin
        if (update_next == EV_CANDIDATE) saw_candidate[update_slot] <= 1'b1;
        if (update_next == EV_STILL && saw_candidate[update_slot]) saw_still[update_slot] <= 1'b1;
        if (update_next == EV_MONITOR || update_next == EV_MOTION) begin
          saw_candidate[update_slot] <= 1'b0;
          saw_still[update_slot]     <= 1'b0;
        end
      end
    end
  end

  a_alarm_after_still :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      update && update_next == EV_ALARM && update_base != EV_ALARM |->
      update_base == EV_STILL && saw_still[update_slot])
  else $error("slot %0d entered ALARM without CANDIDATE and STILL_CHECK", update_slot);

  // Each decision belongs to the table in place, so it never meets a swap
  a_update_table :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      update |-> update_gen == table_gen[update_slot] && update_live == table_live[update_slot])
  else
    $error(
        "slot %0d decided with generation %0d against the table's %0d",
        update_slot,
        update_gen,
        table_gen[update_slot]
    );

  // Pending hops are all free when a run starts
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      run_start |-> entry_valid == 2'b00 && !busy)
  else $error("run start with pending-hop entries %b", entry_valid);

  genvar s;
  generate
    for (s = 0; s < NUM_SLOTS; s++) begin : g_slot
      // The renewal test reads only the lowest generation bit. A reset clears
      // the table, so the first cycle after it is left out by its sampled flag.
      a_gen_step :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset)
          !in_reset |-> table_gen[s] == past_gen[s] || table_gen[s] == past_gen[s] + 1'b1)
      else $error("slot %0d generation moved from %0d to %0d", s, past_gen[s], table_gen[s]);

      a_renewed_monitor :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset)
          renewed[s] |-> slot_state[3*s+:3] == EV_MONITOR && !(slot_held[s] && kept[s]) && !alarm_slots[s])
      else $error("slot %0d renewed by the swap reads state %0d", s, $sampled(slot_state[3*s+:3]));

      // slot_held decodes the state flops alone, and the tracker masks it
      // with the same lowest-bit compare as kept
      a_flags :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset)
          slot_held[s] == (stored_state[3*s+:3] inside {EV_CANDIDATE, EV_STILL, EV_ALARM}) &&
          (slot_held[s] && kept[s]) == (slot_state[3*s+:3] inside {EV_CANDIDATE, EV_STILL, EV_ALARM}) &&
          alarm_slots[s] == (slot_state[3*s+:3] == EV_ALARM))
      else $error("slot %0d held or alarm bit disagrees with state %0d", s, slot_state[3*s+:3]);
    end
  endgenerate

  a_state_code :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) update |-> update_next <= EV_ALARM)
  else $error("illegal event state %0d", update_next);

  // Stream holds while stalled
  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      m_axis_evt_tvalid && !m_axis_evt_tready |=>
      m_axis_evt_tvalid && $stable(
      m_axis_evt_tdata
  ) && $stable(
      m_axis_evt_tlast
  ))
  else $error("event stream changed while stalled");

  // Whole records only
  logic [1:0] written_beat;
  logic [1:0] sent_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_beat <= '0;
      sent_beat    <= '0;
    end else begin
      if (fifo_wr) written_beat <= written_beat + 1'b1;
      if (m_axis_evt_tvalid && m_axis_evt_tready) sent_beat <= sent_beat + 1'b1;
    end
  end

  a_record_start :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fifo_wr |-> beat_first == (written_beat == 0))
  else $error("record beat written out of place");

  a_record_whole :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fifo_wr && beat_first |=> fifo_wr [* 3])
  else $error("record entered the FIFO in part");

  a_drop_whole :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !beat_first && drop_hold |-> !fifo_wr)
  else $error("beat of a dropped record written");

  a_tlast :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      m_axis_evt_tvalid |-> m_axis_evt_tlast == (sent_beat == 2'd3))
  else $error("tlast off the fourth beat");

  a_fifo_whole :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      fifo_count[1:0] + sent_beat - written_beat == 2'd0)
  else $error("record FIFO holds a partial record");

  // Feature sets arrive in slot order
  logic [SLOT_W-1:0] next_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) next_slot <= '0;
    else if (feat_valid) next_slot <= feat_data[FT_SLOT_LSB+:SLOT_W] + 1'b1;
  end

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      feat_valid |-> feat_data[FT_SLOT_LSB+:4] == {{(4 - SLOT_W) {1'b0}}, next_slot})
  else $error("feature set for slot %0d out of order", feat_data[FT_SLOT_LSB+:4]);

endmodule

bind brk_event brk_event_checker #(
    .NUM_TX          (NUM_TX),
    .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
    .NUM_SLOTS       (NUM_SLOTS)
) u_brk_event_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .run_start        (run_start),
    .feat_valid       (feat_valid),
    .feat_data        (feat_data),
    .track_table      (track_table),
    .slot_state       (slot_state),
    .stored_state     (u_state.stored_state),
    .slot_held        (slot_held),
    .alarm_slots      (alarm_slots),
    .entry_valid      (entry_valid_reg),
    .busy             (busy),
    .m_axis_evt_tvalid(m_axis_evt_tvalid),
    .m_axis_evt_tready(m_axis_evt_tready),
    .m_axis_evt_tdata (m_axis_evt_tdata),
    .m_axis_evt_tlast (m_axis_evt_tlast),
    .update           (f3_valid),
    .update_slot      ({{(4 - SLOT_W) {1'b0}}, f3_slot}),
    .update_gen       (f3_gen),
    .update_live      (f3_live),
    .update_base      (base_state),
    .update_next      (next_state),
    .fifo_wr          (fifo_wr),
    .beat_first       (beat_first_reg),
    .drop_hold        (drop_hold_reg),
    .fifo_count       (fifo_count)
);
