// Bracken-RSP range FFT

module brk_rfft #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              in_valid,
    input  wire [31:0]                       in_data,
    input  wire                              in_first,
    input  wire                              in_frame,
    input  wire                              in_last,
    output wire                              prof_valid,
    output wire [47:0]                       prof_data,
    output wire [$clog2(SAMPLES_PER_RAMP)-2:0]   prof_bin,
    output wire                              prof_lane,
    output wire                              prof_frame,
    output wire                              prof_first,
    output wire                              prof_last,
    output wire                              busy
);

  assign prof_valid = 1'b0;
  assign prof_data  = 48'd0;
  assign prof_bin   = {($clog2(SAMPLES_PER_RAMP) - 1) {1'b0}};
  assign prof_lane  = 1'b0;
  assign prof_frame = 1'b0;
  assign prof_first = 1'b0;
  assign prof_last  = 1'b0;
  assign busy       = 1'b0;

endmodule
