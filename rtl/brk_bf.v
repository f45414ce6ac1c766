// Bracken-RSP beamformer and slow-time rings

`include "brk_widths.vh"

module brk_bf #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                            clk,
    input  wire                                            rst_n,
    input  wire                                            run_start,
    input  wire                                            chirp_done_valid,
    input  wire [                         `BRK_DESC_W-1:0] chirp_done_desc,
    output wire                                            cv_rd_en,
    output wire [`BRK_CV_AW(NUM_TX, SAMPLES_PER_RAMP)-1:0] cv_rd_addr,
    input  wire [                    `BRK_PROF_DATA_W-1:0] cv_rd_data,
    output wire                                            swap_req,
    input  wire                                            swap_ack,
    input  wire [             `BRK_TABLE_W(NUM_SLOTS)-1:0] track_table,
    input  wire                                            stft_read_done,
    input  wire                                            cen_valid,
    input  wire [                     `BRK_SLOT_NUM_W-1:0] cen_slot,
    input  wire [                          `BRK_GEN_W-1:0] cen_gen,
    input  wire [                     `BRK_CENTROID_W-1:0] cen_value,
    input  wire                                            cen_done,
    output wire                                            sample_valid,
    output wire                                            sample_last,
    output wire                                            sample_gap,
    output wire [                       `BRK_CV_TAG_W-1:0] sample_tag,
    input  wire                                            ring_rd_en,
    input  wire [             `BRK_RING_AW(NUM_SLOTS)-1:0] ring_rd_addr,
    output wire [                    `BRK_RING_DATA_W-1:0] ring_rd_data,
    output wire                                            hop_valid,
    output wire [                          `BRK_HOP_W-1:0] hop_hop,
    output wire [                         `BRK_CLIP_W-1:0] hop_clip,
    output wire [     `BRK_SLOT_INFO_BUS_W(NUM_SLOTS)-1:0] slot_info,
    output wire                                            sample_started,
    output wire                                            busy
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam QUEUE_DEPTH = 8;
  localparam ENTRY_W = HOP_W + 4 + 1 + 4;
  localparam ENTRY_HOP_LSB = 0;
  localparam ENTRY_SAMPLE_LSB = HOP_W;
  localparam ENTRY_GAP = HOP_W + 4;
  localparam ENTRY_CLIP_LSB = HOP_W + 5;
  localparam LAST_TX = (NUM_TX == 2) ? 1'b1 : 1'b0;
  localparam [3:0] LAST_SAMPLE = 4'hF;
  localparam [CH_W-1:0] LAST_CH = {CH_W{1'b1}};
  localparam [SLOT_W-1:0] LAST_SLOT = {SLOT_W{1'b1}};
  localparam RING_DEPTH = NUM_SLOTS * STFT_N;
  localparam RING_DATA_W = 2 * RING_W + 1;
  localparam SPAN_BIN_W = 9;
  localparam COEF_DATA_W = `BRK_COEF_DATA_W;
  localparam SLOT_GENS_W = `BRK_SLOT_GENS_W(NUM_SLOTS);
  localparam SLOT_FILLS_W = `BRK_SLOT_FILLS_W(NUM_SLOTS);

  // Control states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SWAP = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  // Descriptor fields
  wire [          HOP_W-1:0] desc_hop;
  wire [                3:0] desc_sample;
  wire                       desc_last_tx;
  wire [                3:0] desc_clip;
  wire                       sample_push;
  wire [        ENTRY_W-1:0] sample_entry;
  reg  [                3:0] pending_clip_reg;

  // Sample queue
  wire                       queue_pop;
  wire [        ENTRY_W-1:0] queue_head;
  wire                       queue_empty;

  // Control
  reg                        start_reg;
  reg  [                1:0] state_reg;
  reg                        need_swap_reg;
  reg                        read_seen_reg;
  reg                        cen_seen_reg;
  reg                        swap_req_reg;
  reg                        sample_ready_reg;
  wire                       sample_start;
  wire                       sample_running;
  wire                       sample_end;
  reg  [          HOP_W-1:0] cur_hop_reg;
  reg  [                3:0] cur_sample_reg;
  reg                        cur_gap_reg;
  reg  [                3:0] hop_clip_acc_reg;

  // Step counters
  reg                        step_lead_reg;
  reg  [         SLOT_W-1:0] step_slot_reg;
  reg  [           CH_W-1:0] step_ch_reg;
  reg  [                2:0] step_bin_reg;
  wire                       step_valid;
  wire                       step_last_bin;
  wire [                6:0] step_velocity;
  wire [                7:0] table_range         [0:NUM_SLOTS-1];
  wire [                3:0] table_span          [0:NUM_SLOTS-1];
  wire [           CH_W-1:0] table_angle         [0:NUM_SLOTS-1];
  wire [                6:0] lookup_velocity;

  // Table lookup stage
  reg                        g1_valid_reg;
  reg  [         SLOT_W-1:0] g1_slot_reg;
  reg  [           CH_W-1:0] g1_ch_reg;
  reg  [                2:0] g1_bin_reg;
  reg                        g1_first_reg;
  reg                        g1_last_reg;
  reg  [                7:0] g1_range_reg;
  reg  [                3:0] g1_span_reg;
  reg  [           CH_W-1:0] g1_angle_reg;
  reg  [                6:0] g1_velocity_reg;

  // Bin stage
  reg                        g2_valid_reg;
  reg  [         SLOT_W-1:0] g2_slot_reg;
  reg  [           CH_W-1:0] g2_ch_reg;
  reg                        g2_first_reg;
  reg                        g2_last_reg;
  reg  [     SPAN_BIN_W-1:0] g2_bin_reg;
  reg                        g2_in_span_reg;

  // Address stage and the delay to the coefficient
  reg  [                4:0] step_valid_pipe_reg;
  reg  [                3:0] step_use_pipe_reg;
  reg  [                4:0] step_first_pipe_reg;
  reg  [                4:0] step_last_pipe_reg;
  reg  [         SLOT_W-1:0] step_slot_pipe_reg  [          0:4];
  reg  [          CV_AW-1:0] g3_addr_reg;
  reg                        cv_rd_en_reg;
  reg  [          CV_AW-1:0] cv_rd_addr_reg;
  wire                       g3_use;
  reg  [       2*PROF_W-1:0] cv_data_reg;

  // Coefficient and multiply-accumulate
  wire [    COEF_DATA_W-1:0] coef;
  wire                       mac_valid;
  wire [         SLOT_W-1:0] mac_slot;
  wire [       2*RING_W-1:0] mac_sample;

  // Ring write
  reg                        ring_wr_en_reg;
  reg  [        RING_AW-1:0] ring_wr_addr_reg;
  reg  [    RING_DATA_W-1:0] ring_wr_data_reg;
  reg  [         SLOT_W-1:0] ring_wr_slot_reg;

  // Per-slot state and results
  wire [    SLOT_GENS_W-1:0] table_gen;
  wire [   SLOT_FILLS_W-1:0] slot_fill;
  wire                       state_done_valid;
  wire [         SLOT_W-1:0] state_done_slot;
  reg                        sample_valid_reg;
  reg                        sample_last_reg;
  reg                        sample_gap_reg;
  reg                        hop_valid_reg;
  reg  [          HOP_W-1:0] hop_hop_reg;
  reg  [                3:0] hop_clip_reg;
  reg  [       CV_TAG_W-1:0] sample_tag_reg;
  reg  [SLOT_INFO_BUS_W-1:0] slot_info_reg;

  genvar slot;

  // Collect each slow-time sample on its last ramp
  assign desc_hop = chirp_done_desc[DESC_HOP_LSB+:HOP_W];
  assign desc_sample = chirp_done_desc[DESC_SAMPLE_LSB+:4];
  assign desc_last_tx = chirp_done_desc[DESC_TX] == LAST_TX;
  assign desc_clip = chirp_done_desc[DESC_GAP] ? 4'd0 : chirp_done_desc[DESC_CLIP_LSB+:4];
  assign sample_push = chirp_done_valid & desc_last_tx;
  assign sample_entry = {
    pending_clip_reg | desc_clip, chirp_done_desc[DESC_SAMPLE_GAP], desc_sample, desc_hop
  };

  wire unused_desc = ^{
    chirp_done_desc[DESC_CAUSE_LSB+:3],
    chirp_done_desc[DESC_ALPHA_LSB+:4],
    chirp_done_desc[DESC_FIRST],
    chirp_done_desc[DESC_LAST]
  };

  // Register the run start. Nothing that it clears is visible outside the
  // unit, and a start comes only while the beamformer is idle with no input
  // in its own or the next cycle, so the clear may land one cycle late.
  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg <= 1'b0;
    end else begin
      start_reg <= run_start;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      pending_clip_reg <= 4'd0;
    end else if (chirp_done_valid) begin
      pending_clip_reg <= desc_last_tx ? 4'd0 : (pending_clip_reg | desc_clip);
    end
  end

  brk_bf_queue #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (start_reg),
      .push     (sample_push),
      .push_data(sample_entry),
      .pop      (queue_pop),
      .head     (queue_head),
      .empty    (queue_empty)
  );

  // Start a sample when one waits and the table is current. A swap request
  // is raised only in ST_SWAP with a sample queued.
  assign sample_start = sample_ready_reg | (swap_req_reg & swap_ack);
  assign queue_pop = sample_start;
  assign sample_started = sample_start;
  assign sample_running = (state_reg == ST_RUN) || (state_reg == ST_DRAIN);
  assign sample_end = (state_reg == ST_DRAIN) && state_done_valid && (state_done_slot == LAST_SLOT);

  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      state_reg     <= ST_IDLE;
      need_swap_reg <= 1'b0;
      swap_req_reg  <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (!queue_empty) begin
            state_reg <= need_swap_reg ? ST_SWAP : ST_RUN;
          end
        end
        ST_SWAP: begin
          if (swap_req_reg && swap_ack) begin
            state_reg     <= ST_RUN;
            need_swap_reg <= 1'b0;
            swap_req_reg  <= 1'b0;
          end else if (read_seen_reg && cen_seen_reg) begin
            swap_req_reg <= 1'b1;
          end
        end
        ST_RUN: begin
          if (step_valid && step_last_bin && step_ch_reg == LAST_CH && step_slot_reg == LAST_SLOT) begin
            state_reg <= ST_DRAIN;
          end
        end
        default: begin
          if (sample_end) begin
            state_reg <= ST_IDLE;
            if (cur_sample_reg == LAST_SAMPLE) begin
              need_swap_reg <= 1'b1;
            end
          end
        end
      endcase
    end
  end

  // Flag a queued sample in ST_IDLE with no swap owed, one cycle ahead
  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      sample_ready_reg <= 1'b0;
    end else if (state_reg == ST_IDLE) begin
      sample_ready_reg <= queue_empty & sample_push & ~need_swap_reg;
    end else begin
      sample_ready_reg <= sample_end & ~need_swap_reg & (cur_sample_reg != LAST_SAMPLE) &
          (~queue_empty | sample_push);
    end
  end

  // Note the previous hop's column read and centroids
  always @(posedge clk) begin
    if (!rst_n || start_reg || (swap_req_reg && swap_ack)) begin
      read_seen_reg <= 1'b0;
      cen_seen_reg  <= 1'b0;
    end else begin
      if (stft_read_done) begin
        read_seen_reg <= 1'b1;
      end
      if (cen_done) begin
        cen_seen_reg <= 1'b1;
      end
    end
  end

  // Take the sample from the queue
  always @(posedge clk) begin
    if (sample_start) begin
      cur_hop_reg    <= queue_head[ENTRY_HOP_LSB+:HOP_W];
      cur_sample_reg <= queue_head[ENTRY_SAMPLE_LSB+:4];
      cur_gap_reg    <= queue_head[ENTRY_GAP];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      hop_clip_acc_reg <= 4'd0;
    end else if (sample_start) begin
      hop_clip_acc_reg <= queue_head[ENTRY_CLIP_LSB+:4] |
          ((queue_head[ENTRY_SAMPLE_LSB+:4] == 4'd0) ? 4'd0 : hop_clip_acc_reg);
    end
  end

  // Step through lead, channels and bins of every slot
  assign step_valid    = (state_reg == ST_RUN) && !step_lead_reg;
  assign step_last_bin = step_bin_reg == 3'd7;

  always @(posedge clk) begin
    if (!rst_n || start_reg || sample_start) begin
      step_lead_reg <= 1'b1;
      step_slot_reg <= {SLOT_W{1'b0}};
      step_ch_reg   <= {CH_W{1'b0}};
      step_bin_reg  <= 3'd0;
    end else if (state_reg == ST_RUN) begin
      step_bin_reg <= step_bin_reg + 3'd1;
      if (step_last_bin) begin
        if (step_lead_reg) begin
          step_lead_reg <= 1'b0;
        end else if (step_ch_reg == LAST_CH) begin
          step_lead_reg <= 1'b1;
          step_ch_reg   <= {CH_W{1'b0}};
          step_slot_reg <= step_slot_reg + 1'b1;
        end else begin
          step_ch_reg <= step_ch_reg + 1'b1;
        end
      end
    end
  end

  // Look up the slot's table entry and centroid
  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_table
      assign table_gen[8*slot+:8] = track_table[TT_W*slot+TT_GEN_LSB+:8];
      assign table_range[slot]    = track_table[TT_W*slot+TT_RANGE_LSB+:8];
      assign table_span[slot]     = track_table[TT_W*slot+TT_SPAN_LSB+:4];
      assign table_angle[slot]    = track_table[TT_W*slot+TT_ANGLE_LSB+:CH_W];
    end
  endgenerate

  generate
    if (NUM_TX == 2) begin : g_tx1_velocity
      assign step_velocity = step_ch_reg[CH_W-1] ? lookup_velocity : 7'd0;
    end else begin : g_no_velocity
      wire unused_lookup_velocity = ^lookup_velocity;
      assign step_velocity = 7'd0;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      g1_valid_reg <= 1'b0;
    end else begin
      g1_valid_reg <= step_valid;
    end
  end

  always @(posedge clk) begin
    g1_slot_reg     <= step_slot_reg;
    g1_ch_reg       <= step_ch_reg;
    g1_bin_reg      <= step_bin_reg;
    g1_first_reg    <= (step_ch_reg == {CH_W{1'b0}}) && (step_bin_reg == 3'd0);
    g1_last_reg     <= (step_ch_reg == LAST_CH) && step_last_bin;
    g1_range_reg    <= table_range[step_slot_reg];
    g1_span_reg     <= table_span[step_slot_reg];
    g1_angle_reg    <= table_angle[step_slot_reg];
    g1_velocity_reg <= step_velocity;
  end

  // Form the absolute bin and test it against the span
  always @(posedge clk) begin
    if (!rst_n) begin
      g2_valid_reg <= 1'b0;
    end else begin
      g2_valid_reg <= g1_valid_reg;
    end
  end

  always @(posedge clk) begin
    g2_slot_reg    <= g1_slot_reg;
    g2_ch_reg      <= g1_ch_reg;
    g2_first_reg   <= g1_first_reg;
    g2_last_reg    <= g1_last_reg;
    g2_bin_reg     <= {1'b0, g1_range_reg} + {{(SPAN_BIN_W - 3) {1'b0}}, g1_bin_reg};
    g2_in_span_reg <= {1'b0, g1_bin_reg} < g1_span_reg;
  end

  // Read only bins inside the span and below B
  assign g3_use = g2_valid_reg & g2_in_span_reg & ~cur_gap_reg &
      (g2_bin_reg[SPAN_BIN_W-1:BIN_W] == {(SPAN_BIN_W - BIN_W) {1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      step_valid_pipe_reg <= 5'd0;
      step_use_pipe_reg   <= 4'd0;
      cv_rd_en_reg        <= 1'b0;
    end else begin
      step_valid_pipe_reg <= {step_valid_pipe_reg[3:0], g2_valid_reg};
      step_use_pipe_reg   <= {step_use_pipe_reg[2:0], g3_use};
      cv_rd_en_reg        <= step_use_pipe_reg[0];
    end
  end

  always @(posedge clk) begin
    step_first_pipe_reg   <= {step_first_pipe_reg[3:0], g2_first_reg};
    step_last_pipe_reg    <= {step_last_pipe_reg[3:0], g2_last_reg};
    step_slot_pipe_reg[0] <= g2_slot_reg;
    step_slot_pipe_reg[1] <= step_slot_pipe_reg[0];
    step_slot_pipe_reg[2] <= step_slot_pipe_reg[1];
    step_slot_pipe_reg[3] <= step_slot_pipe_reg[2];
    step_slot_pipe_reg[4] <= step_slot_pipe_reg[3];
    g3_addr_reg           <= {g2_ch_reg, g2_bin_reg[BIN_W-1:0]};
    cv_rd_addr_reg        <= g3_addr_reg;
  end

  assign cv_rd_en   = cv_rd_en_reg;
  assign cv_rd_addr = cv_rd_addr_reg;

  // Register the channel vector, zero for a bin that was not read
  always @(posedge clk) begin
    cv_data_reg <= step_use_pipe_reg[3] ? cv_rd_data : {(2 * PROF_W) {1'b0}};
  end

  // Channel coefficient, ready with the registered channel vector
  brk_bf_coef #(
      .NUM_TX(NUM_TX)
  ) u_coef (
      .clk     (clk),
      .angle   (g1_angle_reg),
      .channel (g1_ch_reg),
      .velocity(g1_velocity_reg),
      .negate  (g1_range_reg[0] ^ g1_bin_reg[0]),
      .coef    (coef)
  );

  brk_bf_mac #(
      .TAG_W(SLOT_W)
  ) u_mac (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (step_valid_pipe_reg[4]),
      .in_first  (step_first_pipe_reg[4]),
      .in_last   (step_last_pipe_reg[4]),
      .in_tag    (step_slot_pipe_reg[4]),
      .in_coef   (coef),
      .in_data   (cv_data_reg),
      .out_valid (mac_valid),
      .out_tag   (mac_slot),
      .out_sample(mac_sample)
  );

  // Write the slot's ring, a gap's sum being zero from the unread bins
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_wr_en_reg <= 1'b0;
    end else begin
      ring_wr_en_reg <= mac_valid & ~start_reg;
    end
  end

  always @(posedge clk) begin
    ring_wr_slot_reg <= mac_slot;
    ring_wr_addr_reg <= {mac_slot, cur_hop_reg[2:0], cur_sample_reg};
    ring_wr_data_reg <= {cur_gap_reg, mac_sample};
  end

  brk_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH(RING_DATA_W)
  ) u_ring (
      .clk    (clk),
      .wr_en  (ring_wr_en_reg),
      .wr_addr(ring_wr_addr_reg),
      .wr_data(ring_wr_data_reg),
      .rd_en  (ring_rd_en),
      .rd_addr(ring_rd_addr),
      .rd_data(ring_rd_data)
  );

  // Fill counts and centroids
  brk_bf_state #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_state (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (start_reg),
      .table_gen      (table_gen),
      .lookup_slot    (step_slot_reg),
      .lookup_velocity(lookup_velocity),
      .cen_valid      (cen_valid),
      .cen_slot       (cen_slot),
      .cen_gen        (cen_gen),
      .cen_value      (cen_value),
      .wb_valid       (ring_wr_en_reg),
      .wb_slot        (ring_wr_slot_reg),
      .fill           (slot_fill),
      .done_valid     (state_done_valid),
      .done_slot      (state_done_slot)
  );

  // Report the sample, and the hop after its last sample
  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      sample_valid_reg <= 1'b0;
      hop_valid_reg    <= 1'b0;
    end else begin
      sample_valid_reg <= sample_end;
      hop_valid_reg    <= sample_end && (cur_sample_reg == LAST_SAMPLE);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      sample_last_reg <= 1'b0;
      sample_gap_reg  <= 1'b0;
      sample_tag_reg  <= {CV_TAG_W{1'b0}};
      hop_hop_reg     <= {HOP_W{1'b0}};
      hop_clip_reg    <= 4'd0;
    end else if (sample_end) begin
      sample_last_reg <= cur_sample_reg == LAST_SAMPLE;
      sample_gap_reg  <= cur_gap_reg;
      sample_tag_reg  <= {cur_hop_reg[CV_TAG_W-5:0], cur_sample_reg};
      if (cur_sample_reg == LAST_SAMPLE) begin
        hop_hop_reg  <= cur_hop_reg;
        hop_clip_reg <= hop_clip_acc_reg;
      end
    end
  end

  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_info
      always @(posedge clk) begin
        if (!rst_n || start_reg) begin
          slot_info_reg[SLOT_INFO_W*slot+:SLOT_INFO_W] <= {SLOT_INFO_W{1'b0}};
        end else if (sample_end && (cur_sample_reg == LAST_SAMPLE)) begin
          slot_info_reg[SLOT_INFO_W*slot+:SLOT_INFO_W] <= {
            slot_fill[8*slot+:8], track_table[TT_W*slot+:TT_W]
          };
        end
      end
    end
  endgenerate

  assign swap_req     = swap_req_reg;
  assign sample_valid = sample_valid_reg;
  assign sample_last  = sample_last_reg;
  assign sample_gap   = sample_gap_reg;
  assign sample_tag   = sample_tag_reg;
  assign hop_valid    = hop_valid_reg;
  assign hop_hop      = hop_hop_reg;
  assign hop_clip     = hop_clip_reg;
  assign slot_info    = slot_info_reg;
  assign busy         = sample_running | (state_reg == ST_SWAP) | ~queue_empty | sample_valid_reg;

endmodule
