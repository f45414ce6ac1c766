// Bracken-RSP spectrogram column engine

module brk_stft #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         hop_evt_valid,
    input  wire                         hop_evt_start,
    input  wire [196+17*NUM_SLOTS-1:0]  hop_evt_cfg,
    input  wire                         bf_hop_valid,
    input  wire [31:0]                  bf_hop_hop,
    input  wire [3:0]                   bf_hop_clip,
    input  wire [58*NUM_SLOTS-1:0]      bf_slot_info,
    output wire                         ring_rd_en,
    output wire [$clog2(NUM_SLOTS)+6:0] ring_rd_addr,
    input  wire [48:0]                  ring_rd_data,
    output wire                         read_done,
    output wire                         col_bin_valid,
    output wire [31:0]                  col_bin_data,
    output wire [6:0]                   col_bin_index,
    output wire                         col_done_valid,
    output wire [81:0]                  col_info,
    input  wire                         col_rd_en,
    input  wire [1:0]                   col_rd_bank,
    input  wire [6:0]                   col_rd_addr,
    output wire [31:0]                  col_rd_data,
    input  wire                         col_release,
    output wire                         busy
);

  assign ring_rd_en     = 1'b0;
  assign ring_rd_addr   = {($clog2(NUM_SLOTS) + 7) {1'b0}};
  assign read_done      = 1'b0;
  assign col_bin_valid  = 1'b0;
  assign col_bin_data   = 32'd0;
  assign col_bin_index  = 7'd0;
  assign col_done_valid = 1'b0;
  assign col_info       = 82'd0;
  assign col_rd_data    = 32'd0;
  assign busy           = 1'b0;

endmodule
