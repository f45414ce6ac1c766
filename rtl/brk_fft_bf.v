// Bracken-RSP FFT butterfly stage

module brk_fft_bf #(
    parameter LOG2_SIZE  = 9,
    parameter LOG2_DELAY = 8,
    parameter IN_W       = 16,
    parameter OUT_W      = 17,
    parameter ROTATE     = 0,
    parameter SCALE      = 0,
    parameter LOG2_STEP  = 0
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 in_valid,
    input  wire                 in_first,
    input  wire [LOG2_SIZE-1:0] in_index,
    input  wire [     IN_W-1:0] in_re,
    input  wire [     IN_W-1:0] in_im,
    output wire                 out_valid,
    output wire                 out_first,
    output wire [LOG2_SIZE-1:0] out_index,
    output wire [    OUT_W-1:0] out_re,
    output wire [    OUT_W-1:0] out_im
);

  localparam DELAY = 1 << LOG2_DELAY;
  localparam USE_RAM = DELAY >= 128;
  localparam READ_AHEAD = 2;
  localparam SUM_W = IN_W + 1;
  localparam WORD_W = 2 * SUM_W;

  // Choose butterfly or pass
  wire                 butterfly;
  wire [    SUM_W-1:0] delay_re;
  wire [    SUM_W-1:0] delay_im;
  wire [   WORD_W-1:0] delay_word;
  wire [   WORD_W-1:0] delay_in;
  wire [    SUM_W-1:0] result_re;
  wire [    SUM_W-1:0] result_im;

  wire                 delayed_valid;
  wire                 delayed_first;
  wire [LOG2_SIZE-1:0] delayed_index;

  assign butterfly = in_valid & in_index[LOG2_DELAY];
  assign delay_re  = delay_word[SUM_W-1:0];
  assign delay_im  = delay_word[WORD_W-1:SUM_W];

  generate
    if (SCALE == 0) begin : g_full
      wire             rotate;
      wire [SUM_W-1:0] x_re;
      wire [SUM_W-1:0] x_im;
      wire [SUM_W-1:0] sum_re;
      wire [SUM_W-1:0] diff_re;
      wire [SUM_W-1:0] plus_im;
      wire [SUM_W-1:0] minus_im;

      // Multiply the input by -j in the fourth quarter
      if (ROTATE != 0) begin : g_rotate
        assign rotate = in_index[LOG2_DELAY+1] & in_index[LOG2_DELAY];
      end else begin : g_plain
        assign rotate = 1'b0;
      end

      assign x_re = rotate ? {in_im[IN_W-1], in_im} : {in_re[IN_W-1], in_re};
      assign x_im = rotate ? {in_re[IN_W-1], in_re} : {in_im[IN_W-1], in_im};

      assign sum_re = delay_re + x_re;
      assign diff_re = delay_re - x_re;
      assign plus_im = delay_im + x_im;
      assign minus_im = delay_im - x_im;

      assign delay_in = butterfly ? (rotate ? {plus_im, diff_re} : {minus_im, diff_re}) :
          {x_im, x_re};
      assign result_re = butterfly ? sum_re : delay_re;
      assign result_im = butterfly ? (rotate ? minus_im : plus_im) : delay_im;
    end else begin : g_half
      // Keep the halved value above its dropped bit
      wire [IN_W-1:0] first_re;
      wire [IN_W-1:0] first_im;
      wire [IN_W-1:0] sum_re;
      wire [IN_W-1:0] sum_im;
      wire [IN_W-1:0] diff_re;
      wire [IN_W-1:0] diff_im;
      wire            odd_re;
      wire            odd_im;

      assign first_re = delay_re[SUM_W-1:1];
      assign first_im = delay_im[SUM_W-1:1];

      // Halve the sum and difference without a wide adder
      assign sum_re = {first_re[IN_W-1], first_re[IN_W-1:1]} + {in_re[IN_W-1], in_re[IN_W-1:1]} +
          {{(IN_W - 1) {1'b0}}, first_re[0] & in_re[0]};
      assign sum_im = {first_im[IN_W-1], first_im[IN_W-1:1]} + {in_im[IN_W-1], in_im[IN_W-1:1]} +
          {{(IN_W - 1) {1'b0}}, first_im[0] & in_im[0]};
      assign diff_re = {first_re[IN_W-1], first_re[IN_W-1:1]} + ~{in_re[IN_W-1], in_re[IN_W-1:1]} +
          {{(IN_W - 1) {1'b0}}, first_re[0] | ~in_re[0]};
      assign diff_im = {first_im[IN_W-1], first_im[IN_W-1:1]} + ~{in_im[IN_W-1], in_im[IN_W-1:1]} +
          {{(IN_W - 1) {1'b0}}, first_im[0] | ~in_im[0]};
      assign odd_re = first_re[0] ^ in_re[0];
      assign odd_im = first_im[0] ^ in_im[0];

      assign delay_in = butterfly ? {diff_im, odd_im, diff_re, odd_re} : {in_im, 1'b0, in_re, 1'b0};
      assign result_re = butterfly ? {sum_re, odd_re} : delay_re;
      assign result_im = butterfly ? {sum_im, odd_im} : delay_im;
    end
  endgenerate

  // Delay the words
  generate
    if (USE_RAM) begin : g_ram
      reg     [LOG2_DELAY-1:0] pointer_reg;
      reg                      write_en_reg;
      reg     [LOG2_DELAY-1:0] write_addr_reg;
      reg     [    WORD_W-1:0] write_data_reg;
      reg     [READ_AHEAD-1:0] valid_pipe_reg;
      reg     [READ_AHEAD-1:0] first_pipe_reg;
      reg     [ LOG2_SIZE-1:0] index_pipe_reg [0:READ_AHEAD-1];
      wire                     ahead_valid;
      wire                     ahead_first;
      wire    [ LOG2_SIZE-1:0] ahead_index;
      wire    [LOG2_DELAY-1:0] read_addr;
      integer                  position;

      // Read the word that leaves in two cycles
      brk_fft_tag #(
          .LOG2_SIZE(LOG2_SIZE),
          .DELAY    (DELAY - READ_AHEAD)
      ) u_tag (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_first (in_valid & in_first),
          .out_valid(ahead_valid),
          .out_first(ahead_first),
          .out_index(ahead_index)
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_pipe_reg <= {READ_AHEAD{1'b0}};
          first_pipe_reg <= {READ_AHEAD{1'b0}};
        end else begin
          valid_pipe_reg <= {valid_pipe_reg[READ_AHEAD-2:0], ahead_valid};
          first_pipe_reg <= {first_pipe_reg[READ_AHEAD-2:0], ahead_first};
        end
      end

      always @(posedge clk) begin
        index_pipe_reg[0] <= ahead_index;
        for (position = 1; position < READ_AHEAD; position = position + 1) begin
          index_pipe_reg[position] <= index_pipe_reg[position-1];
        end
      end

      assign delayed_valid = valid_pipe_reg[READ_AHEAD-1];
      assign delayed_first = first_pipe_reg[READ_AHEAD-1];
      assign delayed_index = index_pipe_reg[READ_AHEAD-1];

      // Register the write, which moves the read three words ahead
      always @(posedge clk) begin
        if (!rst_n) begin
          pointer_reg  <= {LOG2_DELAY{1'b0}};
          write_en_reg <= 1'b0;
        end else begin
          pointer_reg  <= pointer_reg + 1'b1;
          write_en_reg <= in_valid;
        end
      end

      always @(posedge clk) begin
        write_addr_reg <= pointer_reg;
        write_data_reg <= delay_in;
      end

      assign read_addr = pointer_reg + READ_AHEAD[LOG2_DELAY-1:0];

      brk_ram_1r1w #(
          .DEPTH(DELAY),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (write_en_reg),
          .wr_addr(write_addr_reg),
          .wr_data(write_data_reg),
          .rd_en  (ahead_valid),
          .rd_addr(read_addr),
          .rd_data(delay_word)
      );
    end else begin : g_flops
      reg     [WORD_W-1:0] line_reg [0:DELAY-1];
      wire                 shift;
      integer              position;

      brk_fft_tag #(
          .LOG2_SIZE(LOG2_SIZE),
          .DELAY    (DELAY)
      ) u_tag (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_first (in_valid & in_first),
          .out_valid(delayed_valid),
          .out_first(delayed_first),
          .out_index(delayed_index)
      );

      // Shift only while a frame is inside
      assign shift = in_valid | delayed_valid;

      always @(posedge clk) begin
        if (shift) begin
          line_reg[0] <= delay_in;
          for (position = 1; position < DELAY; position = position + 1) begin
            line_reg[position] <= line_reg[position-1];
          end
        end
      end

      assign delay_word = line_reg[DELAY-1];
    end
  endgenerate

  // Register the result
  reg                 stage_valid_reg;
  reg                 stage_first_reg;
  reg [LOG2_SIZE-1:0] stage_index_reg;
  reg [    OUT_W-1:0] stage_re_reg;
  reg [    OUT_W-1:0] stage_im_reg;

  generate
    if (SCALE == 0) begin : g_out_full
      always @(posedge clk) begin
        if (!rst_n) begin
          stage_valid_reg <= 1'b0;
          stage_first_reg <= 1'b0;
        end else begin
          stage_valid_reg <= delayed_valid;
          stage_first_reg <= delayed_first;
        end
      end

      always @(posedge clk) begin
        stage_index_reg <= delayed_index;
        stage_re_reg    <= result_re;
        stage_im_reg    <= result_im;
      end
    end else begin : g_out_half
      reg                 half_valid_reg;
      reg                 half_first_reg;
      reg [LOG2_SIZE-1:0] half_index_reg;
      reg [    SUM_W-1:0] half_re_reg;
      reg [    SUM_W-1:0] half_im_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          half_valid_reg  <= 1'b0;
          half_first_reg  <= 1'b0;
          stage_valid_reg <= 1'b0;
          stage_first_reg <= 1'b0;
        end else begin
          half_valid_reg  <= delayed_valid;
          half_first_reg  <= delayed_first;
          stage_valid_reg <= half_valid_reg;
          stage_first_reg <= half_first_reg;
        end
      end

      // Round the halved value to even
      always @(posedge clk) begin
        half_index_reg <= delayed_index;
        half_re_reg <= result_re;
        half_im_reg <= result_im;
        stage_index_reg <= half_index_reg;
        stage_re_reg    <= half_re_reg[SUM_W-1:1] +
            {{(OUT_W - 1) {1'b0}}, half_re_reg[0] & half_re_reg[1]};
        stage_im_reg    <= half_im_reg[SUM_W-1:1] +
            {{(OUT_W - 1) {1'b0}}, half_im_reg[0] & half_im_reg[1]};
      end
    end
  endgenerate

  // Apply the twiddle after the second butterfly of a step
  generate
    if (LOG2_STEP > 0) begin : g_twiddle
      brk_fft_twiddle #(
          .LOG2_SIZE(LOG2_SIZE),
          .LOG2_STEP(LOG2_STEP),
          .WIDTH    (OUT_W)
      ) u_twiddle (
          .clk       (clk),
          .rst_n     (rst_n),
          .next_local(delayed_index[LOG2_STEP-1:0]),
          .in_valid  (stage_valid_reg),
          .in_first  (stage_first_reg),
          .in_index  (stage_index_reg),
          .in_re     (stage_re_reg),
          .in_im     (stage_im_reg),
          .out_valid (out_valid),
          .out_first (out_first),
          .out_index (out_index),
          .out_re    (out_re),
          .out_im    (out_im)
      );
    end else begin : g_direct
      assign out_valid = stage_valid_reg;
      assign out_first = stage_first_reg;
      assign out_index = stage_index_reg;
      assign out_re    = stage_re_reg;
      assign out_im    = stage_im_reg;
    end
  endgenerate

endmodule
