// Bracken-RSP clutter filter

module brk_clutter #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        run_start,
    input  wire                                        desc_valid,
    input  wire [51:0]                                 desc_data,
    input  wire                                        prof_valid,
    input  wire [47:0]                                 prof_data,
    input  wire [$clog2(SAMPLES_PER_RAMP)-2:0]         prof_bin,
    input  wire                                        prof_lane,
    input  wire                                        prof_frame,
    input  wire                                        prof_first,
    input  wire                                        prof_last,
    output wire                                        chirp_done_valid,
    output wire [51:0]                                 chirp_done_desc,
    input  wire                                        bf_cv_rd_en,
    input  wire [$clog2(2*NUM_TX*SAMPLES_PER_RAMP)-1:0] bf_cv_rd_addr,
    input  wire                                        trk_cv_rd_en,
    input  wire [$clog2(2*NUM_TX*SAMPLES_PER_RAMP)-1:0] trk_cv_rd_addr,
    output wire [47:0]                                 cv_rd_data,
    input  wire                                        hp_rd_en,
    input  wire                                        hp_rd_bank,
    input  wire [$clog2(SAMPLES_PER_RAMP)-2:0]         hp_rd_addr,
    output wire [55:0]                                 hp_rd_data,
    output wire                                        hp_done_valid,
    output wire [31:0]                                 hp_done_hop,
    output wire                                        hp_done_last_gap,
    output wire                                        obs_cv_valid,
    output wire [$clog2(2*NUM_TX*SAMPLES_PER_RAMP)-1:0] obs_cv_addr,
    output wire [47:0]                                 obs_cv_data,
    output wire                                        obs_hp_valid,
    output wire                                        obs_hp_bank,
    output wire [$clog2(SAMPLES_PER_RAMP)-2:0]         obs_hp_addr,
    output wire [55:0]                                 obs_hp_data,
    output wire                                        busy
);

  assign chirp_done_valid = 1'b0;
  assign chirp_done_desc  = 52'd0;
  assign cv_rd_data       = 48'd0;
  assign hp_rd_data       = 56'd0;
  assign hp_done_valid    = 1'b0;
  assign hp_done_hop      = 32'd0;
  assign hp_done_last_gap = 1'b0;
  assign obs_cv_valid     = 1'b0;
  assign obs_cv_addr      = {$clog2(2 * NUM_TX * SAMPLES_PER_RAMP) {1'b0}};
  assign obs_cv_data      = 48'd0;
  assign obs_hp_valid     = 1'b0;
  assign obs_hp_bank      = 1'b0;
  assign obs_hp_addr      = {($clog2(SAMPLES_PER_RAMP) - 1) {1'b0}};
  assign obs_hp_data      = 56'd0;
  assign busy             = 1'b0;

endmodule
