// Bracken-RSP beamformer multiply-accumulate

module brk_bf_mac #(
    parameter TAG_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire             in_first,
    input  wire             in_last,
    input  wire [TAG_W-1:0] in_tag,
    input  wire [     31:0] in_coef,
    input  wire [     47:0] in_data,
    output reg              out_valid,
    output reg  [TAG_W-1:0] out_tag,
    output reg  [     47:0] out_sample
);

  localparam PART_W = 24;
  localparam COEF_W = 16;
  localparam HALF_W = 12;
  localparam LOW_PROD = HALF_W + COEF_W + 1;
  localparam HIGH_PROD = HALF_W + COEF_W;
  localparam [PART_W+1:0] NEGATE_BOTH = 2;
  localparam ACC_W = 48;
  localparam SHIFT = 17;
  localparam [PART_W-1:0] POS_LIMIT = 24'h7F_FFFF;
  localparam [PART_W-1:0] NEG_LIMIT = 24'h80_0000;

  // Step flags along the pipeline
  reg [2:0] valid_reg;
  reg [2:0] first_reg;
  reg [2:0] last_reg;
  reg [TAG_W-1:0] tag_1_reg;
  reg [TAG_W-1:0] tag_2_reg;
  reg [TAG_W-1:0] tag_3_reg;
  reg [TAG_W-1:0] tag_4_reg;
  reg [TAG_W-1:0] tag_5_reg;
  reg result_valid_reg;
  reg round_valid_reg;

  // Partial products of the coefficient and the data halves
  reg signed [LOW_PROD-1:0] rr_low_reg;
  reg signed [HIGH_PROD-1:0] rr_high_reg;
  reg signed [LOW_PROD-1:0] ii_low_reg;
  reg signed [HIGH_PROD-1:0] ii_high_reg;
  reg signed [LOW_PROD-1:0] ri_low_reg;
  reg signed [HIGH_PROD-1:0] ri_high_reg;
  reg signed [LOW_PROD-1:0] ir_low_reg;
  reg signed [HIGH_PROD-1:0] ir_high_reg;

  // Term in a low field with its carries and a high field
  reg [PART_W+1:0] term_re_low_reg;
  reg [PART_W+1:0] term_im_low_reg;
  reg [PART_W-1:0] term_re_high_reg;
  reg [PART_W-1:0] term_im_high_reg;

  // Term high field with the carries, and the accumulator low part
  reg [PART_W-1:0] term_re_top_reg;
  reg [PART_W-1:0] term_im_top_reg;
  reg [PART_W-1:0] acc_re_low_reg;
  reg [PART_W-1:0] acc_im_low_reg;
  reg acc_re_carry_reg;
  reg acc_im_carry_reg;

  // Accumulator high part and the finished sum
  reg [PART_W-1:0] acc_re_high_reg;
  reg [PART_W-1:0] acc_im_high_reg;
  reg [ACC_W-1:0] sum_re_reg;
  reg [ACC_W-1:0] sum_im_reg;

  // Rounded low part with carry
  reg [PART_W:0] round_re_low_reg;
  reg [PART_W:0] round_im_low_reg;
  reg [ACC_W-PART_W-SHIFT-1:0] round_re_high_reg;
  reg [ACC_W-PART_W-SHIFT-1:0] round_im_high_reg;

  wire signed [COEF_W-1:0] coef_re;
  wire signed [COEF_W-1:0] coef_im;
  wire [PART_W-1:0] data_re;
  wire [PART_W-1:0] data_im;
  wire signed [COEF_W-1:0] re_low;
  wire signed [COEF_W-1:0] re_high;
  wire signed [COEF_W-1:0] im_low;
  wire signed [COEF_W-1:0] im_high;
  wire [PART_W-1:0] rr_low_field;
  wire [PART_W-1:0] rr_high_field;
  wire [PART_W-1:0] ii_low_field;
  wire [PART_W-1:0] ii_high_field;
  wire [PART_W-1:0] ri_low_field;
  wire [PART_W-1:0] ri_high_field;
  wire [PART_W-1:0] ir_low_field;
  wire [PART_W-1:0] ir_high_field;
  wire [PART_W-1:0] rr_low_top;
  wire [PART_W-1:0] rr_high_top;
  wire [PART_W-1:0] ii_low_top;
  wire [PART_W-1:0] ii_high_top;
  wire [PART_W-1:0] ri_low_top;
  wire [PART_W-1:0] ri_high_top;
  wire [PART_W-1:0] ir_low_top;
  wire [PART_W-1:0] ir_high_top;
  wire [PART_W:0] acc_re_low_next;
  wire [PART_W:0] acc_im_low_next;
  wire [PART_W-1:0] acc_re_high_next;
  wire [PART_W-1:0] acc_im_high_next;
  wire re_round_up;
  wire im_round_up;
  wire [ACC_W-PART_W-SHIFT-1:0] re_high_final;
  wire [ACC_W-PART_W-SHIFT-1:0] im_high_final;
  wire re_fits;
  wire im_fits;

  // Control flags
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg        <= 3'd0;
      result_valid_reg <= 1'b0;
      round_valid_reg  <= 1'b0;
      out_valid        <= 1'b0;
    end else begin
      valid_reg        <= {valid_reg[1:0], in_valid};
      result_valid_reg <= valid_reg[2] & last_reg[2];
      round_valid_reg  <= result_valid_reg;
      out_valid        <= round_valid_reg;
    end
  end

  always @(posedge clk) begin
    first_reg <= {first_reg[1:0], in_first};
    last_reg  <= {last_reg[1:0], in_last};
    tag_1_reg <= in_tag;
    tag_2_reg <= tag_1_reg;
    tag_3_reg <= tag_2_reg;
    tag_4_reg <= tag_3_reg;
    tag_5_reg <= tag_4_reg;
    out_tag   <= tag_5_reg;
  end

  // Split each data part so that no multiplier exceeds 16 x 16
  assign data_re = in_data[PART_W-1:0];
  assign data_im = in_data[2*PART_W-1:PART_W];
  assign coef_re = $signed(in_coef[COEF_W-1:0]);
  assign coef_im = $signed(in_coef[2*COEF_W-1:COEF_W]);
  assign re_low  = $signed({{(COEF_W - HALF_W) {1'b0}}, data_re[HALF_W-1:0]});
  assign re_high = $signed({{(COEF_W - HALF_W) {data_re[PART_W-1]}}, data_re[PART_W-1:HALF_W]});
  assign im_low  = $signed({{(COEF_W - HALF_W) {1'b0}}, data_im[HALF_W-1:0]});
  assign im_high = $signed({{(COEF_W - HALF_W) {data_im[PART_W-1]}}, data_im[PART_W-1:HALF_W]});

  // Multiply
  always @(posedge clk) begin
    rr_low_reg  <= re_low * coef_re;
    rr_high_reg <= re_high * coef_re;
    ii_low_reg  <= im_low * coef_im;
    ii_high_reg <= im_high * coef_im;
    ri_low_reg  <= im_low * coef_re;
    ri_high_reg <= im_high * coef_re;
    ir_low_reg  <= re_low * coef_im;
    ir_high_reg <= re_high * coef_im;
  end

  // Place each partial product in the low and high fields of the term
  assign rr_low_field = rr_low_reg[PART_W-1:0];
  assign ii_low_field = ii_low_reg[PART_W-1:0];
  assign ri_low_field = ri_low_reg[PART_W-1:0];
  assign ir_low_field = ir_low_reg[PART_W-1:0];
  assign rr_high_field = {rr_high_reg[PART_W-HALF_W-1:0], {HALF_W{1'b0}}};
  assign ii_high_field = {ii_high_reg[PART_W-HALF_W-1:0], {HALF_W{1'b0}}};
  assign ri_high_field = {ri_high_reg[PART_W-HALF_W-1:0], {HALF_W{1'b0}}};
  assign ir_high_field = {ir_high_reg[PART_W-HALF_W-1:0], {HALF_W{1'b0}}};
  assign rr_low_top = {
    {(2 * PART_W - LOW_PROD) {rr_low_reg[LOW_PROD-1]}}, rr_low_reg[LOW_PROD-1:PART_W]
  };
  assign ii_low_top = {
    {(2 * PART_W - LOW_PROD) {ii_low_reg[LOW_PROD-1]}}, ii_low_reg[LOW_PROD-1:PART_W]
  };
  assign ri_low_top = {
    {(2 * PART_W - LOW_PROD) {ri_low_reg[LOW_PROD-1]}}, ri_low_reg[LOW_PROD-1:PART_W]
  };
  assign ir_low_top = {
    {(2 * PART_W - LOW_PROD) {ir_low_reg[LOW_PROD-1]}}, ir_low_reg[LOW_PROD-1:PART_W]
  };
  assign rr_high_top = {
    {(2 * PART_W - HALF_W - HIGH_PROD) {rr_high_reg[HIGH_PROD-1]}},
    rr_high_reg[HIGH_PROD-1:PART_W-HALF_W]
  };
  assign ii_high_top = {
    {(2 * PART_W - HALF_W - HIGH_PROD) {ii_high_reg[HIGH_PROD-1]}},
    ii_high_reg[HIGH_PROD-1:PART_W-HALF_W]
  };
  assign ri_high_top = {
    {(2 * PART_W - HALF_W - HIGH_PROD) {ri_high_reg[HIGH_PROD-1]}},
    ri_high_reg[HIGH_PROD-1:PART_W-HALF_W]
  };
  assign ir_high_top = {
    {(2 * PART_W - HALF_W - HIGH_PROD) {ir_high_reg[HIGH_PROD-1]}},
    ir_high_reg[HIGH_PROD-1:PART_W-HALF_W]
  };

  // Add the four partial products in each field, the low field keeping its carries
  always @(posedge clk) begin
    term_re_low_reg  <= {2'b00, rr_low_field} + {2'b00, rr_high_field} + {2'b00, ~ii_low_field} +
        {2'b00, ~ii_high_field} + NEGATE_BOTH;
    term_im_low_reg  <= {2'b00, ri_low_field} + {2'b00, ri_high_field} + {2'b00, ir_low_field} +
        {2'b00, ir_high_field};
    term_re_high_reg <= rr_low_top + rr_high_top + ~ii_low_top + ~ii_high_top;
    term_im_high_reg <= ri_low_top + ri_high_top + ir_low_top + ir_high_top;
  end

  // Accumulate the low field and add the term's carries to its high field
  assign acc_re_low_next = {1'b0, first_reg[1] ? {PART_W{1'b0}} : acc_re_low_reg} +
      {1'b0, term_re_low_reg[PART_W-1:0]};
  assign acc_im_low_next = {1'b0, first_reg[1] ? {PART_W{1'b0}} : acc_im_low_reg} +
      {1'b0, term_im_low_reg[PART_W-1:0]};

  always @(posedge clk) begin
    term_re_top_reg <= term_re_high_reg + {{(PART_W - 2) {1'b0}}, term_re_low_reg[PART_W+1:PART_W]};
    term_im_top_reg <= term_im_high_reg + {{(PART_W - 2) {1'b0}}, term_im_low_reg[PART_W+1:PART_W]};
    if (valid_reg[1]) begin
      acc_re_low_reg   <= acc_re_low_next[PART_W-1:0];
      acc_im_low_reg   <= acc_im_low_next[PART_W-1:0];
      acc_re_carry_reg <= acc_re_low_next[PART_W];
      acc_im_carry_reg <= acc_im_low_next[PART_W];
    end
  end

  // Accumulate the high part with the carry from the low part
  assign acc_re_high_next = (first_reg[2] ? {PART_W{1'b0}} : acc_re_high_reg) + term_re_top_reg +
      {{(PART_W - 1) {1'b0}}, acc_re_carry_reg};
  assign acc_im_high_next = (first_reg[2] ? {PART_W{1'b0}} : acc_im_high_reg) + term_im_top_reg +
      {{(PART_W - 1) {1'b0}}, acc_im_carry_reg};

  always @(posedge clk) begin
    if (valid_reg[2]) begin
      acc_re_high_reg <= acc_re_high_next;
      acc_im_high_reg <= acc_im_high_next;
    end
    if (valid_reg[2] && last_reg[2]) begin
      sum_re_reg <= {acc_re_high_next, acc_re_low_reg};
      sum_im_reg <= {acc_im_high_next, acc_im_low_reg};
    end
  end

  // Round to nearest even at bit 17, low 24 bits of the quotient first
  assign re_round_up = sum_re_reg[SHIFT-1] & ((|sum_re_reg[SHIFT-2:0]) | sum_re_reg[SHIFT]);
  assign im_round_up = sum_im_reg[SHIFT-1] & ((|sum_im_reg[SHIFT-2:0]) | sum_im_reg[SHIFT]);

  always @(posedge clk) begin
    round_re_low_reg  <= {1'b0, sum_re_reg[SHIFT+PART_W-1:SHIFT]} + {{PART_W{1'b0}}, re_round_up};
    round_im_low_reg  <= {1'b0, sum_im_reg[SHIFT+PART_W-1:SHIFT]} + {{PART_W{1'b0}}, im_round_up};
    round_re_high_reg <= sum_re_reg[ACC_W-1:SHIFT+PART_W];
    round_im_high_reg <= sum_im_reg[ACC_W-1:SHIFT+PART_W];
  end

  // Saturate to 24 bits
  assign re_high_final = round_re_high_reg + {{(ACC_W - PART_W - SHIFT - 1) {1'b0}}, round_re_low_reg[PART_W]};
  assign im_high_final = round_im_high_reg + {{(ACC_W - PART_W - SHIFT - 1) {1'b0}}, round_im_low_reg[PART_W]};
  assign re_fits = re_high_final == {(ACC_W - PART_W - SHIFT) {round_re_low_reg[PART_W-1]}};
  assign im_fits = im_high_final == {(ACC_W - PART_W - SHIFT) {round_im_low_reg[PART_W-1]}};

  always @(posedge clk) begin
    if (re_fits) begin
      out_sample[PART_W-1:0] <= round_re_low_reg[PART_W-1:0];
    end else begin
      out_sample[PART_W-1:0] <= re_high_final[ACC_W-PART_W-SHIFT-1] ? NEG_LIMIT : POS_LIMIT;
    end
    if (im_fits) begin
      out_sample[2*PART_W-1:PART_W] <= round_im_low_reg[PART_W-1:0];
    end else begin
      out_sample[2*PART_W-1:PART_W] <= im_high_final[ACC_W-PART_W-SHIFT-1] ? NEG_LIMIT : POS_LIMIT;
    end
  end

endmodule
