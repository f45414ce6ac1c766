// Bracken-RSP register file

module brk_regs #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [11:0]                 s_apb_paddr,
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [31:0]                 s_apb_pwdata,
    input  wire [3:0]                  s_apb_pstrb,
    input  wire [2:0]                  s_apb_pprot,
    output wire [31:0]                 s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr,
    output wire                        run,
    output wire                        run_start,
    output wire [43:0]                 chirp_cfg,
    output wire [196+17*NUM_SLOTS-1:0] hop_cfg,
    input  wire                        cfg_load,
    input  wire                        pipeline_busy,
    input  wire [31:0]                 hop_number,
    input  wire                        anchored,
    input  wire [31:0]                 last_hop,
    input  wire [11:0]                 err_event,
    input  wire                        hop_done_event,
    input  wire                        alarm_event,
    input  wire                        candidate_event,
    input  wire [NUM_SLOTS-1:0]        alarm_slots,
    input  wire [26*NUM_SLOTS-1:0]     track_table,
    input  wire [3*NUM_SLOTS-1:0]      slot_event_state,
    input  wire [NUM_SLOTS-1:0]        slot_held,
    output wire                        irq
);

  assign s_apb_prdata  = 32'd0;
  assign s_apb_pready  = 1'b0;
  assign s_apb_pslverr = 1'b0;
  assign run           = 1'b0;
  assign run_start     = 1'b0;
  assign chirp_cfg     = {44{1'b0}};
  assign hop_cfg       = {(196 + 17 * NUM_SLOTS) {1'b0}};
  assign irq           = 1'b0;

endmodule
