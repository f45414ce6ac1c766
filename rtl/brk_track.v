// Bracken-RSP tracker and track table

`include "brk_widths.vh"

module brk_track #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                            clk,
    input  wire                                            rst_n,
    input  wire                                            run_start,
    input  wire [           `BRK_HOP_CFG_W(NUM_SLOTS)-1:0] start_cfg,
    input  wire                                            hop_end_valid,
    input  wire [                          `BRK_HOP_W-1:0] hop_end_hop,
    input  wire                                            hop_end_complete,
    input  wire [           `BRK_HOP_CFG_W(NUM_SLOTS)-1:0] hop_end_cfg,
    input  wire                                            swap_req,
    output wire                                            swap_ack,
    output wire [             `BRK_TABLE_W(NUM_SLOTS)-1:0] track_table,
    input  wire                                            bf_sample_valid,
    input  wire                                            bf_sample_last,
    input  wire                                            bf_sample_gap,
    input  wire [                       `BRK_CV_TAG_W-1:0] bf_sample_tag,
    output wire                                            cv_release,
    output wire [                       `BRK_CV_TAG_W-1:0] cv_release_tag,
    output wire                                            trk_cv_rd_en,
    output wire [`BRK_CV_AW(NUM_TX, SAMPLES_PER_RAMP)-1:0] trk_cv_rd_addr,
    input  wire [                    `BRK_PROF_DATA_W-1:0] cv_rd_data,
    output wire                                            hp_rd_en,
    output wire                                            hp_rd_bank,
    output wire [        `BRK_BIN_W(SAMPLES_PER_RAMP)-1:0] hp_rd_addr,
    input  wire [                        `BRK_POWER_W-1:0] hp_rd_data,
    input  wire                                            hp_done_valid,
    input  wire [                          `BRK_HOP_W-1:0] hp_done_hop,
    input  wire                                            hp_done_last_gap,
    output wire [                                     1:0] hp_bank_busy,
    output wire                                            cv_hold,
    output wire [                       `BRK_CV_TAG_W-5:0] cv_hold_hop,
    input  wire [                           NUM_SLOTS-1:0] slot_held,
    input  wire                                            decisions_done,
    output wire                                            busy
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam RANGE_W = `BRK_RANGE_W;
  localparam CENTRE_W = `BRK_CENTRE_W;
  localparam SPAN_W = `BRK_SPAN_W;
  localparam FIELD_ANGLE_W = `BRK_ANGLE_W;
  localparam MAX_PEAKS = `BRK_MAX_PEAKS;
  localparam MAX_DETS = `BRK_MAX_DETS;
  localparam PEAK_BINS_W = `BRK_PEAK_BINS_W;
  localparam PEAK_ANGLES_W = `BRK_PEAK_ANGLES_W;
  localparam DET_BINS_W = `BRK_DET_BINS_W;
  localparam DET_ANGLES_W = `BRK_DET_ANGLES_W;
  localparam SLOT_RANGES_W = `BRK_SLOT_RANGES_W(NUM_SLOTS);
  localparam SLOT_CENTRES_W = `BRK_SLOT_CENTRES_W(NUM_SLOTS);
  localparam SLOT_ANGLES_W = `BRK_SLOT_ANGLES_W(NUM_SLOTS);
  localparam COUNT_W = 4;
  localparam SHADOW_W = 7;
  localparam SHADOW_FACTOR_LOG2 = 3;
  localparam STATE_W = 2;
  localparam HOLD_HOP_W = CV_TAG_W - 4;
  localparam [3:0] SECOND_LAST_SAMPLE = 4'd14;

  // Tracked slot states
  localparam [STATE_W-1:0] TS_FREE = 2'd0;
  localparam [STATE_W-1:0] TS_TENTATIVE = 2'd1;
  localparam [STATE_W-1:0] TS_LIVE = 2'd2;

  // Phases of the closed hop
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PH_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PH_POWER = 3'd1;
  localparam [PHASE_W-1:0] PH_SCAN = 3'd2;
  localparam [PHASE_W-1:0] PH_DECIDE = 3'd3;
  localparam [PHASE_W-1:0] PH_ASSOC = 3'd4;
  localparam [PHASE_W-1:0] PH_READY = 3'd5;

  localparam [SPAN_W-1:0] FREE_SPAN = 4'd1;

  // Closed hop: its per-hop set and progress
  reg  [              HOP_CFG_W-1:0] cfg_reg;
  reg                                run_reg;
  reg  [                PHASE_W-1:0] phase_reg;
  reg                                decided_reg;
  reg                                last_sample_reg;
  reg  [                        1:0] bank_busy_reg;
  reg                                release_reg;
  reg  [               CV_TAG_W-1:0] release_tag_reg;
  reg  [               CV_TAG_W-1:0] last_tag_reg;
  reg                                ack_reg;
  reg                                start_reg;
  reg                                power_wait_reg;
  reg                                working_reg;

  wire                               hop_end = hop_end_valid;
  wire                               run_next = hop_end_cfg[HC_TRACK_EN] & hop_end_complete;
  wire                               track_en = cfg_reg[HC_TRACK_EN];
  wire [                COUNT_W-1:0] birth_count = cfg_reg[HC_BIRTH_LSB+:COUNT_W];
  wire [                COUNT_W-1:0] death_count = cfg_reg[HC_DEATH_LSB+:COUNT_W];
  wire [               SHADOW_W-1:0] shadow_limit = {death_count, {SHADOW_FACTOR_LOG2{1'b0}}};
  wire [                 SPAN_W-1:0] default_span = cfg_reg[HC_SPAN_LSB+:SPAN_W];

  // Tracker core hand-off
  wire                               core_start;
  wire                               core_power_read;
  wire                               core_vectors_read;
  wire                               core_scan_done;
  wire                               core_assoc_start;
  wire                               core_assoc_done;
  wire [              NUM_SLOTS-1:0] core_picked;
  wire [              NUM_SLOTS-1:0] core_assigned;
  wire [              NUM_SLOTS-1:0] core_claimed;
  wire [      NUM_SLOTS*RANGE_W-1:0] core_det_range;
  wire [NUM_SLOTS*FIELD_ANGLE_W-1:0] core_det_angle;
  wire                               core_busy;

  // Delay the start for everything but the table
  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg <= 1'b0;
    end else begin
      start_reg <= run_start;
    end
  end

  // The hop-end event arrives registered, one cycle after the hop end. The
  // swap handshake, the hold and the releases take the phase as already left
  // idle in that cycle, so that they keep the cycles they would have with the
  // event in the hop-end cycle itself.
  wire [                PHASE_W-1:0] phase_now;
  reg  [                PHASE_W-1:0] phase_next;

  assign phase_now = (phase_reg == PH_IDLE) & hop_end ? (run_next ? PH_POWER : PH_READY) : phase_reg;

  // Swap handshake; a request with no closed hop outstanding is the hop 0 swap
  wire table_ready = (phase_now == PH_READY) | (phase_now == PH_IDLE);
  wire apply_swap = ack_reg & (phase_now == PH_READY);

  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      ack_reg <= 1'b0;
    end else begin
      ack_reg <= swap_req & table_ready & ~ack_reg;
    end
  end

  assign swap_ack         = ack_reg;

  // Phase of the closed hop. The hop power of a hop is done at least seven
  // cycles after its hop-end event, and that of an older hop before the
  // event, so the detector starts from the registered phase alone.
  assign core_start       = power_wait_reg & hp_done_valid;
  assign core_assoc_start = (phase_reg == PH_DECIDE) & decided_reg;

  always @* begin
    case (phase_now)
      PH_IDLE:   phase_next = PH_IDLE;
      PH_POWER:  phase_next = core_start ? PH_SCAN : PH_POWER;
      PH_SCAN:   phase_next = core_scan_done ? PH_DECIDE : PH_SCAN;
      PH_DECIDE: phase_next = decided_reg ? PH_ASSOC : PH_DECIDE;
      PH_ASSOC:  phase_next = core_assoc_done ? PH_READY : PH_ASSOC;
      PH_READY:  phase_next = apply_swap ? PH_IDLE : PH_READY;
      default:   phase_next = PH_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      phase_reg      <= PH_IDLE;
      power_wait_reg <= 1'b0;
      working_reg    <= 1'b0;
    end else begin
      phase_reg      <= phase_next;
      power_wait_reg <= phase_next == PH_POWER;
      working_reg    <= (phase_next != PH_IDLE) & (phase_next != PH_READY);
    end
  end

  always @(posedge clk) begin
    if (hop_end) begin
      cfg_reg <= hop_end_cfg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      run_reg         <= 1'b0;
      decided_reg     <= 1'b0;
      last_sample_reg <= 1'b0;
    end else if (hop_end) begin
      run_reg         <= run_next;
      decided_reg     <= decisions_done;
      last_sample_reg <= bf_sample_valid & bf_sample_last;
    end else begin
      if (decisions_done) decided_reg <= 1'b1;
      if (bf_sample_valid & bf_sample_last) last_sample_reg <= 1'b1;
    end
  end

  // Power bank held from its hop-power done until the tracker has read it
  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      bank_busy_reg <= 2'b00;
    end else if (core_start) begin
      bank_busy_reg[hp_done_hop[0]] <= 1'b1;
    end else if (core_power_read) begin
      bank_busy_reg <= 2'b00;
    end
  end

  assign hp_bank_busy = bank_busy_reg;

  // Release each sample's channel vectors, the hop's last after the tracker's reads
  wire run_now = hop_end ? run_next : run_reg;
  wire bf_release = bf_sample_valid & ~(bf_sample_last & run_now);

  always @(posedge clk) begin
    if (!rst_n) begin
      last_tag_reg <= {CV_TAG_W{1'b0}};
    end else if (bf_sample_valid & bf_sample_last) begin
      last_tag_reg <= bf_sample_tag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      release_reg     <= 1'b0;
      release_tag_reg <= {CV_TAG_W{1'b0}};
    end else begin
      release_reg <= bf_release | core_vectors_read;
      if (bf_release) release_tag_reg <= bf_sample_tag;
      else if (core_vectors_read) release_tag_reg <= last_tag_reg;
    end
  end

  assign cv_release     = release_reg;
  assign cv_release_tag = release_tag_reg;

  // Hold the next hops' chirps from the hop end until the hop power is
  // complete and the beamformer has ended the hop's second-last sample. From
  // then on the tracker's reads end sooner than any newly admitted chirp
  // can write, so the hold may end well before the reads.
  reg hold_reg;
  reg [HOLD_HOP_W-1:0] hold_hop_reg;
  reg second_last_reg;

  wire power_ready = (phase_now != PH_POWER) | core_start;
  wire second_last_end = bf_sample_valid & (bf_sample_tag[3:0] == SECOND_LAST_SAMPLE);

  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      second_last_reg <= 1'b0;
    end else if (bf_sample_valid) begin
      second_last_reg <= second_last_end;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      hold_reg <= 1'b0;
    end else if (hop_end) begin
      hold_reg <= run_next & ~(power_ready & (second_last_reg | second_last_end));
    end else if (power_ready & (second_last_reg | second_last_end)) begin
      hold_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_hop_reg <= {HOLD_HOP_W{1'b0}};
    end else if (hop_end) begin
      hold_hop_reg <= hop_end_hop[HOLD_HOP_W-1:0];
    end
  end

  // Ingest raises the hold in the event cycle itself from its own event registers
  assign cv_hold     = hold_reg;
  assign cv_hold_hop = hold_hop_reg;

  // Detector: CA-CFAR and peak list, then the angle of each peak
  wire [              3:0] max_det = cfg_reg[HC_MAX_DET_LSB+:4];
  wire [    MAX_PEAKS-1:0] det_mask;
  wire [    MAX_PEAKS-1:0] det_found;
  wire [  PEAK_BINS_W-1:0] det_bin;
  wire [PEAK_ANGLES_W-1:0] peak_angle;
  wire [    MAX_PEAKS-1:0] second_found;
  wire [PEAK_ANGLES_W-1:0] second_angle;
  wire                     cfar_done;
  wire                     cfar_busy;
  wire                     angle_busy;
  wire                     assoc_busy;
  reg                      peaks_ready_reg;
  reg                      angle_started_reg;
  wire                     angle_start = peaks_ready_reg & last_sample_reg & ~angle_started_reg;

  genvar det;
  generate
    for (det = 0; det < MAX_PEAKS; det = det + 1) begin : g_det_mask
      localparam [3:0] DET_ID = det;
      assign det_mask[det] = DET_ID < max_det;
    end
  endgenerate

  brk_track_cfar #(
      .NUM_BINS(NUM_BINS),
      .BIN_W   (BIN_W)
  ) u_cfar (
      .clk       (clk),
      .rst_n     (rst_n),
      .armed     (power_wait_reg),
      .power_done(hp_done_valid),
      .bank      (hp_done_hop[0]),
      .guard     (cfg_reg[HC_GUARD_LSB+:4]),
      .train     (cfg_reg[HC_TRAIN_LSB+:4]),
      .scale     (cfg_reg[HC_SCALE_LSB+:8]),
      .min_range (cfg_reg[HC_MIN_RANGE_LSB+:8]),
      .peak_width(cfg_reg[HC_PEAK_LSB+:4]),
      .hp_rd_en  (hp_rd_en),
      .hp_rd_bank(hp_rd_bank),
      .hp_rd_addr(hp_rd_addr),
      .hp_rd_data(hp_rd_data),
      .read_done (core_power_read),
      .done      (cfar_done),
      .det_valid (det_found),
      .det_bin   (det_bin),
      .busy      (cfar_busy)
  );

  always @(posedge clk) begin
    if (!rst_n || start_reg || core_start) begin
      peaks_ready_reg   <= 1'b0;
      angle_started_reg <= 1'b0;
    end else begin
      if (cfar_done) peaks_ready_reg <= 1'b1;
      if (angle_start) angle_started_reg <= 1'b1;
    end
  end

  brk_track_angle #(
      .NUM_CH(NUM_CH),
      .BIN_W (BIN_W)
  ) u_angle (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (angle_start),
      .second          (cfg_reg[HC_SECOND_LSB+:4]),
      .max_det         (max_det),
      .det_found       (det_found),
      .det_bin         (det_bin),
      .cv_rd_en        (trk_cv_rd_en),
      .cv_rd_addr      (trk_cv_rd_addr),
      .cv_rd_data      (cv_rd_data),
      .vectors_read    (core_vectors_read),
      .done            (core_scan_done),
      .det_angle       (peak_angle),
      .det_second_valid(second_found),
      .det_second_angle(second_angle),
      .busy            (angle_busy)
  );

  // Detections: each kept peak's first angle, then its second angle if kept
  wire [MAX_DETS-1:0] pair_valid;
  wire [DET_BINS_W-1:0] pair_bin;
  wire [DET_ANGLES_W-1:0] pair_angle;

  generate
    for (det = 0; det < MAX_PEAKS; det = det + 1) begin : g_pair
      wire kept = det_found[det] & det_mask[det];

      assign pair_valid[2*det] = kept;
      assign pair_valid[2*det+1] = kept & second_found[det];
      assign pair_bin[2*det*RANGE_W+:2*RANGE_W] = {2{det_bin[det*RANGE_W+:RANGE_W]}};
      assign pair_angle[2*det*FIELD_ANGLE_W+:2*FIELD_ANGLE_W] = {
        second_angle[det*FIELD_ANGLE_W+:FIELD_ANGLE_W], peak_angle[det*FIELD_ANGLE_W+:FIELD_ANGLE_W]
      };
    end
  endgenerate

  // Association with the tracked slots
  wire [   NUM_SLOTS-1:0] slot_active;
  wire [   NUM_SLOTS-1:0] slot_free;
  wire [   NUM_SLOTS-1:0] slot_expiring;
  wire [   NUM_SLOTS-1:0] held_masked;
  wire [SLOT_CENTRES_W-1:0] slot_centre;
  wire [SLOT_RANGES_W-1:0] slot_start;
  wire [SLOT_CENTRES_W-1:0] slot_last;
  wire [SLOT_ANGLES_W-1:0] slot_angle;

  brk_track_assoc #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_assoc (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (core_assoc_start),
      .det_valid     (pair_valid),
      .det_bin       (pair_bin),
      .det_angle     (pair_angle),
      .slot_active   (slot_active),
      .slot_free     (slot_free),
      .slot_expiring (slot_expiring),
      .slot_held     (held_masked),
      .slot_centre   (slot_centre),
      .slot_start    (slot_start),
      .slot_last     (slot_last),
      .slot_angle    (slot_angle),
      .gate_range    (cfg_reg[HC_GATE_R_LSB+:8]),
      .gate_angle    (cfg_reg[HC_GATE_A_LSB+:4]),
      .done          (core_assoc_done),
      .picked        (core_picked),
      .assigned      (core_assigned),
      .claimed       (core_claimed),
      .slot_det_bin  (core_det_range),
      .slot_det_angle(core_det_angle),
      .busy          (assoc_busy)
  );

  assign core_busy = cfar_busy | angle_busy | assoc_busy;

  // Slots
  genvar slot;
  generate
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin : g_slot
      localparam SC = HC_SLOT_LSB + slot * SLOT_CFG_W;

      reg  [         TT_W-1:0] entry_reg;
      reg  [      STATE_W-1:0] state_reg;
      reg  [      RANGE_W-1:0] range_reg;
      reg  [       SPAN_W-1:0] span_reg;
      reg  [FIELD_ANGLE_W-1:0] angle_reg;
      reg  [      COUNT_W-1:0] hits_reg;
      reg  [      COUNT_W-1:0] misses_reg;
      reg  [     SHADOW_W-1:0] shadow_reg;

      wire [        GEN_W-1:0] gen = entry_reg[TT_GEN_LSB+:GEN_W];

      // Run-start entry from the run-start set
      wire                     start_manual = start_cfg[SC+SC_MANUAL];
      wire [         TT_W-1:0] start_entry;

      assign start_entry[TT_LIVE] = start_manual;
      assign start_entry[TT_MANUAL] = start_manual;
      assign start_entry[TT_GEN_LSB+:GEN_W] = gen + 1'b1;
      assign start_entry[TT_RANGE_LSB+:RANGE_W] =
          start_manual ? start_cfg[SC+SC_RANGE_LSB+:RANGE_W] : {RANGE_W{1'b0}};
      assign start_entry[TT_SPAN_LSB+:SPAN_W] =
          start_manual ? start_cfg[SC+SC_SPAN_LSB+:SPAN_W] : FREE_SPAN;
      assign start_entry[TT_ANGLE_LSB+:FIELD_ANGLE_W] =
          start_manual ? start_cfg[SC+SC_ANGLE_LSB+:FIELD_ANGLE_W] : {FIELD_ANGLE_W{1'b0}};

      // Mask the held flag of a slot that is not live or was renewed by the
      // last table change, the same way as the event unit masks its states
      reg gen0_prev_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          gen0_prev_reg <= 1'b0;
        end else begin
          gen0_prev_reg <= gen[0];
        end
      end

      assign held_masked[slot] = slot_held[slot] & entry_reg[TT_LIVE] & ~(gen[0] ^ gen0_prev_reg);

      // Tracker update
      wire held = held_masked[slot];
      wire picked = core_picked[slot];
      wire assigned = core_assigned[slot];
      wire claimed = core_claimed[slot];
      wire [RANGE_W-1:0] det_range = core_det_range[slot*RANGE_W+:RANGE_W];
      wire [FIELD_ANGLE_W-1:0] assigned_angle = core_det_angle[slot*FIELD_ANGLE_W+:FIELD_ANGLE_W];
      wire [RANGE_W-1:0] span_wide = {{(RANGE_W - SPAN_W) {1'b0}}, span_reg};
      wire [RANGE_W-1:0] default_wide = {{(RANGE_W - SPAN_W) {1'b0}}, default_span};
      wire [RANGE_W-1:0] half_span = span_wide >> 1;
      wire [RANGE_W-1:0] half_default = default_wide >> 1;
      wire [RANGE_W:0] moved_diff = {1'b0, det_range} - {1'b0, half_span};
      wire [RANGE_W:0] claim_diff = {1'b0, det_range} - {1'b0, half_default};
      wire [RANGE_W-1:0] moved_start =
          moved_diff[RANGE_W] ? {RANGE_W{1'b0}} : moved_diff[RANGE_W-1:0];
      wire [RANGE_W-1:0] claim_start =
          claim_diff[RANGE_W] ? {RANGE_W{1'b0}} : claim_diff[RANGE_W-1:0];
      wire [COUNT_W-1:0] hits_plus = hits_reg + 1'b1;
      wire [COUNT_W-1:0] misses_plus = misses_reg + 1'b1;
      wire [SHADOW_W-1:0] shadow_plus = shadow_reg + 1'b1;
      wire missed_out = misses_plus >= death_count;
      wire shadowed_out = shadow_plus >= shadow_limit;
      reg [STATE_W-1:0] state_next;
      reg [RANGE_W-1:0] range_next;
      reg [SPAN_W-1:0] span_next;
      reg [FIELD_ANGLE_W-1:0] angle_next;
      reg [COUNT_W-1:0] hits_next;
      reg [COUNT_W-1:0] misses_next;
      reg [SHADOW_W-1:0] shadow_next;

      always @* begin
        state_next  = state_reg;
        range_next  = range_reg;
        span_next   = span_reg;
        angle_next  = angle_reg;
        hits_next   = hits_reg;
        misses_next = misses_reg;
        shadow_next = shadow_reg;
        case (state_reg)
          TS_LIVE: begin
            if (assigned & ~held) begin
              range_next  = moved_start;
              angle_next  = assigned_angle;
              misses_next = {COUNT_W{1'b0}};
              shadow_next = {SHADOW_W{1'b0}};
            end else if (~picked & ~held) begin
              misses_next = misses_plus;
              if (missed_out) state_next = TS_FREE;
            end else if (~assigned & ~held) begin
              shadow_next = shadow_plus;
              if (shadowed_out) state_next = TS_FREE;
            end
          end
          TS_TENTATIVE: begin
            if (assigned) begin
              hits_next  = hits_plus;
              range_next = moved_start;
              angle_next = assigned_angle;
              if (hits_plus >= birth_count) state_next = TS_LIVE;
            end else begin
              state_next = TS_FREE;
            end
          end
          default: ;
        endcase
        if (claimed) begin
          // A first hit already at BIRTH makes the slot live at once
          state_next  = (birth_count == {{(COUNT_W - 1) {1'b0}}, 1'b1}) ? TS_LIVE : TS_TENTATIVE;
          range_next  = claim_start;
          span_next   = default_span;
          angle_next  = assigned_angle;
          hits_next   = {{(COUNT_W - 1) {1'b0}}, 1'b1};
          misses_next = {COUNT_W{1'b0}};
          shadow_next = {SHADOW_W{1'b0}};
        end
      end

      // Next hop's entry from the closed hop's set
      wire manual = cfg_reg[SC+SC_MANUAL];
      reg reborn_reg;
      wire kept = ~manual & track_en;
      wire live = manual | (kept & (state_reg == TS_LIVE));
      wire placed = live;
      wire [          RANGE_W-1:0] entry_range =
          manual ? cfg_reg[SC+SC_RANGE_LSB+:RANGE_W] : placed ? range_reg : {RANGE_W{1'b0}};
      wire [           SPAN_W-1:0] entry_span =
          manual ? cfg_reg[SC+SC_SPAN_LSB+:SPAN_W] : placed ? span_reg : FREE_SPAN;
      wire [    FIELD_ANGLE_W-1:0] entry_angle =
          manual ? cfg_reg[SC+SC_ANGLE_LSB+:FIELD_ANGLE_W] : placed ? angle_reg :
          {FIELD_ANGLE_W{1'b0}};
      wire                         moved =
          (entry_range != entry_reg[TT_RANGE_LSB+:RANGE_W]) |
          (entry_span != entry_reg[TT_SPAN_LSB+:SPAN_W]) |
          (entry_angle != entry_reg[TT_ANGLE_LSB+:FIELD_ANGLE_W]);
      wire                         renew = (live != entry_reg[TT_LIVE]) |
          (manual != entry_reg[TT_MANUAL]) | (manual & moved) | (kept & reborn_reg);
      wire [TT_W-1:0] swap_entry;

      assign swap_entry[TT_LIVE] = live;
      assign swap_entry[TT_MANUAL] = manual;
      assign swap_entry[TT_GEN_LSB+:GEN_W] = renew ? gen + 1'b1 : gen;
      assign swap_entry[TT_RANGE_LSB+:RANGE_W] = entry_range;
      assign swap_entry[TT_SPAN_LSB+:SPAN_W] = entry_span;
      assign swap_entry[TT_ANGLE_LSB+:FIELD_ANGLE_W] = entry_angle;

      always @(posedge clk) begin
        if (!rst_n) begin
          entry_reg <= {TT_W{1'b0}};
        end else if (run_start) begin
          entry_reg <= start_entry;
        end else if (apply_swap) begin
          entry_reg <= swap_entry;
        end
      end

      // Free slots hold range 0, span 1 and angle 0
      always @(posedge clk) begin
        if (!rst_n || start_reg || (apply_swap & ~kept) ||
            (core_assoc_done & (state_next == TS_FREE))) begin
          state_reg  <= TS_FREE;
          range_reg  <= {RANGE_W{1'b0}};
          span_reg   <= FREE_SPAN;
          angle_reg  <= {FIELD_ANGLE_W{1'b0}};
          hits_reg   <= {COUNT_W{1'b0}};
          misses_reg <= {COUNT_W{1'b0}};
          shadow_reg <= {SHADOW_W{1'b0}};
        end else if (core_assoc_done & ~manual) begin
          state_reg  <= state_next;
          range_reg  <= range_next;
          span_reg   <= span_next;
          angle_reg  <= angle_next;
          hits_reg   <= hits_next;
          misses_reg <= misses_next;
          shadow_reg <= shadow_next;
        end
      end

      assign track_table[slot*TT_W+:TT_W] = entry_reg;

      // Mark a live slot that died and was claimed again in the same run, so
      // the swap still gives its new occupant a new generation
      always @(posedge clk) begin
        if (!rst_n || start_reg || apply_swap) begin
          reborn_reg <= 1'b0;
        end else if (core_assoc_done & ~manual) begin
          reborn_reg <= claimed & (state_reg == TS_LIVE);
        end
      end

      // Slot as the association sees it
      wire [CENTRE_W-1:0] centre = {1'b0, range_reg} + {1'b0, half_span};

      assign slot_active[slot] = ~manual & (state_reg != TS_FREE);
      assign slot_free[slot] = ~manual & (state_reg == TS_FREE);
      assign slot_expiring[slot] = ~manual & ((state_reg == TS_TENTATIVE) |
          ((state_reg == TS_LIVE) & ~held & (picked ? shadowed_out : missed_out)));
      assign slot_centre[slot*CENTRE_W+:CENTRE_W] = centre;
      assign slot_start[slot*RANGE_W+:RANGE_W] = range_reg;
      assign slot_last[slot*CENTRE_W+:CENTRE_W] =
          {1'b0, range_reg} + {{(RANGE_W - SPAN_W + 1) {1'b0}}, span_reg} - 1'b1;
      assign slot_angle[slot*FIELD_ANGLE_W+:FIELD_ANGLE_W] = angle_reg;
    end
  endgenerate

  // A table waiting for its swap is not work in progress: after a stop the
  // swap never comes, and the next run start rebuilds the table anyway. The
  // detector, angle step and association work only inside the working
  // phases, so their busy flags are left out (the bound checker asserts it).
  assign busy = working_reg | release_reg | ack_reg;

endmodule
