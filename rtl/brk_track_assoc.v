// Bracken-RSP tracker association and births

`include "brk_widths.vh"

module brk_track_assoc #(
    parameter NUM_SLOTS = 8
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      start,
    input  wire [                 `BRK_MAX_DETS-1:0] det_valid,
    input  wire [               `BRK_DET_BINS_W-1:0] det_bin,
    input  wire [             `BRK_DET_ANGLES_W-1:0] det_angle,
    input  wire [                     NUM_SLOTS-1:0] slot_active,
    input  wire [                     NUM_SLOTS-1:0] slot_free,
    input  wire [                     NUM_SLOTS-1:0] slot_expiring,
    input  wire [                     NUM_SLOTS-1:0] slot_held,
    input  wire [`BRK_SLOT_CENTRES_W(NUM_SLOTS)-1:0] slot_centre,
    input  wire [ `BRK_SLOT_RANGES_W(NUM_SLOTS)-1:0] slot_start,
    input  wire [`BRK_SLOT_CENTRES_W(NUM_SLOTS)-1:0] slot_last,
    input  wire [ `BRK_SLOT_ANGLES_W(NUM_SLOTS)-1:0] slot_angle,
    input  wire [             `BRK_GATE_RANGE_W-1:0] gate_range,
    input  wire [             `BRK_GATE_ANGLE_W-1:0] gate_angle,
    output wire                                      done,
    output wire [                     NUM_SLOTS-1:0] picked,
    output wire [                     NUM_SLOTS-1:0] assigned,
    output wire [                     NUM_SLOTS-1:0] claimed,
    output wire [ `BRK_SLOT_RANGES_W(NUM_SLOTS)-1:0] slot_det_bin,
    output wire [ `BRK_SLOT_ANGLES_W(NUM_SLOTS)-1:0] slot_det_angle,
    output wire                                      busy
);

  localparam MAX_DET = `BRK_MAX_DETS;
  localparam RANGE_W = `BRK_RANGE_W;
  localparam CENTRE_W = `BRK_CENTRE_W;
  localparam ANGLE_W = `BRK_ANGLE_W;
  localparam DET_W = 4;
  localparam SLOT_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam DIST_W = 10;
  localparam [SLOT_W-1:0] LAST_SLOT = {SLOT_W{1'b1}};

  // Phases
  localparam [2:0] AS_IDLE = 3'd0;
  localparam [2:0] AS_PICK = 3'd1;
  localparam [2:0] AS_RESOLVE = 3'd2;
  localparam [2:0] AS_FREE = 3'd3;
  localparam [2:0] AS_BIRTH = 3'd4;

  reg [2:0] phase_reg;
  reg claim_step_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [DET_W-1:0] det_reg;
  reg done_reg;

  // Pair under test: gate and distance
  wire [RANGE_W-1:0] pair_bin = det_bin[det_reg*RANGE_W+:RANGE_W];
  wire [ANGLE_W-1:0] pair_det_angle = det_angle[det_reg*ANGLE_W+:ANGLE_W];
  wire [CENTRE_W-1:0] pair_centre = slot_centre[slot_reg*CENTRE_W+:CENTRE_W];
  wire [ANGLE_W-1:0] pair_slot_angle = slot_angle[slot_reg*ANGLE_W+:ANGLE_W];
  wire [9:0] range_diff = {2'b00, pair_bin} - {1'b0, pair_centre};
  wire [9:0] range_dist = range_diff[9] ? ~range_diff + 1'b1 : range_diff;
  wire [           4:0] angle_diff = {pair_det_angle[3], pair_det_angle} -
      {pair_slot_angle[3], pair_slot_angle};
  wire [4:0] angle_dist = angle_diff[4] ? ~angle_diff + 1'b1 : angle_diff;
  wire                  in_gate = slot_active[slot_reg] & det_valid[det_reg] &
      (range_dist <= {2'b00, gate_range}) & (angle_dist <= {1'b0, gate_angle});
  wire [DIST_W-1:0] distance = range_dist + {5'd0, angle_dist};

  // A held slot picks only inside its own span
  wire inside_span = (pair_bin >= slot_start[slot_reg*RANGE_W+:RANGE_W]) &
      ({1'b0, pair_bin} <= slot_last[slot_reg*CENTRE_W+:CENTRE_W]);
  wire may_pick = in_gate & (~slot_held[slot_reg] | inside_span);

  reg pair_valid_reg;
  reg pair_gate_reg;
  reg pair_pick_reg;
  reg [DIST_W-1:0] pair_dist_reg;
  reg [SLOT_W-1:0] pair_slot_reg;
  reg [DET_W-1:0] pair_det_reg;

  always @(posedge clk) begin
    if (!rst_n) pair_valid_reg <= 1'b0;
    else pair_valid_reg <= phase_reg == AS_PICK;
  end

  always @(posedge clk) begin
    pair_gate_reg <= in_gate;
    pair_pick_reg <= may_pick;
    pair_dist_reg <= distance;
    pair_slot_reg <= slot_reg;
    pair_det_reg  <= det_reg;
  end

  // Each slot's pick: the nearest gated detection, the lower index on ties
  reg [NUM_SLOTS-1:0] pick_valid_reg;
  reg [NUM_SLOTS*DET_W-1:0] pick_det_reg;
  reg [NUM_SLOTS*DIST_W-1:0] pick_dist_reg;
  wire [DIST_W-1:0] held_dist = pick_dist_reg[pair_slot_reg*DIST_W+:DIST_W];
  wire better = pair_pick_reg & (~pick_valid_reg[pair_slot_reg] | (pair_dist_reg < held_dist));

  always @(posedge clk) begin
    if (start) begin
      pick_valid_reg <= {NUM_SLOTS{1'b0}};
    end else if (pair_valid_reg & better) begin
      pick_valid_reg[pair_slot_reg] <= 1'b1;
    end
    if (pair_valid_reg & better) begin
      pick_det_reg[pair_slot_reg*DET_W+:DET_W]    <= pair_det_reg;
      pick_dist_reg[pair_slot_reg*DIST_W+:DIST_W] <= pair_dist_reg;
    end
  end

  // Detections inside any slot's gate never claim a slot
  reg [MAX_DET-1:0] gated_reg;

  always @(posedge clk) begin
    if (start) begin
      gated_reg <= {MAX_DET{1'b0}};
    end else if (pair_valid_reg & pair_gate_reg) begin
      gated_reg[pair_det_reg] <= 1'b1;
    end
  end

  // Shared detections go to the nearest slot, the lower slot on ties
  reg [MAX_DET-1:0] owner_valid_reg;
  reg [MAX_DET*SLOT_W-1:0] owner_slot_reg;
  reg [MAX_DET*DIST_W-1:0] owner_dist_reg;
  wire [DET_W-1:0] slot_pick = pick_det_reg[slot_reg*DET_W+:DET_W];
  wire [DIST_W-1:0] slot_dist = pick_dist_reg[slot_reg*DIST_W+:DIST_W];
  wire                       owns = pick_valid_reg[slot_reg] &
      (~owner_valid_reg[slot_pick] | (slot_dist < owner_dist_reg[slot_pick*DIST_W+:DIST_W]));

  always @(posedge clk) begin
    if (start) begin
      owner_valid_reg <= {MAX_DET{1'b0}};
    end else if ((phase_reg == AS_RESOLVE) & owns) begin
      owner_valid_reg[slot_pick] <= 1'b1;
    end
    if ((phase_reg == AS_RESOLVE) & owns) begin
      owner_slot_reg[slot_pick*SLOT_W+:SLOT_W] <= slot_reg;
      owner_dist_reg[slot_pick*DIST_W+:DIST_W] <= slot_dist;
    end
  end

  // Unowned detections claim the lowest free slot, in detection order; slots
  // freed by this hop's update count as free. Each detection takes two
  // cycles: a test against the gates of this run's earlier claims, then the
  // claim.
  wire [NUM_SLOTS-1:0] won;
  reg [NUM_SLOTS-1:0] free_reg;
  reg [NUM_SLOTS-1:0] claimed_reg;
  reg [NUM_SLOTS*DET_W-1:0] claim_det_reg;
  reg [NUM_SLOTS*RANGE_W-1:0] claim_bin_reg;
  reg [NUM_SLOTS*ANGLE_W-1:0] claim_angle_reg;
  reg near_claim_reg;
  wire [NUM_SLOTS-1:0] near_claim;
  wire [NUM_SLOTS-1:0] lowest_free = free_reg & ~(free_reg - 1'b1);
  wire                 claiming = (phase_reg == AS_BIRTH) & claim_step_reg & det_valid[det_reg] &
      ~owner_valid_reg[det_reg] & ~gated_reg[det_reg] & ~near_claim_reg &
      (free_reg != {NUM_SLOTS{1'b0}});

  genvar claim;
  generate
    for (claim = 0; claim < NUM_SLOTS; claim = claim + 1) begin : g_near
      wire [ANGLE_W-1:0] claim_angle = claim_angle_reg[claim*ANGLE_W+:ANGLE_W];
      wire [8:0] claim_diff = {1'b0, pair_bin} - {1'b0, claim_bin_reg[claim*RANGE_W+:RANGE_W]};
      wire [8:0] claim_range = claim_diff[8] ? ~claim_diff + 1'b1 : claim_diff;
      wire [4:0] claim_angle_diff = {pair_det_angle[3], pair_det_angle} -
          {claim_angle[3], claim_angle};
      wire [4:0] claim_angle_dist = claim_angle_diff[4] ? ~claim_angle_diff + 1'b1 :
          claim_angle_diff;

      assign near_claim[claim] = claimed_reg[claim] & (claim_range <= {1'b0, gate_range}) &
          (claim_angle_dist <= {1'b0, gate_angle});
    end
  endgenerate

  always @(posedge clk) begin
    near_claim_reg <= |near_claim;
  end

  always @(posedge clk) begin
    if (start) begin
      free_reg    <= {NUM_SLOTS{1'b0}};
      claimed_reg <= {NUM_SLOTS{1'b0}};
    end else if (phase_reg == AS_FREE) begin
      free_reg <= slot_free | (slot_expiring & ~won);
    end else if (claiming) begin
      free_reg    <= free_reg & ~lowest_free;
      claimed_reg <= claimed_reg | lowest_free;
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_claim
      always @(posedge clk) begin
        if (claiming & lowest_free[slot]) begin
          claim_det_reg[slot*DET_W+:DET_W]       <= det_reg;
          claim_bin_reg[slot*RANGE_W+:RANGE_W]   <= pair_bin;
          claim_angle_reg[slot*ANGLE_W+:ANGLE_W] <= pair_det_angle;
        end
      end
    end
  endgenerate

  // Sequencing: slots by detections, then slots, then detections
  wire slot_end = slot_reg == LAST_SLOT;
  wire det_end = &det_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg      <= AS_IDLE;
      claim_step_reg <= 1'b0;
      done_reg       <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (phase_reg)
        AS_IDLE: begin
          claim_step_reg <= 1'b0;
          if (start) phase_reg <= AS_PICK;
        end
        AS_PICK: if (slot_end & det_end) phase_reg <= AS_RESOLVE;
        AS_RESOLVE: if (slot_end & ~pair_valid_reg) phase_reg <= AS_FREE;
        AS_FREE: phase_reg <= AS_BIRTH;
        default: begin
          claim_step_reg <= ~claim_step_reg;
          if (det_end & claim_step_reg) begin
            phase_reg <= AS_IDLE;
            done_reg  <= 1'b1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      slot_reg <= {SLOT_W{1'b0}};
      det_reg  <= {DET_W{1'b0}};
    end else begin
      case (phase_reg)
        AS_PICK: begin
          det_reg <= det_reg + 1'b1;
          if (det_end) slot_reg <= slot_end ? {SLOT_W{1'b0}} : slot_reg + 1'b1;
        end
        AS_RESOLVE: begin
          if (~pair_valid_reg) slot_reg <= slot_end ? {SLOT_W{1'b0}} : slot_reg + 1'b1;
          det_reg <= {DET_W{1'b0}};
        end
        AS_BIRTH: if (claim_step_reg) det_reg <= det_reg + 1'b1;
        default:  ;
      endcase
    end
  end

  // Results per slot
  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_result
      wire [DET_W-1:0] pick = pick_det_reg[slot*DET_W+:DET_W];
      localparam [SLOT_W-1:0] SLOT_ID = slot;

      assign won[slot] = pick_valid_reg[slot] & owner_valid_reg[pick] &
          (owner_slot_reg[pick*SLOT_W+:SLOT_W] == SLOT_ID);
      wire [DET_W-1:0] det = claimed_reg[slot] ? claim_det_reg[slot*DET_W+:DET_W] : pick;

      assign assigned[slot] = won[slot];
      assign claimed[slot] = claimed_reg[slot];
      assign slot_det_bin[slot*RANGE_W+:RANGE_W] = det_bin[det*RANGE_W+:RANGE_W];
      assign slot_det_angle[slot*ANGLE_W+:ANGLE_W] = det_angle[det*ANGLE_W+:ANGLE_W];
    end
  endgenerate

  assign picked = pick_valid_reg;
  assign done   = done_reg;
  assign busy   = (phase_reg != AS_IDLE) | pair_valid_reg | done_reg;

endmodule
