// Bracken-RSP beamformer per-slot state

`include "brk_widths.vh"

module brk_bf_state #(
    parameter NUM_SLOTS = 8
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    clear,
    input  wire [ `BRK_SLOT_GENS_W(NUM_SLOTS)-1:0] table_gen,
    input  wire [      `BRK_SLOT_W(NUM_SLOTS)-1:0] lookup_slot,
    output wire [             `BRK_VELOCITY_W-1:0] lookup_velocity,
    input  wire                                    cen_valid,
    input  wire [             `BRK_SLOT_NUM_W-1:0] cen_slot,
    input  wire [                  `BRK_GEN_W-1:0] cen_gen,
    input  wire [             `BRK_CENTROID_W-1:0] cen_value,
    input  wire                                    wb_valid,
    input  wire [      `BRK_SLOT_W(NUM_SLOTS)-1:0] wb_slot,
    output wire [`BRK_SLOT_FILLS_W(NUM_SLOTS)-1:0] fill,
    output reg                                     done_valid,
    output reg  [      `BRK_SLOT_W(NUM_SLOTS)-1:0] done_slot
);

  localparam SLOT_W = $clog2(NUM_SLOTS);
  localparam DONE_DELAY = 3;
  localparam [7:0] FULL = 8'd128;

  // Per-slot state of the current generation
  reg     [       7:0] gen_reg                        [ 0:NUM_SLOTS-1];
  reg     [       7:0] fill_reg                       [ 0:NUM_SLOTS-1];
  reg     [       6:0] velocity_reg                   [ 0:NUM_SLOTS-1];

  // Write stage
  reg                  write_valid_reg;
  reg     [SLOT_W-1:0] write_slot_reg;

  // Update stage
  reg                  update_valid_reg;
  reg     [SLOT_W-1:0] update_slot_reg;
  reg                  update_new_gen_reg;

  // Delay to the done strobe
  reg                  delay_valid_reg                [0:DONE_DELAY-1];
  reg     [SLOT_W-1:0] delay_slot_reg                 [0:DONE_DELAY-1];

  wire                 cen_match;
  wire    [       7:0] slot_table_gen                 [ 0:NUM_SLOTS-1];

  wire                 unused_cen_sign = cen_value[7];

  integer              slot;
  integer              stage;

  // Centroid of the current generation, zero for a new one
  assign lookup_velocity = (gen_reg[lookup_slot] == slot_table_gen[lookup_slot]) ?
      velocity_reg[lookup_slot] : 7'd0;

  // Register the ring write
  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= wb_valid & ~clear;
    end
  end

  always @(posedge clk) begin
    write_slot_reg <= wb_slot;
  end

  // Compare the slot's generation
  always @(posedge clk) begin
    if (!rst_n) begin
      update_valid_reg <= 1'b0;
    end else begin
      update_valid_reg <= write_valid_reg & ~clear;
    end
  end

  always @(posedge clk) begin
    update_slot_reg    <= write_slot_reg;
    update_new_gen_reg <= gen_reg[write_slot_reg] != slot_table_gen[write_slot_reg];
  end

  // Update generation and fill count
  assign cen_match = cen_gen == gen_reg[cen_slot[SLOT_W-1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        gen_reg[slot]  <= 8'd0;
        fill_reg[slot] <= 8'd0;
      end
    end else if (clear) begin
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        fill_reg[slot] <= 8'd0;
      end
    end else if (update_valid_reg) begin
      gen_reg[update_slot_reg] <= slot_table_gen[update_slot_reg];
      if (update_new_gen_reg) begin
        fill_reg[update_slot_reg] <= 8'd1;
      end else if (fill_reg[update_slot_reg] != FULL) begin
        fill_reg[update_slot_reg] <= fill_reg[update_slot_reg] + 8'd1;
      end
    end
  end

  // Replace the centroid from a column of the current generation
  always @(posedge clk) begin
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (!rst_n || clear) begin
        velocity_reg[slot] <= 7'd0;
      end else if (update_valid_reg && update_new_gen_reg && update_slot_reg == slot[SLOT_W-1:0]) begin
        velocity_reg[slot] <= 7'd0;
      end else if (cen_valid && cen_match && cen_slot == slot[3:0]) begin
        velocity_reg[slot] <= cen_value[6:0];
      end
    end
  end

  // Delay the done strobe by three cycles, because the sample time of
  // S (8C + 8) + 23 cycles at the interface counts them.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < DONE_DELAY; stage = stage + 1) begin
        delay_valid_reg[stage] <= 1'b0;
      end
      done_valid <= 1'b0;
    end else begin
      delay_valid_reg[0] <= update_valid_reg & ~clear;
      for (stage = 1; stage < DONE_DELAY; stage = stage + 1) begin
        delay_valid_reg[stage] <= delay_valid_reg[stage-1] & ~clear;
      end
      done_valid <= delay_valid_reg[DONE_DELAY-1] & ~clear;
    end
  end

  always @(posedge clk) begin
    delay_slot_reg[0] <= update_slot_reg;
    for (stage = 1; stage < DONE_DELAY; stage = stage + 1) begin
      delay_slot_reg[stage] <= delay_slot_reg[stage-1];
    end
    done_slot <= delay_slot_reg[DONE_DELAY-1];
  end

  // Unpack the table and flatten the fill counts
  genvar index;
  generate
    for (index = 0; index < NUM_SLOTS; index = index + 1) begin : g_slot
      assign slot_table_gen[index] = table_gen[8*index+:8];
      assign fill[8*index+:8]      = fill_reg[index];
    end
  endgenerate

endmodule
