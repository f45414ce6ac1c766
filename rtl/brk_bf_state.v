// Bracken-RSP beamformer per-slot state

module brk_bf_state #(
    parameter NUM_SLOTS = 8
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         run_start,
    input  wire [      8*NUM_SLOTS-1:0] table_gen,
    input  wire [$clog2(NUM_SLOTS)-1:0] lookup_slot,
    output wire [                  6:0] lookup_velocity,
    input  wire                         cen_valid,
    input  wire [                  3:0] cen_slot,
    input  wire [                  7:0] cen_gen,
    input  wire [                  7:0] cen_value,
    input  wire                         wb_valid,
    input  wire [$clog2(NUM_SLOTS)-1:0] wb_slot,
    input  wire [                 47:0] wb_sample,
    input  wire                         wb_hop_start,
    input  wire [                  2:0] wb_hop_index,
    output wire [      8*NUM_SLOTS-1:0] fill,
    output wire [     24*NUM_SLOTS-1:0] largest,
    output reg                          done_valid,
    output reg  [$clog2(NUM_SLOTS)-1:0] done_slot
);

  localparam SLOT_W = $clog2(NUM_SLOTS);
  localparam MAG_W = 24;
  localparam HOPS = 8;
  localparam [7:0] FULL = 8'd128;

  // Per-slot state of the current generation
  reg     [       7:0] gen_reg                        [     0:NUM_SLOTS-1];
  reg     [       7:0] fill_reg                       [     0:NUM_SLOTS-1];
  reg     [       6:0] velocity_reg                   [     0:NUM_SLOTS-1];
  reg     [ MAG_W-1:0] hop_max_reg                    [0:NUM_SLOTS*HOPS-1];
  reg     [ MAG_W-1:0] largest_reg                    [     0:NUM_SLOTS-1];

  // Magnitude stage
  reg                  mag_valid_reg;
  reg     [SLOT_W-1:0] mag_slot_reg;
  reg     [ MAG_W-1:0] abs_re_reg;
  reg     [ MAG_W-1:0] abs_im_reg;
  reg                  mag_hop_start_reg;
  reg     [       2:0] mag_hop_index_reg;

  // Update stage
  reg                  update_valid_reg;
  reg     [SLOT_W-1:0] update_slot_reg;
  reg     [ MAG_W-1:0] update_mag_reg;
  reg     [ MAG_W-1:0] update_old_reg;
  reg                  update_new_gen_reg;
  reg                  update_hop_start_reg;
  reg     [       2:0] update_hop_index_reg;

  // Largest-of-eight tree
  reg                  tree_valid_reg                 [               0:2];
  reg     [SLOT_W-1:0] tree_slot_reg                  [               0:2];
  reg     [ MAG_W-1:0] tree_1_reg                     [               0:3];
  reg     [ MAG_W-1:0] tree_2_reg                     [               0:1];

  wire    [ MAG_W-1:0] sample_re;
  wire    [ MAG_W-1:0] sample_im;
  wire    [ MAG_W-1:0] update_max;
  wire    [SLOT_W+2:0] update_entry;
  wire                 cen_match;
  wire    [       7:0] slot_table_gen                 [     0:NUM_SLOTS-1];

  wire                 unused_cen_sign = cen_value[7];

  integer              slot;
  integer              hop;
  integer              pair;

  // Centroid of the current generation, zero for a new one
  assign lookup_velocity = (gen_reg[lookup_slot] == slot_table_gen[lookup_slot]) ?
      velocity_reg[lookup_slot] : 7'd0;

  // Take absolute values of both parts
  assign sample_re = wb_sample[MAG_W-1:0];
  assign sample_im = wb_sample[2*MAG_W-1:MAG_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      mag_valid_reg <= 1'b0;
    end else begin
      mag_valid_reg <= wb_valid & ~run_start;
    end
  end

  always @(posedge clk) begin
    mag_slot_reg      <= wb_slot;
    abs_re_reg        <= sample_re[MAG_W-1] ? ~sample_re + 1'b1 : sample_re;
    abs_im_reg        <= sample_im[MAG_W-1] ? ~sample_im + 1'b1 : sample_im;
    mag_hop_start_reg <= wb_hop_start;
    mag_hop_index_reg <= wb_hop_index;
  end

  // Pick the larger part and fetch the hop entry
  always @(posedge clk) begin
    if (!rst_n) begin
      update_valid_reg <= 1'b0;
    end else begin
      update_valid_reg <= mag_valid_reg & ~run_start;
    end
  end

  always @(posedge clk) begin
    update_slot_reg      <= mag_slot_reg;
    update_mag_reg       <= (abs_re_reg > abs_im_reg) ? abs_re_reg : abs_im_reg;
    update_old_reg       <= hop_max_reg[{mag_slot_reg, mag_hop_index_reg}];
    update_new_gen_reg   <= gen_reg[mag_slot_reg] != slot_table_gen[mag_slot_reg];
    update_hop_start_reg <= mag_hop_start_reg;
    update_hop_index_reg <= mag_hop_index_reg;
  end

  // Update generation, fill count, hop maximum and centroid
  assign update_max = (update_new_gen_reg || update_hop_start_reg ||
                       (update_mag_reg > update_old_reg)) ? update_mag_reg : update_old_reg;
  assign update_entry = {update_slot_reg, update_hop_index_reg};
  assign cen_match = cen_gen == gen_reg[cen_slot[SLOT_W-1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        gen_reg[slot]  <= 8'd0;
        fill_reg[slot] <= 8'd0;
        for (hop = 0; hop < HOPS; hop = hop + 1) begin
          hop_max_reg[slot*HOPS+hop] <= {MAG_W{1'b0}};
        end
      end
    end else if (run_start) begin
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        fill_reg[slot] <= 8'd0;
        for (hop = 0; hop < HOPS; hop = hop + 1) begin
          hop_max_reg[slot*HOPS+hop] <= {MAG_W{1'b0}};
        end
      end
    end else if (update_valid_reg) begin
      gen_reg[update_slot_reg] <= slot_table_gen[update_slot_reg];
      if (update_new_gen_reg) begin
        fill_reg[update_slot_reg] <= 8'd1;
        for (hop = 0; hop < HOPS; hop = hop + 1) begin
          hop_max_reg[{update_slot_reg, hop[2:0]}] <= {MAG_W{1'b0}};
        end
      end else if (fill_reg[update_slot_reg] != FULL) begin
        fill_reg[update_slot_reg] <= fill_reg[update_slot_reg] + 8'd1;
      end
      hop_max_reg[update_entry] <= update_max;
    end
  end

  // Replace the centroid from a column of the current generation
  always @(posedge clk) begin
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      if (!rst_n || run_start) begin
        velocity_reg[slot] <= 7'd0;
      end else if (update_valid_reg && update_new_gen_reg && update_slot_reg == slot[SLOT_W-1:0]) begin
        velocity_reg[slot] <= 7'd0;
      end else if (cen_valid && cen_match && cen_slot == slot[3:0]) begin
        velocity_reg[slot] <= cen_value[6:0];
      end
    end
  end

  // Reduce the eight hop maxima of the updated slot
  always @(posedge clk) begin
    if (!rst_n) begin
      tree_valid_reg[0] <= 1'b0;
      tree_valid_reg[1] <= 1'b0;
      tree_valid_reg[2] <= 1'b0;
      done_valid        <= 1'b0;
    end else begin
      tree_valid_reg[0] <= update_valid_reg & ~run_start;
      tree_valid_reg[1] <= tree_valid_reg[0] & ~run_start;
      tree_valid_reg[2] <= tree_valid_reg[1] & ~run_start;
      done_valid        <= tree_valid_reg[2] & ~run_start;
    end
  end

  always @(posedge clk) begin
    tree_slot_reg[0] <= update_slot_reg;
    tree_slot_reg[1] <= tree_slot_reg[0];
    tree_slot_reg[2] <= tree_slot_reg[1];
    done_slot        <= tree_slot_reg[2];
  end

  always @(posedge clk) begin
    for (pair = 0; pair < 4; pair = pair + 1) begin
      tree_1_reg[pair] <= (hop_max_reg[{tree_slot_reg[0], pair[1:0], 1'b0}] >
                           hop_max_reg[{tree_slot_reg[0], pair[1:0], 1'b1}]) ?
          hop_max_reg[{tree_slot_reg[0], pair[1:0], 1'b0}] :
          hop_max_reg[{tree_slot_reg[0], pair[1:0], 1'b1}];
    end
    for (pair = 0; pair < 2; pair = pair + 1) begin
      tree_2_reg[pair] <= (tree_1_reg[2*pair] > tree_1_reg[2*pair+1]) ?
          tree_1_reg[2*pair] : tree_1_reg[2*pair+1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        largest_reg[slot] <= {MAG_W{1'b0}};
      end
    end else if (run_start) begin
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        largest_reg[slot] <= {MAG_W{1'b0}};
      end
    end else if (tree_valid_reg[2]) begin
      largest_reg[tree_slot_reg[2]] <= (tree_2_reg[0] > tree_2_reg[1]) ? tree_2_reg[0] :
          tree_2_reg[1];
    end
  end

  // Unpack the table and flatten the outputs
  genvar index;
  generate
    for (index = 0; index < NUM_SLOTS; index = index + 1) begin : g_slot
      assign slot_table_gen[index] = table_gen[8*index+:8];
      assign fill[8*index+:8]      = fill_reg[index];
      assign largest[24*index+:24] = largest_reg[index];
    end
  endgenerate

endmodule
