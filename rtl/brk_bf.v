// Bracken-RSP beamformer and slow-time rings

module brk_bf #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        run_start,
    input  wire                                        chirp_done_valid,
    input  wire [51:0]                                 chirp_done_desc,
    output wire                                        cv_rd_en,
    output wire [$clog2(2*NUM_TX*SAMPLES_PER_RAMP)-1:0] cv_rd_addr,
    input  wire [47:0]                                 cv_rd_data,
    output wire                                        swap_req,
    input  wire                                        swap_ack,
    input  wire [26*NUM_SLOTS-1:0]                     track_table,
    input  wire                                        stft_read_done,
    input  wire                                        cen_valid,
    input  wire [3:0]                                  cen_slot,
    input  wire [7:0]                                  cen_gen,
    input  wire [7:0]                                  cen_value,
    input  wire                                        cen_done,
    output wire                                        sample_valid,
    output wire                                        sample_last,
    output wire                                        sample_gap,
    input  wire                                        ring_rd_en,
    input  wire [$clog2(NUM_SLOTS)+6:0]                ring_rd_addr,
    output wire [48:0]                                 ring_rd_data,
    output wire                                        hop_valid,
    output wire [31:0]                                 hop_hop,
    output wire [3:0]                                  hop_clip,
    output wire [58*NUM_SLOTS-1:0]                     slot_info,
    output wire                                        obs_ring_valid,
    output wire [$clog2(NUM_SLOTS)+6:0]                obs_ring_addr,
    output wire [48:0]                                 obs_ring_data,
    output wire                                        busy
);

  assign cv_rd_en     = 1'b0;
  assign cv_rd_addr   = {$clog2(2 * NUM_TX * SAMPLES_PER_RAMP) {1'b0}};
  assign swap_req     = 1'b0;
  assign sample_valid = 1'b0;
  assign sample_last  = 1'b0;
  assign sample_gap   = 1'b0;
  assign ring_rd_data = 49'd0;
  assign hop_valid    = 1'b0;
  assign hop_hop      = 32'd0;
  assign hop_clip     = 4'd0;
  assign slot_info    = {(58 * NUM_SLOTS) {1'b0}};
  assign obs_ring_valid = 1'b0;
  assign obs_ring_addr  = {($clog2(NUM_SLOTS) + 7) {1'b0}};
  assign obs_ring_data  = 49'd0;
  assign busy         = 1'b0;

endmodule
