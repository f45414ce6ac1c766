// Bracken-RSP radix-2^2 SDF FFT core

module brk_fft_sdf #(
    parameter LOG2_SIZE = 9,
    parameter IN_W      = 16,
    parameter OUT_W     = 24
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 in_valid,
    input  wire                 in_first,
    input  wire [     IN_W-1:0] in_re,
    input  wire [     IN_W-1:0] in_im,
    output wire                 out_valid,
    output wire                 out_first,
    output wire [LOG2_SIZE-1:0] out_index,
    output wire [    OUT_W-1:0] out_re,
    output wire [    OUT_W-1:0] out_im
);

  localparam NUM_STAGES = LOG2_SIZE;
  localparam SCALE = IN_W + LOG2_SIZE - OUT_W;

  // Size the links between stages
  function integer link_width;
    input integer link;
    begin
      link_width = (link < NUM_STAGES) ? IN_W + link : OUT_W;
    end
  endfunction

  function integer link_offset;
    input integer link;
    integer lower;
    begin
      link_offset = 0;
      for (lower = 0; lower < link; lower = lower + 1) begin
        link_offset = link_offset + link_width(lower);
      end
    end
  endfunction

  localparam BUS_W = link_offset(NUM_STAGES + 1);

  wire [                NUM_STAGES:0] link_valid;
  wire [                NUM_STAGES:0] link_first;
  wire [(NUM_STAGES+1)*LOG2_SIZE-1:0] link_index;
  wire [                   BUS_W-1:0] link_re;
  wire [                   BUS_W-1:0] link_im;

  // Refuse an unsupported output width
  generate
    if (SCALE < 0 || SCALE > 1 || (SCALE == 1 && LOG2_SIZE % 2 == 0)) begin : g_bad_width
      brk_fft_sdf_out_w_must_be_in_w_plus_log2_size u_error ();
    end
  endgenerate

  // Register the input and count its points
  reg                 in_valid_reg;
  reg                 in_first_reg;
  reg [LOG2_SIZE-1:0] in_index_reg;
  reg [     IN_W-1:0] in_re_reg;
  reg [     IN_W-1:0] in_im_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_first_reg <= 1'b0;
      in_index_reg <= {LOG2_SIZE{1'b0}};
    end else begin
      in_valid_reg <= in_valid;
      in_first_reg <= in_valid & in_first;
      if (in_valid) begin
        in_index_reg <= in_first ? {LOG2_SIZE{1'b0}} : in_index_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    in_re_reg <= in_re;
    in_im_reg <= in_im;
  end

  assign link_valid[0]             = in_valid_reg;
  assign link_first[0]             = in_first_reg;
  assign link_index[LOG2_SIZE-1:0] = in_index_reg;
  assign link_re[IN_W-1:0]         = in_re_reg;
  assign link_im[IN_W-1:0]         = in_im_reg;

  // Chain the butterfly stages
  genvar stage;
  generate
    for (stage = 0; stage < NUM_STAGES; stage = stage + 1) begin : g_stage
      localparam STAGE_IN_W = link_width(stage);
      localparam STAGE_OUT_W = link_width(stage + 1);
      localparam IN_LSB = link_offset(stage);
      localparam OUT_LSB = link_offset(stage + 1);
      localparam LAST = stage == NUM_STAGES - 1;
      localparam TWIDDLE = (stage % 2 == 1) && !LAST;

      brk_fft_bf #(
          .LOG2_SIZE (LOG2_SIZE),
          .LOG2_DELAY(LOG2_SIZE - 1 - stage),
          .IN_W      (STAGE_IN_W),
          .OUT_W     (STAGE_OUT_W),
          .ROTATE    (stage % 2),
          .SCALE     (LAST ? SCALE : 0),
          .LOG2_STEP (TWIDDLE ? LOG2_SIZE + 1 - stage : 0)
      ) u_bf (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (link_valid[stage]),
          .in_first (link_first[stage]),
          .in_index (link_index[stage*LOG2_SIZE+:LOG2_SIZE]),
          .in_re    (link_re[IN_LSB+:STAGE_IN_W]),
          .in_im    (link_im[IN_LSB+:STAGE_IN_W]),
          .out_valid(link_valid[stage+1]),
          .out_first(link_first[stage+1]),
          .out_index(link_index[(stage+1)*LOG2_SIZE+:LOG2_SIZE]),
          .out_re   (link_re[OUT_LSB+:STAGE_OUT_W]),
          .out_im   (link_im[OUT_LSB+:STAGE_OUT_W])
      );
    end
  endgenerate

  // Reverse the output index
  genvar position;
  generate
    for (position = 0; position < LOG2_SIZE; position = position + 1) begin : g_reverse
      assign out_index[position] = link_index[NUM_STAGES*LOG2_SIZE+LOG2_SIZE-1-position];
    end
  endgenerate

  assign out_valid = link_valid[NUM_STAGES];
  assign out_first = link_first[NUM_STAGES];
  assign out_re    = link_re[BUS_W-1-:OUT_W];
  assign out_im    = link_im[BUS_W-1-:OUT_W];

endmodule
