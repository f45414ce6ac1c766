// Bracken-RSP column input energy and shift

module brk_stft_energy (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire        in_first,
    input  wire        in_last,
    input  wire [15:0] sample_re,
    input  wire [15:0] sample_im,
    output wire [ 3:0] shift
);

  localparam WORD_W = 16;
  localparam BYTE_W = 8;
  localparam SHIFT_W = 4;
  localparam ACC_W = 24;
  localparam CROSS_SHIFT = 9;
  localparam MIDDLE_SHIFT = 7;
  localparam TOP_DROP = 8;
  localparam TOP_USED = 15;

  // Input energy: partial squares from 8-bit halves, x = 256 h + l
  reg         [         1:0] energy_valid_reg;
  reg         [         1:0] energy_first_reg;
  reg         [         4:0] energy_last_reg;
  wire signed [    BYTE_W:0] high_re;
  wire signed [    BYTE_W:0] high_im;
  wire signed [    BYTE_W:0] low_re;
  wire signed [    BYTE_W:0] low_im;
  wire signed [2*BYTE_W-1:0] high_sq_re;
  wire signed [2*BYTE_W-1:0] high_sq_im;
  wire signed [2*BYTE_W-1:0] cross_re;
  wire signed [2*BYTE_W-1:0] cross_im;
  wire signed [2*BYTE_W-1:0] low_sq_re;
  wire signed [2*BYTE_W-1:0] low_sq_im;
  reg         [2*BYTE_W-1:0] high_sq_re_reg;
  reg         [2*BYTE_W-1:0] high_sq_im_reg;
  reg signed  [2*BYTE_W-1:0] cross_re_reg;
  reg signed  [2*BYTE_W-1:0] cross_im_reg;
  reg         [2*BYTE_W-1:0] low_sq_re_reg;
  reg         [2*BYTE_W-1:0] low_sq_im_reg;

  assign high_re = $signed({sample_re[WORD_W-1], sample_re[WORD_W-1:BYTE_W]});
  assign high_im = $signed({sample_im[WORD_W-1], sample_im[WORD_W-1:BYTE_W]});
  assign low_re = $signed({1'b0, sample_re[BYTE_W-1:0]});
  assign low_im = $signed({1'b0, sample_im[BYTE_W-1:0]});
  assign high_sq_re = high_re * high_re;
  assign high_sq_im = high_im * high_im;
  assign cross_re = high_re * low_re;
  assign cross_im = high_im * low_im;
  assign low_sq_re = low_re * low_re;
  assign low_sq_im = low_im * low_im;

  always @(posedge clk) begin
    if (!rst_n) begin
      energy_valid_reg <= 2'd0;
      energy_first_reg <= 2'd0;
      energy_last_reg  <= 5'd0;
    end else begin
      energy_valid_reg <= {energy_valid_reg[0], in_valid};
      energy_first_reg <= {energy_first_reg[0], in_first};
      energy_last_reg  <= {energy_last_reg[3:0], in_valid & in_last};
    end
  end

  always @(posedge clk) begin
    high_sq_re_reg <= $unsigned(high_sq_re);
    high_sq_im_reg <= $unsigned(high_sq_im);
    cross_re_reg   <= cross_re;
    cross_im_reg   <= cross_im;
    low_sq_re_reg  <= $unsigned(low_sq_re);
    low_sq_im_reg  <= $unsigned(low_sq_im);
  end

  // Add the real and imaginary terms of equal weight
  reg [2*BYTE_W:0] high_pair_reg;
  reg signed [2*BYTE_W:0] cross_pair_reg;
  reg [2*BYTE_W:0] low_pair_reg;

  always @(posedge clk) begin
    high_pair_reg <= {1'b0, high_sq_re_reg} + {1'b0, high_sq_im_reg};
    cross_pair_reg <= $signed(
        {cross_re_reg[2*BYTE_W-1], cross_re_reg}
    ) + $signed(
        {cross_im_reg[2*BYTE_W-1], cross_im_reg}
    );
    low_pair_reg <= {1'b0, low_sq_re_reg} + {1'b0, low_sq_im_reg};
  end

  // Accumulate each weight over the column
  reg [ACC_W-1:0] high_acc_reg;
  reg signed [ACC_W-1:0] cross_acc_reg;
  reg [ACC_W-1:0] low_acc_reg;

  always @(posedge clk) begin
    if (energy_valid_reg[1]) begin
      high_acc_reg <= (energy_first_reg[1] ? {ACC_W{1'b0}} : high_acc_reg) +
          {{(ACC_W - 2 * BYTE_W - 1) {1'b0}}, high_pair_reg};
      cross_acc_reg <= (energy_first_reg[1] ? $signed(
          {ACC_W{1'b0}}
      ) : cross_acc_reg) + $signed(
          {{(ACC_W - 2 * BYTE_W - 1) {cross_pair_reg[2*BYTE_W]}}, cross_pair_reg}
      );
      low_acc_reg <= (energy_first_reg[1] ? {ACC_W{1'b0}} : low_acc_reg) +
          {{(ACC_W - 2 * BYTE_W - 1) {1'b0}}, low_pair_reg};
    end
  end

  // Join the low and cross sums into floor(E_in / 2^16) in two steps
  // E_in = 2^16 high + 2^9 cross + low, and the cross sum may be negative.
  reg signed [ACC_W-1:0] middle_reg;
  reg [ACC_W-1:0] high_hold_reg;
  reg [ACC_W-1:0] energy_top_reg;

  always @(posedge clk) begin
    if (energy_last_reg[2]) begin
      middle_reg <= cross_acc_reg + $signed(
          {{CROSS_SHIFT{1'b0}}, low_acc_reg[ACC_W-1:CROSS_SHIFT]}
      );
      high_hold_reg <= high_acc_reg;
    end
    if (energy_last_reg[3]) begin
      energy_top_reg <= high_hold_reg +
          $unsigned({{MIDDLE_SHIFT{middle_reg[ACC_W-1]}}, middle_reg[ACC_W-1:MIDDLE_SHIFT]});
    end
  end

  // Find the column shift, the bit length of E_in / 2^24
  reg [SHIFT_W-1:0] top_length;
  reg [SHIFT_W-1:0] pending_shift_reg;

  integer top_bit;
  always @(*) begin
    top_length = {SHIFT_W{1'b0}};
    for (top_bit = 0; top_bit < TOP_USED; top_bit = top_bit + 1) begin
      if (energy_top_reg[TOP_DROP+top_bit]) top_length = top_bit[SHIFT_W-1:0] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (energy_last_reg[4]) pending_shift_reg <= top_length;
  end

  assign shift = pending_shift_reg;

endmodule
