// Bracken-RSP ingest descriptors and admission

`include "brk_widths.vh"

module brk_ingest_desc #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     start,
    input  wire [              3:0] rec_valid,
    input  wire                     rec_chirp,
    input  wire                     rec_bank,
    input  wire [             11:0] rec_cause,
    input  wire [              2:0] resolved_count,
    input  wire [              3:0] alpha_now,
    input  wire [              7:0] bank_alpha,
    input  wire [              7:0] bank_clip,
    input  wire                     acq_start,
    input  wire                     acq_start_bank,
    input  wire                     acq_abort,
    input  wire                     acq_abort_bank,
    input  wire                     rd_active,
    input  wire                     rd_bank,
    input  wire                     rd_release,
    input  wire                     cv_release,
    input  wire [`BRK_CV_TAG_W-1:0] cv_release_tag,
    input  wire [              1:0] hp_bank_busy,
    input  wire                     cv_hold,
    input  wire [`BRK_CV_TAG_W-5:0] cv_hold_hop,
    output wire                     desc_valid,
    output wire [  `BRK_DESC_W-1:0] desc_data,
    input  wire                     desc_done,
    output wire                     rd_start,
    output wire                     rd_start_bank,
    output wire [              1:0] bank_busy,
    output wire                     congested_next,
    output wire                     pending
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  // Queue of resolved slots waiting for their descriptor
  localparam DEPTH = 16;
  localparam PTR_W = 4;
  localparam COUNT_W = PTR_W + 1;
  localparam [COUNT_W-1:0] CONGEST_LEVEL = 8;
  localparam ENTRY_W = 9;
  localparam E_ALPHA_LSB = 0;
  localparam E_CAUSE_LSB = 4;
  localparam E_BANK = 7;
  localparam E_CHIRP = 8;
  localparam RAMP_W = 5;
  localparam [RAMP_W-1:0] LAST_RAMP = RAMPS_PER_HOP - 1;
  localparam HELD_W = $clog2(`BRK_CLUT_DESC_DEPTH) + 1;
  localparam [HELD_W-1:0] HELD_LIMIT = `BRK_CLUT_DESC_DEPTH;

  reg  [ ENTRY_W-1:0] queue_reg         [ 0:DEPTH-1];
  reg  [   PTR_W-1:0] write_ptr_reg;
  reg  [   PTR_W-1:0] read_ptr_reg;
  reg  [ COUNT_W-1:0] count_reg;

  reg  [  RAMP_W-1:0] desc_ramp_reg;
  reg  [        31:0] desc_hop_reg;
  wire [        31:0] desc_hop_plus_one;
  reg                 tx0_gap_reg;
  reg                 hop_has_chirp_reg;
  reg  [  NUM_TX-1:0] tx_busy_reg;
  reg  [CV_TAG_W-1:0] owner_tag_reg     [0:NUM_TX-1];
  wire [  NUM_TX-1:0] group_free;
  reg  [         1:0] bank_busy_reg;
  reg                 desc_valid_reg;
  reg  [  DESC_W-1:0] desc_data_reg;

  brk_ingest_hop_incr u_desc_hop_incr (
      .clk           (clk),
      .rst_n         (rst_n),
      .value         (desc_hop_reg),
      .value_plus_one(desc_hop_plus_one)
  );

  // Pack this cycle's records
  wire [ENTRY_W-1:0] record[0:3];
  wire [2:0] write_offset[0:3];
  wire [2:0] valid0 = {2'b00, rec_valid[0]};
  wire [2:0] valid1 = {2'b00, rec_valid[1]};
  wire [2:0] valid2 = {2'b00, rec_valid[2]};
  wire [2:0] valid3 = {2'b00, rec_valid[3]};
  wire [2:0] write_count = valid0 + valid1 + valid2 + valid3;

  assign record[0] = {rec_chirp, rec_bank, rec_cause[2:0], alpha_now};
  assign record[1] = {1'b0, 1'b0, rec_cause[5:3], alpha_now};
  assign record[2] = {1'b0, 1'b0, rec_cause[8:6], alpha_now};
  assign record[3] = {1'b0, 1'b0, rec_cause[11:9], alpha_now};
  assign write_offset[0] = 3'd0;
  assign write_offset[1] = valid0;
  assign write_offset[2] = valid0 + valid1;
  assign write_offset[3] = valid0 + valid1 + valid2;

  // Head of the queue
  wire [ENTRY_W-1:0] head = queue_reg[read_ptr_reg];
  wire head_valid = (count_reg != {COUNT_W{1'b0}});
  wire head_chirp = head[E_CHIRP];
  wire head_bank = head[E_BANK];
  wire head_tx = (NUM_TX == 2) ? desc_ramp_reg[0] : 1'b0;
  wire first_chirp = ~hop_has_chirp_reg;
  wire tx_free = head_tx ? group_free[NUM_TX-1] : group_free[0];
  wire hop_power_free = ~hp_bank_busy[desc_hop_reg[0]];

  // Hold back the chirps of later hops while the tracker may still read the
  // channel vectors of a closed hop, told apart by the hop number modulo 8 as
  // the release tags are
  wire vectors_held = cv_hold & (desc_hop_reg[CV_TAG_W-5:0] != cv_hold_hop);

  // Issue a slot only while the clutter filter has room for its descriptor.
  // A descriptor stays there until its chirp's last clutter output, so gaps
  // issued behind a chirp in read-out would otherwise pile up past the depth.
  reg  [HELD_W-1:0] held_reg;
  wire              desc_room = held_reg < HELD_LIMIT;

  // Admit a chirp only when everything its read-out writes has been released.
  // The queue drains after a stop, so every slot resolved before it is read
  // out and the last slot of a hop that ended before it reaches the tracker.
  wire admit = head_valid & head_chirp & desc_room & ~rd_active & tx_free &
      (~first_chirp | hop_power_free) & ~vectors_held;
  wire issue = head_valid & desc_room & (~head_chirp | admit);

  // Count descriptors from issue until the clutter filter is done with them
  always @(posedge clk) begin
    if (!rst_n) held_reg <= {HELD_W{1'b0}};
    else held_reg <= held_reg + {{(HELD_W - 1) {1'b0}}, issue} - {{(HELD_W - 1) {1'b0}}, desc_done};
  end

  // Descriptor fields
  wire head_gap = ~head_chirp;
  wire last_tx = (NUM_TX == 2) ? desc_ramp_reg[0] : 1'b1;
  wire [3:0] sample = (NUM_TX == 2) ? desc_ramp_reg[4:1] : desc_ramp_reg[3:0];
  wire [3:0] clip_flags = head_chirp ? (head_bank ? bank_clip[7:4] : bank_clip[3:0]) : 4'd0;
  wire [3:0] alpha_value = head_chirp ? (head_bank ? bank_alpha[7:4] : bank_alpha[3:0]) :
      head[E_ALPHA_LSB+:4];
  wire pair_gap = (NUM_TX == 2) ? (tx0_gap_reg | head_gap) : head_gap;
  wire [DESC_W-1:0] desc_next;

  assign desc_next[DESC_HOP_LSB+:HOP_W] = desc_hop_reg;
  assign desc_next[DESC_SAMPLE_LSB+:4]  = sample;
  assign desc_next[DESC_TX]             = head_tx;
  assign desc_next[DESC_GAP]            = head_gap;
  assign desc_next[DESC_CAUSE_LSB+:3]   = head[E_CAUSE_LSB+:3];
  assign desc_next[DESC_CLIP_LSB+:4]    = clip_flags;
  assign desc_next[DESC_ALPHA_LSB+:4]   = alpha_value;
  assign desc_next[DESC_FIRST]          = (desc_ramp_reg == {RAMP_W{1'b0}});
  assign desc_next[DESC_LAST]           = (desc_ramp_reg == LAST_RAMP);
  assign desc_next[DESC_SAMPLE_GAP]     = last_tx & pair_gap;

  // Queue pointers and records
  wire [COUNT_W-1:0] count_next = count_reg + {2'b00, write_count} -
      {{(COUNT_W - 1) {1'b0}}, issue};
  integer slot;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
    end else begin
      write_ptr_reg <= write_ptr_reg + {1'b0, write_count};
      if (issue) read_ptr_reg <= read_ptr_reg + 1'b1;
      count_reg <= count_next;
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < 4; slot = slot + 1) begin
      if (rec_valid[slot]) queue_reg[write_ptr_reg+{1'b0, write_offset[slot]}] <= record[slot];
    end
  end

  // Slot position of the next descriptor
  always @(posedge clk) begin
    if (!rst_n || start) begin
      desc_ramp_reg     <= {RAMP_W{1'b0}};
      desc_hop_reg      <= 32'd0;
      tx0_gap_reg       <= 1'b0;
      hop_has_chirp_reg <= 1'b0;
    end else if (issue) begin
      if (desc_ramp_reg == LAST_RAMP) begin
        desc_ramp_reg     <= {RAMP_W{1'b0}};
        desc_hop_reg      <= desc_hop_plus_one;
        hop_has_chirp_reg <= 1'b0;
      end else begin
        desc_ramp_reg <= desc_ramp_reg + 1'b1;
        if (admit) hop_has_chirp_reg <= 1'b1;
      end
      if (!head_tx) tx0_gap_reg <= head_gap;
    end
  end

  // Channel-vector groups, each claimed at admission by its chirp's sample and
  // freed by the release of that sample
  wire [CV_TAG_W-1:0] head_tag = {desc_hop_reg[CV_TAG_W-5:0], sample};

  // A TX1 gap makes its sample a gap, whose channel vectors nothing reads, so
  // its issue frees the TX0 group of the same sample at once. Waiting for the
  // sample's release would hold the next TX0 chirp behind the gap's whole
  // beamformer pass when the gap resolves late (a ramp cut by the next strobe).
  wire gap_frees_tx0 = issue & head_gap & head_tx & (owner_tag_reg[0] == head_tag);

  genvar group;
  generate
    for (group = 0; group < NUM_TX; group = group + 1) begin : g_group
      localparam [0:0] GROUP_TX = group;
      wire claim = admit & (head_tx == GROUP_TX);
      wire released = cv_release & (cv_release_tag == owner_tag_reg[group]);
      wire dropped = (GROUP_TX == 1'b0) & gap_frees_tx0;

      assign group_free[group] = ~tx_busy_reg[group] | released;

      always @(posedge clk) begin
        if (!rst_n || start) begin
          tx_busy_reg[group]   <= 1'b0;
          owner_tag_reg[group] <= {CV_TAG_W{1'b0}};
        end else if (claim) begin
          tx_busy_reg[group]   <= 1'b1;
          owner_tag_reg[group] <= head_tag;
        end else if (released || dropped) begin
          tx_busy_reg[group] <= 1'b0;
        end
      end
    end
  endgenerate

  // Chirp banks, busy from acquisition start to read-out end
  reg [1:0] bank_busy_next;

  always @(*) begin
    bank_busy_next = bank_busy_reg;
    if (rd_release) bank_busy_next[rd_bank] = 1'b0;
    if (acq_abort) bank_busy_next[acq_abort_bank] = 1'b0;
    if (acq_start) bank_busy_next[acq_start_bank] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) bank_busy_reg <= 2'b00;
    else bank_busy_reg <= bank_busy_next;
  end

  // Descriptor output
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_valid_reg <= 1'b0;
      desc_data_reg  <= {DESC_W{1'b0}};
    end else begin
      desc_valid_reg <= issue;
      if (issue) desc_data_reg <= desc_next;
    end
  end

  assign desc_valid    = desc_valid_reg;
  assign desc_data     = desc_data_reg;
  assign rd_start      = admit;
  assign rd_start_bank = head_bank;
  assign bank_busy     = bank_busy_reg;
  assign congested_next = ~start & ((count_next + {2'b00, resolved_count}) >= CONGEST_LEVEL);
  assign pending       = head_valid | (|rec_valid) | desc_valid_reg;

endmodule
