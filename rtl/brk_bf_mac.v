// Bracken-RSP beamformer multiply-accumulate

`include "brk_widths.vh"

module brk_bf_mac #(
    parameter TAG_W = 3
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          in_valid,
    input  wire                          in_first,
    input  wire                          in_last,
    input  wire [             TAG_W-1:0] in_tag,
    input  wire [  `BRK_COEF_DATA_W-1:0] in_coef,
    input  wire [  `BRK_PROF_DATA_W-1:0] in_data,
    output reg                           out_valid,
    output reg  [             TAG_W-1:0] out_tag,
    output reg  [`BRK_SAMPLE_DATA_W-1:0] out_sample
);

  localparam PART_W = 24;
  localparam COEF_W = 16;
  localparam HALF_W = 12;
  localparam NIBBLE_W = 4;
  localparam NIBBLES = COEF_W / NIBBLE_W;
  localparam NIBBLE_PROD = HALF_W + NIBBLE_W + 1;
  localparam PROD_W = HALF_W + COEF_W;
  localparam MID_W = HALF_W + 1;
  localparam UPPER_W = PART_W - HALF_W + 2;
  localparam ACC_W = 48;
  localparam SHIFT = 17;
  localparam STAGES = 5;
  localparam TAG_STAGES = 7;
  localparam [PART_W-1:0] POS_LIMIT = 24'h7F_FFFF;
  localparam [PART_W-1:0] NEG_LIMIT = 24'h80_0000;

  // Half products, each a data half times one coefficient part
  localparam RR_LOW = 0;
  localparam RR_HIGH = 1;
  localparam II_LOW = 2;
  localparam II_HIGH = 3;
  localparam RI_LOW = 4;
  localparam RI_HIGH = 5;
  localparam IR_LOW = 6;
  localparam IR_HIGH = 7;
  localparam HALF_PRODUCTS = 8;

  // Full products
  localparam RR = 0;
  localparam II = 1;
  localparam RI = 2;
  localparam IR = 3;
  localparam PRODUCTS = 4;

  // Step flags along the pipeline
  reg         [            STAGES-1:0] valid_reg;
  reg         [            STAGES-1:0] first_reg;
  reg         [            STAGES-1:0] last_reg;
  reg         [             TAG_W-1:0] tag_reg           [           0:TAG_STAGES-1];
  reg                                  result_valid_reg;
  reg                                  round_valid_reg;

  // Operands
  wire        [            PART_W-1:0] data_re;
  wire        [            PART_W-1:0] data_im;
  wire        [            COEF_W-1:0] coef_re;
  wire        [            COEF_W-1:0] coef_im;
  wire signed [              HALF_W:0] half_data         [        0:HALF_PRODUCTS-1];
  wire        [            COEF_W-1:0] half_coef         [        0:HALF_PRODUCTS-1];

  // Nibble products and the half products they add up to
  reg signed  [       NIBBLE_PROD-1:0] nibble_prod_reg   [0:HALF_PRODUCTS*NIBBLES-1];
  wire signed [            PROD_W-1:0] half_prod         [        0:HALF_PRODUCTS-1];
  reg signed  [            PROD_W-1:0] half_prod_reg     [        0:HALF_PRODUCTS-1];

  // Full products in a low field with its carry and a high field
  reg         [             MID_W-1:0] pair_mid_reg      [             0:PRODUCTS-1];
  reg         [             MID_W-1:0] re_base_reg;
  reg         [             MID_W-1:0] im_base_reg;
  reg         [            PART_W-1:0] pair_high_reg     [             0:PRODUCTS-1];

  // Term in a low field with its carries and a high field
  reg         [            PART_W+1:0] term_re_low_reg;
  reg         [            PART_W+1:0] term_im_low_reg;
  reg         [            PART_W-1:0] term_re_high_reg;
  reg         [            PART_W-1:0] term_im_high_reg;

  // Term high field with the carries, and the accumulator low part
  reg         [            PART_W-1:0] term_re_top_reg;
  reg         [            PART_W-1:0] term_im_top_reg;
  reg         [            PART_W-1:0] acc_re_low_reg;
  reg         [            PART_W-1:0] acc_im_low_reg;
  reg                                  acc_re_carry_reg;
  reg                                  acc_im_carry_reg;

  // Accumulator high part and the finished sum
  reg         [            PART_W-1:0] acc_re_high_reg;
  reg         [            PART_W-1:0] acc_im_high_reg;
  reg         [             ACC_W-1:0] sum_re_reg;
  reg         [             ACC_W-1:0] sum_im_reg;

  // Rounded low part with carry
  reg         [              PART_W:0] round_re_low_reg;
  reg         [              PART_W:0] round_im_low_reg;
  reg         [ACC_W-PART_W-SHIFT-1:0] round_re_high_reg;
  reg         [ACC_W-PART_W-SHIFT-1:0] round_im_high_reg;

  wire        [              PART_W:0] acc_re_low_sum;
  wire        [              PART_W:0] acc_im_low_sum;
  wire        [            PART_W-1:0] acc_re_high_next;
  wire        [            PART_W-1:0] acc_im_high_next;
  wire                                 re_round_up;
  wire                                 im_round_up;
  wire        [ACC_W-PART_W-SHIFT-1:0] re_high_final;
  wire        [ACC_W-PART_W-SHIFT-1:0] im_high_final;
  wire                                 re_fits;
  wire                                 im_fits;

  genvar half, nibble, product, stage;

  // Control flags
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg        <= {STAGES{1'b0}};
      result_valid_reg <= 1'b0;
      round_valid_reg  <= 1'b0;
      out_valid        <= 1'b0;
    end else begin
      valid_reg        <= {valid_reg[STAGES-2:0], in_valid};
      result_valid_reg <= valid_reg[STAGES-1] & last_reg[STAGES-1];
      round_valid_reg  <= result_valid_reg;
      out_valid        <= round_valid_reg;
    end
  end

  always @(posedge clk) begin
    first_reg  <= {first_reg[STAGES-2:0], in_first};
    last_reg   <= {last_reg[STAGES-2:0], in_last};
    tag_reg[0] <= in_tag;
    out_tag    <= tag_reg[TAG_STAGES-1];
  end

  generate
    for (stage = 1; stage < TAG_STAGES; stage = stage + 1) begin : g_tag
      always @(posedge clk) begin
        tag_reg[stage] <= tag_reg[stage-1];
      end
    end
  endgenerate

  // Pair each data half with its coefficient part
  assign data_re            = in_data[PART_W-1:0];
  assign data_im            = in_data[2*PART_W-1:PART_W];
  assign coef_re            = in_coef[COEF_W-1:0];
  assign coef_im            = in_coef[2*COEF_W-1:COEF_W];

  assign half_data[RR_LOW]  = $signed({1'b0, data_re[HALF_W-1:0]});
  assign half_data[RR_HIGH] = $signed({data_re[PART_W-1], data_re[PART_W-1:HALF_W]});
  assign half_data[II_LOW]  = $signed({1'b0, data_im[HALF_W-1:0]});
  assign half_data[II_HIGH] = $signed({data_im[PART_W-1], data_im[PART_W-1:HALF_W]});
  assign half_data[RI_LOW]  = half_data[II_LOW];
  assign half_data[RI_HIGH] = half_data[II_HIGH];
  assign half_data[IR_LOW]  = half_data[RR_LOW];
  assign half_data[IR_HIGH] = half_data[RR_HIGH];

  assign half_coef[RR_LOW]  = coef_re;
  assign half_coef[RR_HIGH] = coef_re;
  assign half_coef[II_LOW]  = coef_im;
  assign half_coef[II_HIGH] = coef_im;
  assign half_coef[RI_LOW]  = coef_re;
  assign half_coef[RI_HIGH] = coef_re;
  assign half_coef[IR_LOW]  = coef_im;
  assign half_coef[IR_HIGH] = coef_im;

  generate
    for (half = 0; half < HALF_PRODUCTS; half = half + 1) begin : g_half

      // Multiply the data half by each coefficient nibble, the top one signed
      for (nibble = 0; nibble < NIBBLES; nibble = nibble + 1) begin : g_nibble
        wire signed [NIBBLE_W:0] factor;

        if (nibble == NIBBLES - 1) begin : g_top
          assign factor = $signed(
              {half_coef[half][COEF_W-1], half_coef[half][COEF_W-1:COEF_W-NIBBLE_W]}
          );
        end else begin : g_lower
          assign factor = $signed({1'b0, half_coef[half][NIBBLE_W*nibble+:NIBBLE_W]});
        end

        always @(posedge clk) begin
          nibble_prod_reg[NIBBLES*half+nibble] <= half_data[half] * factor;
        end
      end

      // Add the nibble products at their weights
      wire [PROD_W-1:0] weighted[0:NIBBLES-1];

      for (nibble = 0; nibble < NIBBLES; nibble = nibble + 1) begin : g_weight
        wire [NIBBLE_PROD-1:0] prod = $unsigned(nibble_prod_reg[NIBBLES*half+nibble]);
        wire [PROD_W-1:0] extended = {{(PROD_W - NIBBLE_PROD) {prod[NIBBLE_PROD-1]}}, prod};

        assign weighted[nibble] = extended << (NIBBLE_W * nibble);
      end

      assign half_prod[half] = $signed(weighted[0] + weighted[1] + weighted[2] + weighted[3]);

      always @(posedge clk) begin
        half_prod_reg[half] <= half_prod[half];
      end
    end
  endgenerate

  // Join the two half products of each full product above the low 12 bits
  generate
    for (product = 0; product < PRODUCTS; product = product + 1) begin : g_pair
      wire [PROD_W-1:0] low_half = $unsigned(half_prod_reg[2*product]);
      wire [PROD_W-1:0] high_half = $unsigned(half_prod_reg[2*product+1]);

      always @(posedge clk) begin
        pair_mid_reg[product] <= {1'b0, low_half[PART_W-1:HALF_W]} +
            {1'b0, high_half[PART_W-HALF_W-1:0]};
        pair_high_reg[product] <= {
          {(2 * PART_W - PROD_W) {low_half[PROD_W-1]}}, low_half[PROD_W-1:PART_W]
        } + {{(PART_W + HALF_W - PROD_W) {high_half[PROD_W-1]}}, high_half[PROD_W-1:PART_W-HALF_W]};
      end
    end
  endgenerate

  // Subtract or add the low 12 bits of the products, the real difference being signed
  always @(posedge clk) begin
    re_base_reg <= {1'b0, half_prod_reg[2*RR][HALF_W-1:0]} +
        {1'b1, ~half_prod_reg[2*II][HALF_W-1:0]} + 1'b1;
    im_base_reg <= {1'b0, half_prod_reg[2*RI][HALF_W-1:0]} +
        {1'b0, half_prod_reg[2*IR][HALF_W-1:0]};
  end

  // Subtract or add the full products in each field
  // The real low field is a 26-bit signed difference, so its carries are sign-extended into the high
  // field. The borrow of its low 12 bits enters as an inverted carry.
  always @(posedge clk) begin
    term_re_low_reg <= {
      {1'b0, pair_mid_reg[RR]} + {1'b1, ~pair_mid_reg[II]} +
          {{(UPPER_W - 1) {1'b0}}, ~re_base_reg[HALF_W]},
      re_base_reg[HALF_W-1:0]
    };
    term_im_low_reg <= {
      {1'b0, pair_mid_reg[RI]} + {1'b0, pair_mid_reg[IR]} +
          {{(UPPER_W - 1) {1'b0}}, im_base_reg[HALF_W]},
      im_base_reg[HALF_W-1:0]
    };
    term_re_high_reg <= pair_high_reg[RR] + ~pair_high_reg[II] + 1'b1;
    term_im_high_reg <= pair_high_reg[RI] + pair_high_reg[IR];
  end

  // Accumulate the low field and add the term's carries to its high field
  assign acc_re_low_sum = {1'b0, acc_re_low_reg} + {1'b0, term_re_low_reg[PART_W-1:0]};
  assign acc_im_low_sum = {1'b0, acc_im_low_reg} + {1'b0, term_im_low_reg[PART_W-1:0]};

  always @(posedge clk) begin
    term_re_top_reg <= term_re_high_reg + {
      {(PART_W - 2) {term_re_low_reg[PART_W+1]}}, term_re_low_reg[PART_W+1:PART_W]
    };
    term_im_top_reg <= term_im_high_reg + {{(PART_W - 2) {1'b0}}, term_im_low_reg[PART_W+1:PART_W]};
  end

  // Start the slot by loading the term, which keeps the step flag off the adder inputs
  always @(posedge clk) begin
    if (valid_reg[STAGES-2]) begin
      if (first_reg[STAGES-2]) begin
        acc_re_low_reg   <= term_re_low_reg[PART_W-1:0];
        acc_im_low_reg   <= term_im_low_reg[PART_W-1:0];
        acc_re_carry_reg <= 1'b0;
        acc_im_carry_reg <= 1'b0;
      end else begin
        acc_re_low_reg   <= acc_re_low_sum[PART_W-1:0];
        acc_im_low_reg   <= acc_im_low_sum[PART_W-1:0];
        acc_re_carry_reg <= acc_re_low_sum[PART_W];
        acc_im_carry_reg <= acc_im_low_sum[PART_W];
      end
    end
  end

  // Accumulate the high part with the carry from the low part
  assign acc_re_high_next = acc_re_high_reg + term_re_top_reg +
      {{(PART_W - 1) {1'b0}}, acc_re_carry_reg};
  assign acc_im_high_next = acc_im_high_reg + term_im_top_reg +
      {{(PART_W - 1) {1'b0}}, acc_im_carry_reg};

  // Clear the high part as the first step of a slot enters the stage before, which keeps the step flag
  // off the adder inputs
  always @(posedge clk) begin
    if (valid_reg[STAGES-2] && first_reg[STAGES-2]) begin
      acc_re_high_reg <= {PART_W{1'b0}};
      acc_im_high_reg <= {PART_W{1'b0}};
    end else if (valid_reg[STAGES-1]) begin
      acc_re_high_reg <= acc_re_high_next;
      acc_im_high_reg <= acc_im_high_next;
    end
    if (valid_reg[STAGES-1] && last_reg[STAGES-1]) begin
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
