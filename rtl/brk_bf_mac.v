// Bracken-RSP beamformer multiply-accumulate

module brk_bf_mac #(
    parameter TAG_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire             in_use,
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
  localparam PROD_W = 40;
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

  // Products
  reg signed [PROD_W-1:0] prod_rr_reg;
  reg signed [PROD_W-1:0] prod_ii_reg;
  reg signed [PROD_W-1:0] prod_ri_reg;
  reg signed [PROD_W-1:0] prod_ir_reg;

  // Term, low part with carry and high parts
  reg [PART_W:0] term_re_low_reg;
  reg [PART_W:0] term_im_low_reg;
  reg [PROD_W-PART_W-1:0] rr_high_reg;
  reg [PROD_W-PART_W-1:0] ii_high_reg;
  reg [PROD_W-PART_W-1:0] ri_high_reg;
  reg [PROD_W-PART_W-1:0] ir_high_reg;

  // Term high part and accumulator low part
  reg [PART_W-1:0] term_re_high_reg;
  reg [PART_W-1:0] term_im_high_reg;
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

  wire [PART_W-1:0] coef_re;
  wire [PART_W-1:0] coef_im;
  wire [PART_W-1:0] data_re;
  wire [PART_W-1:0] data_im;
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

  // Extend the coefficient, zero the data of an unused bin
  assign coef_re = {{(PART_W - 16) {in_coef[15]}}, in_coef[15:0]};
  assign coef_im = {{(PART_W - 16) {in_coef[31]}}, in_coef[31:16]};
  assign data_re = in_use ? in_data[PART_W-1:0] : {PART_W{1'b0}};
  assign data_im = in_use ? in_data[2*PART_W-1:PART_W] : {PART_W{1'b0}};

  // Multiply
  always @(posedge clk) begin
    prod_rr_reg <= $signed(coef_re) * $signed(data_re);
    prod_ii_reg <= $signed(coef_im) * $signed(data_im);
    prod_ri_reg <= $signed(coef_re) * $signed(data_im);
    prod_ir_reg <= $signed(coef_im) * $signed(data_re);
  end

  // Add the low product halves
  always @(posedge clk) begin
    term_re_low_reg <= {1'b0, prod_rr_reg[PART_W-1:0]} + {1'b0, ~prod_ii_reg[PART_W-1:0]} + 1'b1;
    term_im_low_reg <= {1'b0, prod_ri_reg[PART_W-1:0]} + {1'b0, prod_ir_reg[PART_W-1:0]};
    rr_high_reg     <= prod_rr_reg[PROD_W-1:PART_W];
    ii_high_reg     <= prod_ii_reg[PROD_W-1:PART_W];
    ri_high_reg     <= prod_ri_reg[PROD_W-1:PART_W];
    ir_high_reg     <= prod_ir_reg[PROD_W-1:PART_W];
  end

  // Add the high product halves and accumulate the low part
  assign acc_re_low_next = {1'b0, first_reg[1] ? {PART_W{1'b0}} : acc_re_low_reg} +
      {1'b0, term_re_low_reg[PART_W-1:0]};
  assign acc_im_low_next = {1'b0, first_reg[1] ? {PART_W{1'b0}} : acc_im_low_reg} +
      {1'b0, term_im_low_reg[PART_W-1:0]};

  always @(posedge clk) begin
    term_re_high_reg <= {{8{rr_high_reg[15]}}, rr_high_reg} + ~{{8{ii_high_reg[15]}}, ii_high_reg} +
        {{(PART_W - 1) {1'b0}}, term_re_low_reg[PART_W]};
    term_im_high_reg <= {{8{ri_high_reg[15]}}, ri_high_reg} + {{8{ir_high_reg[15]}}, ir_high_reg} +
        {{(PART_W - 1) {1'b0}}, term_im_low_reg[PART_W]};
    if (valid_reg[1]) begin
      acc_re_low_reg   <= acc_re_low_next[PART_W-1:0];
      acc_im_low_reg   <= acc_im_low_next[PART_W-1:0];
      acc_re_carry_reg <= acc_re_low_next[PART_W];
      acc_im_carry_reg <= acc_im_low_next[PART_W];
    end
  end

  // Accumulate the high part with the carry from the low part
  assign acc_re_high_next = (first_reg[2] ? {PART_W{1'b0}} : acc_re_high_reg) + term_re_high_reg +
      {{(PART_W - 1) {1'b0}}, acc_re_carry_reg};
  assign acc_im_high_next = (first_reg[2] ? {PART_W{1'b0}} : acc_im_high_reg) + term_im_high_reg +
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
