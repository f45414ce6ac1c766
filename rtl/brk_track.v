// Bracken-RSP tracker and track table

module brk_track #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        hop_evt_valid,
    input  wire                                        hop_evt_start,
    input  wire [31:0]                                 hop_evt_hop,
    input  wire                                        hop_evt_last_gap,
    input  wire [196+17*NUM_SLOTS-1:0]                 hop_evt_cfg,
    input  wire                                        swap_req,
    output wire                                        swap_ack,
    output wire [26*NUM_SLOTS-1:0]                     track_table,
    input  wire                                        bf_sample_valid,
    input  wire                                        bf_sample_last,
    input  wire                                        bf_sample_gap,
    output wire                                        cv_release,
    output wire                                        trk_cv_rd_en,
    output wire [$clog2(2*NUM_TX*SAMPLES_PER_RAMP)-1:0] trk_cv_rd_addr,
    input  wire [47:0]                                 cv_rd_data,
    output wire                                        hp_rd_en,
    output wire                                        hp_rd_bank,
    output wire [$clog2(SAMPLES_PER_RAMP)-2:0]         hp_rd_addr,
    input  wire [55:0]                                 hp_rd_data,
    input  wire                                        hp_done_valid,
    input  wire [31:0]                                 hp_done_hop,
    input  wire                                        hp_done_last_gap,
    output wire [1:0]                                  hp_bank_busy,
    input  wire [NUM_SLOTS-1:0]                        slot_held,
    input  wire                                        decisions_done,
    output wire                                        busy
);

  assign swap_ack       = 1'b0;
  assign track_table    = {(26 * NUM_SLOTS) {1'b0}};
  assign cv_release     = 1'b0;
  assign trk_cv_rd_en   = 1'b0;
  assign trk_cv_rd_addr = {$clog2(2 * NUM_TX * SAMPLES_PER_RAMP) {1'b0}};
  assign hp_rd_en       = 1'b0;
  assign hp_rd_bank     = 1'b0;
  assign hp_rd_addr     = {($clog2(SAMPLES_PER_RAMP) - 1) {1'b0}};
  assign hp_bank_busy   = 2'b00;
  assign busy           = 1'b0;

endmodule
