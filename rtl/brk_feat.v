// Bracken-RSP feature extraction and spectrogram stream

module brk_feat #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        run_start,
    input  wire                        hop_evt_valid,
    input  wire                        hop_evt_start,
    input  wire [196+17*NUM_SLOTS-1:0] hop_evt_cfg,
    input  wire                        col_bin_valid,
    input  wire [31:0]                 col_bin_data,
    input  wire [6:0]                  col_bin_index,
    input  wire                        col_done_valid,
    input  wire [81:0]                 col_info,
    output wire                        col_rd_en,
    output wire [1:0]                  col_rd_bank,
    output wire [6:0]                  col_rd_addr,
    input  wire [31:0]                 col_rd_data,
    output wire                        col_release,
    output wire                        feat_valid,
    output wire [179:0]                feat_data,
    output wire                        cen_valid,
    output wire [3:0]                  cen_slot,
    output wire [7:0]                  cen_gen,
    output wire [7:0]                  cen_value,
    output wire                        cen_done,
    output wire                        m_axis_spec_tvalid,
    input  wire                        m_axis_spec_tready,
    output wire [31:0]                 m_axis_spec_tdata,
    output wire                        m_axis_spec_tlast,
    output wire                        spec_drop,
    output wire                        busy
);

  assign col_rd_en          = 1'b0;
  assign col_rd_bank        = 2'd0;
  assign col_rd_addr        = 7'd0;
  assign col_release        = 1'b0;
  assign feat_valid         = 1'b0;
  assign feat_data          = 180'd0;
  assign cen_valid          = 1'b0;
  assign cen_slot           = 4'd0;
  assign cen_gen            = 8'd0;
  assign cen_value          = 8'd0;
  assign cen_done           = 1'b0;
  assign m_axis_spec_tvalid = 1'b0;
  assign m_axis_spec_tdata  = 32'd0;
  assign m_axis_spec_tlast  = 1'b0;
  assign spec_drop          = 1'b0;
  assign busy               = 1'b0;

endmodule
