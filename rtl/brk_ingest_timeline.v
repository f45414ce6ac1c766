// Bracken-RSP ingest ramp timeline

`include "brk_widths.vh"

module brk_ingest_timeline #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                adc_valid,
    input  wire                                adc_ramp_start,
    input  wire                                adc_tx_index,
    input  wire                                run,
    input  wire                                start,
    input  wire [        `BRK_CHIRP_CFG_W-1:0] chirp_cfg,
    input  wire [                         1:0] bank_busy,
    input  wire                                congested_next,
    input  wire                                bf_sample_start,
    output wire                                acq_write,
    output wire                                acq_write_bank,
    output wire [$clog2(SAMPLES_PER_RAMP)-1:0] acq_write_addr,
    output wire                                acq_write_first,
    output wire                                acq_write_last,
    output wire                                acq_start,
    output wire                                acq_start_bank,
    output wire                                acq_abort,
    output wire                                acq_abort_bank,
    output wire [                         7:0] bank_alpha,
    output wire [                         3:0] rec_valid,
    output wire                                rec_chirp,
    output wire                                rec_bank,
    output wire [                        11:0] rec_cause,
    output wire [                         2:0] resolved_count,
    output wire                                hop_end,
    output wire [              `BRK_HOP_W-1:0] hop_end_hop,
    output wire                                hop_end_complete,
    output wire                                cfg_load,
    output wire                                load_parity,
    output wire [              `BRK_HOP_W-1:0] hop_number,
    output wire                                anchored,
    output wire [                         7:0] timeline_err
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  // Ages reach RAMP_SPACING + RAMP_TOL + 1, past 2^20, so they saturate at 2^21
  localparam AGE_W = 23;
  localparam RAMP_W = 5;
  localparam [RAMP_W-1:0] LAST_RAMP = RAMPS_PER_HOP - 1;
  localparam [RAMP_W-1:0] LAST_RAMP_M1 = RAMPS_PER_HOP - 2;
  localparam [RAMP_W-1:0] LAST_RAMP_M2 = RAMPS_PER_HOP - 3;
  localparam [RAMP_W:0] RAMPS_PER_HOP_W = RAMPS_PER_HOP;
  localparam [LOG2_N-1:0] LAST_SAMPLE = {LOG2_N{1'b1}};
  localparam [3:0] RUN_MAX = 4'd15;
  localparam [3:0] SAMPLE_LIMIT = 4'd5;
  localparam [3:0] LAST_TX_SLOTS = (NUM_TX == 2) ? 4'b1111 : 4'b0000;
  localparam signed [AGE_W-1:0] AGE_ONE = 1;
  localparam signed [AGE_W-1:0] AGE_ZERO = 0;

  // Active set fields
  wire       [CC_SPACING_W-1:0] spacing = chirp_cfg[CC_SPACING_LSB+:CC_SPACING_W];
  wire       [    CC_TOL_W-1:0] tolerance = chirp_cfg[CC_TOL_LSB+:CC_TOL_W];
  wire       [             3:0] reanchor_length = chirp_cfg[CC_REANCHOR_LSB+:4];
  wire       [             3:0] alpha = chirp_cfg[CC_ALPHA_LSB+:4];

  // Window edges relative to the base of a slot
  reg signed [       AGE_W-1:0] open_m1_reg;
  reg signed [       AGE_W-1:0] close_m1_reg;

  // Window slot state
  reg                           anchored_reg;
  reg                           win_open_reg;
  reg                           ge_open_reg;
  reg                           ge_close_reg;
  reg signed [       AGE_W-1:0] age_reg;
  reg signed [       AGE_W-1:0] close_m1_slot_reg;
  reg signed [       AGE_W-1:0] one_minus_sp_reg;
  reg        [      RAMP_W-1:0] ramp_w_reg;
  reg        [            31:0] hop_w_reg;
  reg                           hop_w_nonzero_reg;
  wire       [            31:0] hop_w_plus_one;

  // Acquisition state
  reg                           acq_active_reg;
  reg                           acq_bank_reg;
  reg        [      LOG2_N-1:0] acq_count_reg;
  reg                           acq_tx1_reg;
  reg        [            31:0] acq_hop_reg;
  reg                           acq_last_reg;
  reg        [             3:0] bank_alpha_reg                                                [0:1];
  reg                           alpha_fix_reg;

  // Stray strobe run
  reg        [             3:0] run_length_reg;
  reg                           last_tx_reg;
  reg signed [       AGE_W-1:0] stray_age_reg;
  reg                           stray_low_reg;
  reg                           stray_high_reg;

  // Slow-time samples resolved and not yet started in the beamformer
  reg        [             3:0] samples_waiting_reg;
  reg        [             2:0] samples_new_reg;

  // Slot results
  reg                           tx0_gap_reg;
  reg        [             3:0] rec_valid_reg;
  reg                           rec_chirp_reg;
  reg                           rec_bank_reg;
  reg        [            11:0] rec_cause_reg;
  reg        [             7:0] err_reg;
  reg        [            31:0] hop_number_reg;

  wire                          open_early = open_m1_reg[AGE_W-1] | (open_m1_reg == AGE_ZERO);
  wire                          age_saturated = (age_reg[AGE_W-1:AGE_W-2] == 2'b01);
  wire                          stray_saturated = (stray_age_reg[AGE_W-1:AGE_W-2] == 2'b01);

  brk_ingest_hop_incr u_hop_w_incr (
      .clk           (clk),
      .rst_n         (rst_n),
      .value         (hop_w_reg),
      .value_plus_one(hop_w_plus_one)
  );

  // Derive the edges from the active set
  always @(posedge clk) begin
    if (!rst_n) begin
      open_m1_reg  <= AGE_ZERO;
      close_m1_reg <= AGE_ZERO;
    end else begin
      open_m1_reg <= $signed(
          {{(AGE_W - CC_SPACING_W) {1'b0}}, spacing} + {{(AGE_W - CC_TOL_W) {1'b1}}, ~tolerance}
      );
      close_m1_reg <= $signed(
          {{(AGE_W - CC_SPACING_W) {1'b0}}, spacing} + {{(AGE_W - CC_TOL_W) {1'b0}}, tolerance}
      );
    end
  end

  // Hold the windows while the beamformer's queue could fill. The hold is
  // registered from both counts of the next cycle.
  reg hold_reg;
  wire [3:0] samples_waiting = samples_waiting_reg + {1'b0, samples_new_reg};
  wire hold = hold_reg;

  // Classify this cycle's events. Gate them with run alone, because a start
  // comes only while run is low, and this keeps the start off cfg_load.
  wire timeline_reset = ~run;
  wire sample = run & adc_valid & anchored_reg;
  wire strobe = run & adc_ramp_start;

  wire take = sample & acq_active_reg;
  wire complete = take & (acq_count_reg == LAST_SAMPLE);
  wire stray_sample = sample & ~acq_active_reg;
  wire acq_live = acq_active_reg & ~complete;

  wire close = run & win_open_reg & ge_close_reg;
  wire open = run & anchored_reg & ~win_open_reg & ge_open_reg & ~hold;
  wire in_window = (win_open_reg & ~ge_close_reg) | open;

  wire anchor = strobe & ~anchored_reg & ~adc_tx_index;
  wire strobe_anchored = strobe & anchored_reg;
  wire cut_by_close = close & acq_live;
  wire cut_by_strobe = strobe_anchored & acq_live & ~cut_by_close;
  wire cut = cut_by_close | cut_by_strobe;

  // A stop drops the acquisition in progress and frees its bank
  wire drop = ~run & acq_active_reg;
  wire window_strobe = strobe_anchored & in_window;
  wire stray = strobe_anchored & ~in_window;

  wire tx_match_w = (NUM_TX == 2) ? (adc_tx_index == ramp_w_reg[0]) : ~adc_tx_index;
  wire tx_match_next = (NUM_TX == 2) ? (adc_tx_index != ramp_w_reg[0]) : ~adc_tx_index;
  wire expected_tx = (NUM_TX == 2) ? ~last_tx_reg : 1'b0;

  // A wrong-TX strobe joins the stray runs once its own slot is a gap
  wire wrong_tx = window_strobe & ~tx_match_w;
  wire run_strobe = stray | wrong_tx;

  wire extend = stray_low_reg & stray_high_reg & (run_length_reg != 4'd0) &
      (adc_tx_index == expected_tx);
  wire [3:0] run_length_new = extend ? ((run_length_reg == RUN_MAX) ? RUN_MAX :
      run_length_reg + 4'd1) : 4'd1;
  wire reanchor = run_strobe & (run_length_new >= reanchor_length) & ~hold;

  // Outcomes of the window slot W and the two slots after it
  reg [2:0] outcome_accept;
  reg [1:0] outcome_gap;
  reg [2:0] outcome_cause0;
  reg [2:0] outcome_cause1;

  always @(*) begin
    outcome_accept = 3'b000;
    outcome_gap    = 2'b00;
    outcome_cause0 = GAP_NONE;
    outcome_cause1 = GAP_NONE;
    if (close || wrong_tx) begin
      outcome_gap[0] = 1'b1;
      outcome_cause0 = close ? GAP_MISSING : GAP_WRONG_TX;
      if (reanchor) begin
        if (tx_match_next) begin
          outcome_accept[1] = 1'b1;
        end else begin
          outcome_gap[1]    = 1'b1;
          outcome_cause1    = GAP_REANCHOR;
          outcome_accept[2] = 1'b1;
        end
      end
    end else if (window_strobe) begin
      outcome_accept[0] = 1'b1;
    end else if (reanchor) begin
      if (tx_match_w) begin
        outcome_accept[0] = 1'b1;
      end else begin
        outcome_gap[0]    = 1'b1;
        outcome_cause0    = GAP_REANCHOR;
        outcome_accept[1] = 1'b1;
      end
    end else if (anchor) begin
      outcome_accept[0] = 1'b1;
    end
  end

  // Pick a chirp bank, counting the bank that a cut frees in this cycle
  wire accept = |outcome_accept;
  wire bank0_free = ~bank_busy[0] | (cut & ~acq_bank_reg);
  wire bank1_free = ~bank_busy[1] | (cut & acq_bank_reg);
  wire overrun = accept & ~bank0_free & ~bank1_free;
  wire start_acq = accept & ~overrun;
  wire new_bank = ~bank0_free;

  wire [1:0] advance = outcome_accept[2] ? 2'd3 : outcome_accept[1] ? 2'd2 :
      (outcome_accept[0] | outcome_gap[0]) ? 2'd1 : 2'd0;

  // Slot numbers after W
  wire [RAMP_W:0] ramp_sum1 = {1'b0, ramp_w_reg} + 6'd1;
  wire [RAMP_W:0] ramp_sum2 = {1'b0, ramp_w_reg} + 6'd2;
  wire [RAMP_W:0] ramp_sum3 = {1'b0, ramp_w_reg} + 6'd3;
  wire wrap1 = ramp_sum1 >= RAMPS_PER_HOP_W;
  wire wrap2 = ramp_sum2 >= RAMPS_PER_HOP_W;
  wire wrap3 = ramp_sum3 >= RAMPS_PER_HOP_W;
  wire [RAMP_W-1:0] ramp_next1 = ramp_sum1[RAMP_W-1:0] & LAST_RAMP;
  wire [RAMP_W-1:0] ramp_next2 = ramp_sum2[RAMP_W-1:0] & LAST_RAMP;
  wire [RAMP_W-1:0] ramp_next3 = ramp_sum3[RAMP_W-1:0] & LAST_RAMP;

  reg [RAMP_W-1:0] accept_ramp;
  reg accept_wrap;
  reg [RAMP_W-1:0] ramp_w_next;
  reg ramp_w_wrap;

  always @(*) begin
    accept_ramp = ramp_w_reg;
    accept_wrap = 1'b0;
    if (outcome_accept[1]) begin
      accept_ramp = ramp_next1;
      accept_wrap = wrap1;
    end else if (outcome_accept[2]) begin
      accept_ramp = ramp_next2;
      accept_wrap = wrap2;
    end
    case (advance)
      2'd1: begin
        ramp_w_next = ramp_next1;
        ramp_w_wrap = wrap1;
      end
      2'd2: begin
        ramp_w_next = ramp_next2;
        ramp_w_wrap = wrap2;
      end
      2'd3: begin
        ramp_w_next = ramp_next3;
        ramp_w_wrap = wrap3;
      end
      default: begin
        ramp_w_next = ramp_w_reg;
        ramp_w_wrap = 1'b0;
      end
    endcase
  end

  // Resolved slots in slot order: the acquiring slot, then W, W+1 and W+2
  wire [3:0] resolved;
  wire [3:0] resolved_gap;
  wire [3:0] resolved_tx1;
  wire [3:0] resolved_last;

  assign resolved[0] = complete | cut;
  assign resolved[1] = outcome_gap[0] | (outcome_accept[0] & overrun);
  assign resolved[2] = outcome_gap[1] | (outcome_accept[1] & overrun);
  assign resolved[3] = outcome_accept[2] & overrun;
  assign resolved_gap = {resolved[3:1], cut};
  assign resolved_tx1 = (NUM_TX == 2) ?
      {ramp_w_reg[0], ~ramp_w_reg[0], ramp_w_reg[0], acq_tx1_reg} : 4'b0000;
  assign resolved_last[0] = resolved[0] & acq_last_reg;
  assign resolved_last[1] = resolved[1] & (ramp_w_reg == LAST_RAMP);
  assign resolved_last[2] = resolved[2] & (ramp_w_reg == LAST_RAMP_M1);
  assign resolved_last[3] = resolved[3] & (ramp_w_reg == LAST_RAMP_M2);

  // Track slow-time sample gaps and complete samples across the resolved slots
  reg     tx0_gap;
  reg     pair_gap_event;
  reg     sample_complete;
  reg     hop_complete;
  reg     end_complete;
  reg     hop_complete_reg;
  integer position;

  always @(*) begin
    tx0_gap         = tx0_gap_reg;
    pair_gap_event  = 1'b0;
    sample_complete = 1'b0;
    hop_complete    = hop_complete_reg;
    end_complete    = 1'b0;
    for (position = 0; position < 4; position = position + 1) begin
      if (resolved[position]) begin
        if (!resolved_tx1[position]) begin
          sample_complete = (NUM_TX == 1) & ~resolved_gap[position];
          tx0_gap = resolved_gap[position];
        end else begin
          pair_gap_event  = pair_gap_event | (tx0_gap ^ resolved_gap[position]);
          sample_complete = ~tx0_gap & ~resolved_gap[position];
        end
        hop_complete = hop_complete | sample_complete;
        if (resolved_last[position]) begin
          end_complete = hop_complete;
          hop_complete = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || timeline_reset) hop_complete_reg <= 1'b0;
    else hop_complete_reg <= hop_complete;
  end

  assign hop_end = |resolved_last;
  assign hop_end_hop = resolved_last[0] ? acq_hop_reg : hop_w_reg;
  assign hop_end_complete = end_complete;

  // Load a hop's set when the window of its first slot opens, from hop 1 on,
  // or when a re-anchoring strobe resolves that slot before its window opens,
  // since that window then never opens. cfg_load drives the whole active set
  // in the same cycle, so it takes only the hold, run, the strobe and its TX
  // index after arm registers that are set a cycle ahead (see below).
  reg       window_arm_reg;
  reg [1:0] load_arm_reg;
  reg [1:0] next_arm_reg;

  wire strobe_load = strobe & ~hold & load_arm_reg[adc_tx_index];
  wire strobe_next = strobe & ~hold & next_arm_reg[adc_tx_index];
  wire window_load = run & ~hold & window_arm_reg;

  assign cfg_load = window_load | strobe_load;
  assign load_parity = hop_w_reg[0] ^ (strobe_next & ~window_load);

  // Next window slot state
  reg anchored_next;
  reg win_open_next;
  reg ge_open_next;
  reg ge_close_next;

  always @(*) begin
    anchored_next = anchored_reg | anchor;

    win_open_next = win_open_reg;
    if (advance != 2'd0) win_open_next = 1'b0;
    else if (open) win_open_next = 1'b1;

    if (accept) ge_open_next = open_early;
    else if (advance != 2'd0) ge_open_next = 1'b0;
    else ge_open_next = (age_reg >= open_m1_reg);

    if (advance != 2'd0) ge_close_next = 1'b0;
    else if (open) ge_close_next = (age_reg >= close_m1_reg);
    else if (win_open_reg) ge_close_next = (age_reg >= close_m1_slot_reg);
    else ge_close_next = 1'b0;
  end

  wire hop_w_nonzero_next = hop_w_nonzero_reg | ramp_w_wrap;

  // Window slot and base time
  always @(posedge clk) begin
    if (!rst_n || timeline_reset) begin
      anchored_reg      <= 1'b0;
      win_open_reg      <= 1'b0;
      ge_open_reg       <= 1'b0;
      ge_close_reg      <= 1'b0;
      age_reg           <= AGE_ZERO;
      close_m1_slot_reg <= AGE_ZERO;
      one_minus_sp_reg  <= AGE_ZERO;
      ramp_w_reg        <= {RAMP_W{1'b0}};
      hop_w_reg         <= 32'd0;
      hop_w_nonzero_reg <= 1'b0;
    end else begin
      anchored_reg <= anchored_next;
      win_open_reg <= win_open_next;
      ge_open_reg  <= ge_open_next;
      ge_close_reg <= ge_close_next;

      // Restart the age at an accepted strobe, or move the base on to E(W)
      if (accept) age_reg <= AGE_ONE;
      else if (advance != 2'd0) age_reg <= age_reg + one_minus_sp_reg;
      else if (anchored_reg && !age_saturated) age_reg <= age_reg + AGE_ONE;

      if (open) close_m1_slot_reg <= close_m1_reg;
      if (!win_open_reg)
        one_minus_sp_reg <= AGE_ONE - $signed({{(AGE_W - CC_SPACING_W) {1'b0}}, spacing});

      ramp_w_reg <= ramp_w_next;
      if (ramp_w_wrap) hop_w_reg <= hop_w_plus_one;
      hop_w_nonzero_reg <= hop_w_nonzero_next;
    end
  end

  // Acquisition
  always @(posedge clk) begin
    if (!rst_n || timeline_reset) begin
      acq_active_reg <= 1'b0;
      acq_bank_reg   <= 1'b0;
      acq_count_reg  <= {LOG2_N{1'b0}};
      acq_tx1_reg    <= 1'b0;
      acq_hop_reg    <= 32'd0;
      acq_last_reg   <= 1'b0;
      alpha_fix_reg  <= 1'b0;
    end else begin
      if (start_acq) begin
        acq_active_reg <= 1'b1;
        acq_bank_reg   <= new_bank;
        acq_count_reg  <= {LOG2_N{1'b0}};
        acq_tx1_reg    <= (NUM_TX == 2) & accept_ramp[0];
        acq_hop_reg    <= accept_wrap ? hop_w_plus_one : hop_w_reg;
        acq_last_reg   <= (accept_ramp == LAST_RAMP);
      end else begin
        if (complete || cut) acq_active_reg <= 1'b0;
        if (take) acq_count_reg <= acq_count_reg + 1'b1;
      end
      alpha_fix_reg <= start_acq & cfg_load;
    end
  end

  // Clutter shift of each bank, taken again after a load in the strobe cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      bank_alpha_reg[0] <= 4'd0;
      bank_alpha_reg[1] <= 4'd0;
    end else if (start_acq) begin
      bank_alpha_reg[new_bank] <= alpha;
    end else if (alpha_fix_reg) begin
      bank_alpha_reg[acq_bank_reg] <= alpha;
    end
  end

  // Next stray run state
  reg [3:0] run_length_next;
  reg       last_tx_next;
  reg       stray_low_next;
  reg       stray_high_next;

  always @(*) begin
    run_length_next = run_length_reg;
    last_tx_next    = last_tx_reg;
    if (run_strobe) begin
      run_length_next = reanchor ? 4'd0 : run_length_new;
      last_tx_next    = adc_tx_index;
      stray_low_next  = open_early;
      stray_high_next = (close_m1_reg != AGE_ZERO);
    end else begin
      if (accept) run_length_next = 4'd0;
      stray_low_next  = (stray_age_reg >= open_m1_reg);
      stray_high_next = (stray_age_reg < close_m1_reg);
    end
  end

  // Stray strobe runs
  always @(posedge clk) begin
    if (!rst_n || timeline_reset) begin
      run_length_reg <= 4'd0;
      last_tx_reg    <= 1'b0;
      stray_age_reg  <= AGE_ZERO;
      stray_low_reg  <= 1'b0;
      stray_high_reg <= 1'b0;
    end else begin
      run_length_reg <= run_length_next;
      last_tx_reg    <= last_tx_next;
      stray_low_reg  <= stray_low_next;
      stray_high_reg <= stray_high_next;
      if (run_strobe) stray_age_reg <= AGE_ONE;
      else if (!stray_saturated) stray_age_reg <= stray_age_reg + AGE_ONE;
    end
  end

  // Arm the loads of the next cycle from the next state, without the hold,
  // one re-anchoring arm for each TX index of the strobe. The arms take this
  // cycle's re-anchoring length, because the active set changes only after a
  // load or while run is low, and no load follows either in the next cycle.
  wire open_after = anchored_next & ~win_open_next & ge_open_next;
  wire in_window_after = (win_open_next & ~ge_close_next) | open_after;
  wire close_after = win_open_next & ge_close_next;
  wire first_after = (ramp_w_next == {RAMP_W{1'b0}});
  wire last_after = (ramp_w_next == LAST_RAMP);
  wire last_m1_after = (ramp_w_next == LAST_RAMP_M1);
  wire window_arm = open_after & first_after & hop_w_nonzero_next;

  wire [3:0] length_extended = (run_length_next == RUN_MAX) ? RUN_MAX : run_length_next + 4'd1;
  wire length_ok_extended = length_extended >= reanchor_length;
  wire length_ok_single = 4'd1 >= reanchor_length;
  wire extend_after = stray_low_next & stray_high_next & (run_length_next != 4'd0);

  wire [1:0] load_arm;
  wire [1:0] next_arm;

  genvar tx;
  generate
    for (tx = 0; tx < 2; tx = tx + 1) begin : g_arm
      localparam [0:0] TX = tx;
      wire match_w = (NUM_TX == 2) ? (TX == ramp_w_next[0]) : ~TX;
      wire match_next = (NUM_TX == 2) ? (TX != ramp_w_next[0]) : ~TX;
      wire expected = (NUM_TX == 2) ? (TX != last_tx_next) : ~TX;
      wire wrong = anchored_next & in_window_after & ~match_w;
      wire in_run = anchored_next & ~in_window_after | wrong;
      wire length_ok = (extend_after & expected) ? length_ok_extended : length_ok_single;
      wire reanchor_after = in_run & length_ok;
      wire resolves_w = close_after | wrong;

      // Re-anchoring on W itself, or on W+1 or W+2 as the first slot of a hop
      wire load_w = reanchor_after & ~resolves_w & ~win_open_next & first_after &
          hop_w_nonzero_next;
      wire load_next = reanchor_after & (resolves_w ?
          (last_after | last_m1_after & ~match_next) : (~match_w & last_after));

      assign load_arm[tx] = load_w | load_next;
      assign next_arm[tx] = load_next & ~load_w;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || timeline_reset) begin
      window_arm_reg <= 1'b0;
      load_arm_reg   <= 2'b00;
      next_arm_reg   <= 2'b00;
    end else begin
      window_arm_reg <= window_arm;
      load_arm_reg   <= load_arm;
      next_arm_reg   <= next_arm;
    end
  end

  // Count the samples each cycle resolves, by their last ramp
  wire [3:0] resolved_sample = resolved & ~(resolved_tx1 ^ LAST_TX_SLOTS);
  wire [2:0] resolved_samples = {2'b00, resolved_sample[0]} + {2'b00, resolved_sample[1]} +
      {2'b00, resolved_sample[2]} + {2'b00, resolved_sample[3]};

  wire [3:0] samples_left = samples_waiting - {3'b000, bf_sample_start};
  wire [3:0] samples_waiting_next = samples_left + {1'b0, resolved_samples};

  always @(posedge clk) begin
    if (!rst_n || start) begin
      samples_waiting_reg <= 4'd0;
      samples_new_reg     <= 3'd0;
    end else begin
      samples_waiting_reg <= samples_left;
      samples_new_reg     <= resolved_samples;
    end
  end

  // Register the hold from the queue level and the sample count of the next
  // cycle. A start clears the sample count.
  always @(posedge clk) begin
    if (!rst_n) hold_reg <= 1'b0;
    else hold_reg <= congested_next | (~start & (samples_waiting_next >= SAMPLE_LIMIT));
  end

  // Slot records, errors and status
  always @(posedge clk) begin
    if (!rst_n || timeline_reset) begin
      tx0_gap_reg    <= 1'b0;
      rec_valid_reg  <= 4'b0000;
      rec_chirp_reg  <= 1'b0;
      rec_bank_reg   <= 1'b0;
      rec_cause_reg  <= 12'd0;
      err_reg        <= 8'd0;
      hop_number_reg <= 32'd0;
    end else begin
      tx0_gap_reg <= tx0_gap;
      rec_valid_reg <= resolved;
      rec_chirp_reg <= complete;
      rec_bank_reg <= acq_bank_reg;
      rec_cause_reg <= {
        GAP_OVERRUN,
        outcome_gap[1] ? outcome_cause1 : GAP_OVERRUN,
        outcome_gap[0] ? outcome_cause0 : GAP_OVERRUN,
        complete ? GAP_NONE : GAP_CUT_SHORT
      };
      err_reg[ERR_MISSING] <= close;
      err_reg[ERR_EARLY] <= stray;
      err_reg[ERR_WRONG_TX] <= outcome_gap[0] & (outcome_cause0 == GAP_WRONG_TX);
      err_reg[ERR_CUT_SHORT] <= cut;
      err_reg[ERR_OVERRUN] <= overrun;
      err_reg[ERR_STRAY] <= stray_sample;
      err_reg[ERR_REANCHOR] <= reanchor;
      err_reg[ERR_PAIR_GAP] <= pair_gap_event;
      hop_number_reg <= acq_active_reg ? acq_hop_reg : hop_w_reg;
    end
  end

  assign acq_write       = take;
  assign acq_write_bank  = acq_bank_reg;
  assign acq_write_addr  = acq_count_reg;
  assign acq_write_first = (acq_count_reg == {LOG2_N{1'b0}});
  assign acq_write_last  = complete;
  assign acq_start       = start_acq;
  assign acq_start_bank  = new_bank;
  assign acq_abort       = cut | drop;
  assign acq_abort_bank  = acq_bank_reg;
  assign bank_alpha      = {bank_alpha_reg[1], bank_alpha_reg[0]};
  assign rec_valid       = rec_valid_reg;
  assign rec_chirp       = rec_chirp_reg;
  assign rec_bank        = rec_bank_reg;
  assign rec_cause       = rec_cause_reg;
  assign resolved_count  = {2'b00, resolved[0]} + {2'b00, resolved[1]} + {2'b00, resolved[2]} +
      {2'b00, resolved[3]};
  assign hop_number      = hop_number_reg;
  assign anchored        = anchored_reg;
  assign timeline_err    = err_reg;

endmodule
