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
    input  wire                                congested,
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

  // Hold the windows while the beamformer's queue could fill
  wire [3:0] samples_waiting = samples_waiting_reg + {1'b0, samples_new_reg};
  wire sample_limit = samples_waiting >= SAMPLE_LIMIT;
  wire hold = congested | sample_limit;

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
  // A re-anchoring strobe can resolve the first slot of a hop before its
  // window opens, and that window then never opens, so load the hop's set in
  // the resolving cycle instead
  wire first_w = (ramp_w_reg == {RAMP_W{1'b0}});
  wire first_w1 = wrap1 & (ramp_next1 == {RAMP_W{1'b0}});
  wire first_w2 = wrap2 & (ramp_next2 == {RAMP_W{1'b0}});
  wire late_load_w = reanchor & ~close & ~wrong_tx & ~win_open_reg & first_w & hop_w_nonzero_reg;
  wire late_load_next = reanchor & ((outcome_accept[1] | outcome_gap[1]) & first_w1 |
      outcome_accept[2] & first_w2);
  wire window_load = open & first_w & hop_w_nonzero_reg;

  assign cfg_load = window_load | late_load_w | late_load_next;
  assign load_parity = hop_w_reg[0] ^ (late_load_next & ~window_load & ~late_load_w);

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
      if (anchor) anchored_reg <= 1'b1;

      if (advance != 2'd0) win_open_reg <= 1'b0;
      else if (open) win_open_reg <= 1'b1;

      // Restart the age at an accepted strobe, or move the base on to E(W)
      if (accept) begin
        age_reg     <= AGE_ONE;
        ge_open_reg <= open_early;
      end else if (advance != 2'd0) begin
        age_reg     <= age_reg + one_minus_sp_reg;
        ge_open_reg <= 1'b0;
      end else begin
        if (anchored_reg && !age_saturated) age_reg <= age_reg + AGE_ONE;
        ge_open_reg <= (age_reg >= open_m1_reg);
      end

      if (advance != 2'd0) ge_close_reg <= 1'b0;
      else if (open) ge_close_reg <= (age_reg >= close_m1_reg);
      else if (win_open_reg) ge_close_reg <= (age_reg >= close_m1_slot_reg);
      else ge_close_reg <= 1'b0;

      if (open) close_m1_slot_reg <= close_m1_reg;
      if (!win_open_reg)
        one_minus_sp_reg <= AGE_ONE - $signed({{(AGE_W - CC_SPACING_W) {1'b0}}, spacing});

      ramp_w_reg <= ramp_w_next;
      if (ramp_w_wrap) begin
        hop_w_reg         <= hop_w_plus_one;
        hop_w_nonzero_reg <= 1'b1;
      end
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

  // Stray strobe runs
  always @(posedge clk) begin
    if (!rst_n || timeline_reset) begin
      run_length_reg <= 4'd0;
      last_tx_reg    <= 1'b0;
      stray_age_reg  <= AGE_ZERO;
      stray_low_reg  <= 1'b0;
      stray_high_reg <= 1'b0;
    end else if (run_strobe) begin
      run_length_reg <= reanchor ? 4'd0 : run_length_new;
      last_tx_reg    <= adc_tx_index;
      stray_age_reg  <= AGE_ONE;
      stray_low_reg  <= open_early;
      stray_high_reg <= (close_m1_reg != AGE_ZERO);
    end else begin
      if (accept) run_length_reg <= 4'd0;
      if (!stray_saturated) stray_age_reg <= stray_age_reg + AGE_ONE;
      stray_low_reg  <= (stray_age_reg >= open_m1_reg);
      stray_high_reg <= (stray_age_reg < close_m1_reg);
    end
  end

  // Count the samples each cycle resolves, by their last ramp
  wire [3:0] resolved_sample = resolved & ~(resolved_tx1 ^ LAST_TX_SLOTS);
  wire [2:0] resolved_samples = {2'b00, resolved_sample[0]} + {2'b00, resolved_sample[1]} +
      {2'b00, resolved_sample[2]} + {2'b00, resolved_sample[3]};

  always @(posedge clk) begin
    if (!rst_n || start) begin
      samples_waiting_reg <= 4'd0;
      samples_new_reg     <= 3'd0;
    end else begin
      samples_waiting_reg <= samples_waiting - {3'b000, bf_sample_start};
      samples_new_reg     <= resolved_samples;
    end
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
  assign hop_number      = hop_number_reg;
  assign anchored        = anchored_reg;
  assign timeline_err    = err_reg;

endmodule
