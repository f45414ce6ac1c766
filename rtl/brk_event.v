// Bracken-RSP fall decision and event records

module brk_event #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        run_start,
    input  wire                        hop_evt_valid,
    input  wire                        hop_evt_start,
    input  wire [31:0]                 hop_evt_hop,
    input  wire [196+17*NUM_SLOTS-1:0] hop_evt_cfg,
    input  wire                        feat_valid,
    input  wire [179:0]                feat_data,
    output wire                        m_axis_evt_tvalid,
    input  wire                        m_axis_evt_tready,
    output wire [63:0]                 m_axis_evt_tdata,
    output wire                        m_axis_evt_tlast,
    output wire [3*NUM_SLOTS-1:0]      slot_state,
    output wire [NUM_SLOTS-1:0]        slot_held,
    output wire [NUM_SLOTS-1:0]        alarm_slots,
    output wire                        decisions_done,
    output wire [31:0]                 last_hop,
    output wire                        hop_done_event,
    output wire                        alarm_event,
    output wire                        candidate_event,
    output wire                        late_event,
    output wire                        evt_drop,
    output wire                        busy
);

  assign m_axis_evt_tvalid = 1'b0;
  assign m_axis_evt_tdata  = 64'd0;
  assign m_axis_evt_tlast  = 1'b0;
  assign slot_state        = {(3 * NUM_SLOTS) {1'b0}};
  assign slot_held         = {NUM_SLOTS{1'b0}};
  assign alarm_slots       = {NUM_SLOTS{1'b0}};
  assign decisions_done    = 1'b0;
  assign last_hop          = 32'd0;
  assign hop_done_event    = 1'b0;
  assign alarm_event       = 1'b0;
  assign candidate_event   = 1'b0;
  assign late_event        = 1'b0;
  assign evt_drop          = 1'b0;
  assign busy              = 1'b0;

endmodule
