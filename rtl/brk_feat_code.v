// Bracken-RSP energy code

`include "brk_widths.vh"

module brk_feat_code (
    input  wire                      clk,
    input  wire [`BRK_COL_SUM_W-1:0] value,
    input  wire [  `BRK_SCALE_W-1:0] scale,
    output wire [ `BRK_ENERGY_W-1:0] code
);

  localparam VALUE_W = `BRK_COL_SUM_W;
  localparam MANT_W = 9;
  localparam SCALE_W = `BRK_SCALE_W;
  localparam CODE_W = `BRK_ENERGY_W;
  localparam LEVEL_W = 8;
  localparam [LEVEL_W-1:0] CODE_BIAS = 8'd17;

  // Stage 1: leading one
  reg [5:0] position;
  reg [VALUE_W-2:0] value_reg;
  reg [5:0] lead_reg;
  reg lead_zero_reg;
  reg [SCALE_W-1:0] scale_reg;

  integer bit_index;
  always @(*) begin
    position = 6'd0;
    for (bit_index = 0; bit_index < VALUE_W; bit_index = bit_index + 1) begin
      if (value[bit_index]) position = bit_index[5:0];
    end
  end

  always @(posedge clk) begin
    value_reg     <= value[VALUE_W-2:0];
    lead_reg      <= position;
    lead_zero_reg <= ~(|value);
    scale_reg     <= scale;
  end

  // Stage 2: normalize and form the code
  wire [VALUE_W+MANT_W-2:0] extended;
  wire [VALUE_W+MANT_W-2:0] normal;
  wire [       LEVEL_W-1:0] level;
  reg  [        CODE_W-1:0] code_reg;

  assign extended = {value_reg, {MANT_W{1'b0}}};
  assign normal   = extended >> lead_reg;
  assign level    = {2'b00, lead_reg} + CODE_BIAS + {scale_reg[SCALE_W-1], scale_reg};

  // Give a negative level the zero code, below every code of level 0
  always @(posedge clk) begin
    if (lead_zero_reg || level[LEVEL_W-1]) code_reg <= {CODE_W{1'b0}};
    else code_reg <= {level[LEVEL_W-2:0], normal[MANT_W-1:0]};
  end

  assign code = code_reg;

endmodule
