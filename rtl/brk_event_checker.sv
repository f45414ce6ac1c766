// Bracken-RSP event checker

`include "brk_widths.vh"

module brk_event_checker #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         run_start,
    input wire                         feat_valid,
    input wire [      `BRK_FEAT_W-1:0] feat_data,
    input wire                         m_axis_evt_tvalid,
    input wire                         m_axis_evt_tready,
    input wire [  `BRK_EVT_DATA_W-1:0] m_axis_evt_tdata,
    input wire                         m_axis_evt_tlast,
    input wire                         update,
    input wire [`BRK_SLOT_FIELD_W-1:0] update_slot,
    input wire                         update_fresh,
    input wire [  `BRK_EV_STATE_W-1:0] update_base,
    input wire [  `BRK_EV_STATE_W-1:0] update_next,
    input wire                         fifo_wr,
    input wire                         beat_first,
    input wire                         drop_hold,
    input wire [                  6:0] fifo_count
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  // Sample the reset for the disable conditions. They read rst_n after the
  // clock edge, so without this an attempt that starts in a one-cycle reset
  // would run on.
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // No ALARM without CANDIDATE then STILL_CHECK in the same generation
  logic [NUM_SLOTS-1:0] saw_candidate;
  logic [NUM_SLOTS-1:0] saw_still;

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      saw_candidate <= '0;
      saw_still     <= '0;
    end else if (update) begin
      if (update_fresh) begin
        saw_candidate[update_slot] <= update_next == EV_CANDIDATE;
        saw_still[update_slot]     <= 1'b0;
      end else begin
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
      !update_fresh && update_base == EV_STILL && saw_still[update_slot])
  else $error("slot %0d entered ALARM without CANDIDATE and STILL_CHECK", update_slot);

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
    .m_axis_evt_tvalid(m_axis_evt_tvalid),
    .m_axis_evt_tready(m_axis_evt_tready),
    .m_axis_evt_tdata (m_axis_evt_tdata),
    .m_axis_evt_tlast (m_axis_evt_tlast),
    .update           (f3_valid),
    .update_slot      ({{(4 - SLOT_W) {1'b0}}, f3_slot}),
    .update_fresh     (fresh),
    .update_base      (base_state),
    .update_next      (next_state),
    .fifo_wr          (fifo_wr),
    .beat_first       (beat_first_reg),
    .drop_hold        (drop_hold_reg),
    .fifo_count       (fifo_count)
);
