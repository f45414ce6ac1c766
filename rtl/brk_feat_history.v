// Bracken-RSP envelope history and swing

`include "brk_widths.vh"

module brk_feat_history #(
    parameter NUM_SLOTS = 8
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              clear,
    input  wire                              in_valid,
    input  wire [`BRK_SLOT_W(NUM_SLOTS)-1:0] in_slot,
    input  wire [            `BRK_GEN_W-1:0] in_generation,
    input  wire                              in_push,
    input  wire [       `BRK_VELOCITY_W-1:0] in_entry,
    output wire                              out_valid,
    output wire [          `BRK_SWING_W-1:0] out_swing
);

  localparam ENTRIES = 16;
  localparam ENTRY_W = `BRK_VELOCITY_W;
  localparam GEN_W = `BRK_GEN_W;
  localparam HISTORY_W = ENTRIES * ENTRY_W;

  // Per-slot history, newest entry in the low bits
  reg  [HISTORY_W-1:0] history_reg    [0:NUM_SLOTS-1];
  reg  [    GEN_W-1:0] generation_reg [0:NUM_SLOTS-1];
  reg  [NUM_SLOTS-1:0] seen_reg;
  wire [HISTORY_W-1:0] current;
  wire                 new_generation;
  reg  [HISTORY_W-1:0] updated;

  assign current        = history_reg[in_slot];
  assign new_generation = ~seen_reg[in_slot] | (generation_reg[in_slot] != in_generation);

  always @(*) begin
    updated = new_generation ? {HISTORY_W{1'b0}} : current;
    if (in_push) updated = {updated[HISTORY_W-ENTRY_W-1:0], in_entry};
  end

  integer slot;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      seen_reg <= {NUM_SLOTS{1'b0}};
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        history_reg[slot]    <= {HISTORY_W{1'b0}};
        generation_reg[slot] <= {GEN_W{1'b0}};
      end
    end else if (in_valid) begin
      seen_reg[in_slot]       <= 1'b1;
      history_reg[in_slot]    <= updated;
      generation_reg[in_slot] <= in_generation;
    end
  end

  // Minimum of the updated history, two levels a stage
  reg [HISTORY_W-1:0] window_reg;
  reg                 valid_1_reg;
  reg [4*ENTRY_W-1:0] quad_reg;
  reg                 valid_2_reg;
  reg [  ENTRY_W-1:0] swing_reg;
  reg                 valid_3_reg;
  reg [  ENTRY_W-1:0] pair_min    [0:7];
  reg [  ENTRY_W-1:0] quad_min    [0:3];
  reg [  ENTRY_W-1:0] half_min    [0:1];
  reg [  ENTRY_W-1:0] low_min;

  function [ENTRY_W-1:0] smaller;
    input [ENTRY_W-1:0] left;
    input [ENTRY_W-1:0] right;
    begin
      smaller = ($signed(left) < $signed(right)) ? left : right;
    end
  endfunction

  integer index;
  always @(*) begin
    for (index = 0; index < 8; index = index + 1) begin
      pair_min[index] =
          smaller(window_reg[2*index*ENTRY_W+:ENTRY_W], window_reg[(2*index+1)*ENTRY_W+:ENTRY_W]);
    end
    for (index = 0; index < 4; index = index + 1) begin
      quad_min[index] = smaller(pair_min[2*index], pair_min[2*index+1]);
    end
    half_min[0] = smaller(quad_reg[0+:ENTRY_W], quad_reg[ENTRY_W+:ENTRY_W]);
    half_min[1] = smaller(quad_reg[2*ENTRY_W+:ENTRY_W], quad_reg[3*ENTRY_W+:ENTRY_W]);
    low_min     = smaller(half_min[0], half_min[1]);
  end

  always @(posedge clk) begin
    window_reg <= updated;
    quad_reg   <= {quad_min[3], quad_min[2], quad_min[1], quad_min[0]};
    swing_reg  <= low_min[ENTRY_W-1] ? (~low_min + 1'b1) : {ENTRY_W{1'b0}};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_1_reg <= 1'b0;
      valid_2_reg <= 1'b0;
      valid_3_reg <= 1'b0;
    end else begin
      valid_1_reg <= in_valid;
      valid_2_reg <= valid_1_reg;
      valid_3_reg <= valid_2_reg;
    end
  end

  assign out_valid = valid_3_reg;
  assign out_swing = swing_reg;

endmodule
