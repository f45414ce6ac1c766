// Bracken-RSP event state per slot

`include "brk_widths.vh"

module brk_event_state #(
    parameter NUM_SLOTS = 8
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     run_start,
    input  wire [                    NUM_SLOTS-1:0] table_live,
    input  wire [                    NUM_SLOTS-1:0] table_parity,
    input  wire                                     update,
    input  wire [       `BRK_SLOT_W(NUM_SLOTS)-1:0] update_slot,
    input  wire                                     update_live,
    input  wire                                     update_column,
    input  wire                                     motion_on,
    input  wire                                     motion_off,
    input  wire                                     still_in,
    input  wire                                     still_out,
    input  wire                                     swing,
    input  wire [              `BRK_EV_COUNT_W-1:0] cand_limit,
    input  wire                                     cand_zero,
    input  wire [              `BRK_EV_COUNT_W-1:0] still_limit,
    input  wire                                     still_zero,
    output wire [              `BRK_EV_STATE_W-1:0] base_state,
    output reg  [              `BRK_EV_STATE_W-1:0] next_state,
    output reg  [              `BRK_EV_COUNT_W-1:0] next_count,
    output wire [`BRK_SLOT_STATES_W(NUM_SLOTS)-1:0] slot_state,
    output wire [                    NUM_SLOTS-1:0] slot_held,
    output wire [                    NUM_SLOTS-1:0] alarm_slots
);

  `include "brk_defs.vh"

  localparam STATE_W = `BRK_EV_STATE_W;
  localparam COUNT_W = `BRK_EV_COUNT_W;
  localparam SLOT_W = `BRK_SLOT_W(NUM_SLOTS);

  reg  [        NUM_SLOTS-1:0] parity_reg;
  wire [        NUM_SLOTS-1:0] renewed;
  wire [STATE_W*NUM_SLOTS-1:0] stored_state;
  wire [STATE_W*NUM_SLOTS-1:0] current_state;
  wire [COUNT_W*NUM_SLOTS-1:0] current_count;
  wire [          COUNT_W-1:0] base_count;
  wire                         cand_expired;
  wire                         still_expired;

  // A swap advances a generation by one at most, so a change of its lowest
  // bit marks a renewed slot. The slot reads as MONITOR from the cycle after
  // the swap, and its flops clear one cycle later.
  always @(posedge clk) begin
    if (!rst_n) parity_reg <= {NUM_SLOTS{1'b0}};
    else parity_reg <= table_parity;
  end

  assign renewed = ~table_live | (table_parity ^ parity_reg);

  genvar s;
  generate
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin : g_slot
      localparam [SLOT_W-1:0] SLOT_ID = s;

      reg  [STATE_W-1:0] state_reg;
      reg  [COUNT_W-1:0] count_reg;
      wire [STATE_W-1:0] state;

      always @(posedge clk) begin
        if (!rst_n || run_start) begin
          state_reg <= EV_MONITOR;
          count_reg <= {COUNT_W{1'b0}};
        end else if (update && update_slot == SLOT_ID) begin
          state_reg <= next_state;
          count_reg <= next_count;
        end else if (renewed[s]) begin
          state_reg <= EV_MONITOR;
          count_reg <= {COUNT_W{1'b0}};
        end
      end

      assign state = renewed[s] ? EV_MONITOR : state_reg;
      assign current_state[STATE_W*s+:STATE_W] = state;
      assign current_count[COUNT_W*s+:COUNT_W] = renewed[s] ? {COUNT_W{1'b0}} : count_reg;

      assign slot_state[STATE_W*s+:STATE_W] = state;
      assign alarm_slots[s] = state == EV_ALARM;

      // Decode the held flag from the flops alone, to keep the table off the
      // path into the tracker. The tracker masks the renewed slots itself.
      assign stored_state[STATE_W*s+:STATE_W] = state_reg;
      assign slot_held[s] = (stored_state[STATE_W*s+:STATE_W] == EV_CANDIDATE) |
          (stored_state[STATE_W*s+:STATE_W] == EV_STILL) |
          (stored_state[STATE_W*s+:STATE_W] == EV_ALARM);
    end
  endgenerate

  // Next state of the deciding slot
  assign base_state = current_state[STATE_W*update_slot+:STATE_W];
  assign base_count = current_count[COUNT_W*update_slot+:COUNT_W];
  assign cand_expired = cand_zero | (base_count >= cand_limit);
  assign still_expired = still_zero | (base_count >= still_limit);

  always @* begin
    next_state = base_state;
    next_count = base_count;
    if (update_live && update_column) begin
      case (base_state)
        EV_MONITOR: begin
          if (motion_on) next_state = EV_MOTION;
        end
        EV_MOTION: begin
          if (swing) begin
            next_state = EV_CANDIDATE;
            next_count = {COUNT_W{1'b0}};
          end else if (motion_off) begin
            next_state = EV_MONITOR;
          end
        end
        EV_CANDIDATE: begin
          if (still_in) begin
            next_state = EV_STILL;
            next_count = {COUNT_W{1'b0}};
          end else if (cand_expired) begin
            next_state = EV_MOTION;
            next_count = {COUNT_W{1'b0}};
          end else begin
            next_count = base_count + 1'b1;
          end
        end
        EV_STILL: begin
          if (still_out) begin
            next_state = EV_MOTION;
            next_count = {COUNT_W{1'b0}};
          end else if (still_in && still_expired) begin
            next_state = EV_ALARM;
            next_count = {COUNT_W{1'b0}};
          end else if (still_in) begin
            next_count = base_count + 1'b1;
          end
        end
        EV_ALARM: begin
          if (motion_on) next_state = EV_MOTION;
        end
        default: begin
          next_state = EV_MONITOR;
          next_count = {COUNT_W{1'b0}};
        end
      endcase
    end
  end

endmodule
