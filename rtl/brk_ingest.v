// Bracken-RSP ADC ingest

module brk_ingest #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        adc_valid,
    input  wire [47:0]                 adc_data,
    input  wire                        adc_ramp_start,
    input  wire                        adc_tx_index,
    input  wire                        run,
    input  wire                        run_start,
    input  wire [43:0]                 chirp_cfg,
    input  wire [196+17*NUM_SLOTS-1:0] hop_cfg,
    output wire                        cfg_load,
    output wire [31:0]                 hop_number,
    output wire                        anchored,
    output wire                        rd_valid,
    output wire [31:0]                 rd_data,
    output wire                        rd_first,
    output wire                        rd_frame,
    output wire                        rd_last,
    output wire                        desc_valid,
    output wire [51:0]                 desc_data,
    output wire                        hop_evt_valid,
    output wire                        hop_evt_start,
    output wire [31:0]                 hop_evt_hop,
    output wire                        hop_evt_last_gap,
    output wire [196+17*NUM_SLOTS-1:0] hop_evt_cfg,
    input  wire                        cv_release,
    input  wire [1:0]                  hp_bank_busy,
    output wire [8:0]                  ingest_err,
    output wire                        busy
);

  assign cfg_load         = 1'b0;
  assign hop_number       = 32'd0;
  assign anchored         = 1'b0;
  assign rd_valid         = 1'b0;
  assign rd_data          = 32'd0;
  assign rd_first         = 1'b0;
  assign rd_frame         = 1'b0;
  assign rd_last          = 1'b0;
  assign desc_valid       = 1'b0;
  assign desc_data        = 52'd0;
  assign hop_evt_valid    = 1'b0;
  assign hop_evt_start    = 1'b0;
  assign hop_evt_hop      = 32'd0;
  assign hop_evt_last_gap = 1'b0;
  assign hop_evt_cfg      = {(196 + 17 * NUM_SLOTS) {1'b0}};
  assign ingest_err       = 9'd0;
  assign busy             = 1'b0;

endmodule
