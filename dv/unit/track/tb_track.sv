// Track table and tracker unit testbench

`timescale 1ns / 1ps

`include "brk_widths.vh"

module tb_track #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
);

  localparam N = SAMPLES_PER_RAMP;
  localparam B = N / 2;
  localparam C = 4 * NUM_TX;
  localparam S = NUM_SLOTS;
  localparam BIN_W = $clog2(N) - 1;
  localparam CV_AW = $clog2(2 * NUM_TX * N);
  localparam CFG_W = 212 + 17 * S;
  localparam CV_TAG_W = `BRK_CV_TAG_W;
  localparam int CYCLE_BUDGET = 300000;

  // Per-hop set fields
  localparam HC_TRACK_EN = 0;
  localparam HC_MAX_DET_LSB = 1;
  localparam HC_GUARD_LSB = 5;
  localparam HC_TRAIN_LSB = 9;
  localparam HC_SCALE_LSB = 13;
  localparam HC_GATE_R_LSB = 21;
  localparam HC_GATE_A_LSB = 29;
  localparam HC_BIRTH_LSB = 33;
  localparam HC_DEATH_LSB = 37;
  localparam HC_SPAN_LSB = 41;
  localparam HC_MIN_RANGE_LSB = 196;
  localparam HC_PEAK_LSB = 204;
  localparam HC_SECOND_LSB = 208;
  localparam HC_SLOT_LSB = 212;
  localparam SC_MANUAL = 0;
  localparam SC_RANGE_LSB = 1;
  localparam SC_SPAN_LSB = 9;
  localparam SC_ANGLE_LSB = 13;
  localparam SLOT_CFG_W = 17;

  // Track table fields
  localparam TT_LIVE = 0;
  localparam TT_MANUAL = 1;
  localparam TT_GEN_LSB = 2;
  localparam TT_RANGE_LSB = 10;
  localparam TT_SPAN_LSB = 18;
  localparam TT_ANGLE_LSB = 22;
  localparam TT_W = 26;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic hop_evt_valid = 1'b0;
  logic hop_evt_start = 1'b0;
  logic [31:0] hop_evt_hop = '0;
  logic hop_evt_complete = 1'b0;
  logic [CFG_W-1:0] hop_evt_cfg = '0;
  logic hop_end_valid = 1'b0;
  logic [31:0] hop_end_hop = '0;
  logic hop_end_complete = 1'b0;
  logic [CFG_W-1:0] hop_end_cfg = '0;
  logic swap_req = 1'b0;
  logic swap_ack;
  logic [TT_W*S-1:0] track_table;
  logic bf_sample_valid = 1'b0;
  logic bf_sample_last = 1'b0;
  logic bf_sample_gap = 1'b0;
  logic [CV_TAG_W-1:0] bf_sample_tag = '0;
  logic cv_release;
  logic cv_hold;
  logic [CV_TAG_W-5:0] cv_hold_hop;
  logic [CV_TAG_W-1:0] cv_release_tag;
  logic trk_cv_rd_en;
  logic [CV_AW-1:0] trk_cv_rd_addr;
  logic [47:0] cv_rd_data;
  logic hp_rd_en;
  logic hp_rd_bank;
  logic [BIN_W-1:0] hp_rd_addr;
  logic [55:0] hp_rd_data;
  logic hp_done_valid = 1'b0;
  logic [31:0] hp_done_hop = '0;
  logic hp_done_last_gap = 1'b0;
  logic [1:0] hp_bank_busy;
  logic [S-1:0] slot_held = '0;
  logic decisions_done = 1'b0;
  logic busy;

  brk_track #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .run_start       (hop_evt_valid && hop_evt_start),
      .start_cfg       (hop_evt_cfg),
      .hop_end_valid   (hop_end_valid),
      .hop_end_hop     (hop_end_hop),
      .hop_end_complete(hop_end_complete),
      .hop_end_cfg     (hop_end_cfg),
      .swap_req        (swap_req),
      .swap_ack        (swap_ack),
      .track_table     (track_table),
      .bf_sample_valid (bf_sample_valid),
      .bf_sample_last  (bf_sample_last),
      .bf_sample_gap   (bf_sample_gap),
      .bf_sample_tag   (bf_sample_tag),
      .cv_release      (cv_release),
      .cv_release_tag  (cv_release_tag),
      .trk_cv_rd_en    (trk_cv_rd_en),
      .trk_cv_rd_addr  (trk_cv_rd_addr),
      .cv_rd_data      (cv_rd_data),
      .hp_rd_en        (hp_rd_en),
      .hp_rd_bank      (hp_rd_bank),
      .hp_rd_addr      (hp_rd_addr),
      .hp_rd_data      (hp_rd_data),
      .hp_done_valid   (hp_done_valid),
      .hp_done_hop     (hp_done_hop),
      .hp_done_last_gap(hp_done_last_gap),
      .hp_bank_busy    (hp_bank_busy),
      .cv_hold         (cv_hold),
      .cv_hold_hop     (cv_hold_hop),
      .slot_held       (slot_held),
      .decisions_done  (decisions_done),
      .busy            (busy)
  );

  always #1 clk = ~clk;

  int cycle = 0;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= CYCLE_BUDGET) begin
      $display("FAIL: cycle budget of %0d cycles used up", CYCLE_BUDGET);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("%s", what);
  endtask

  // Hop-power banks and channel vectors, read with the clutter filter's latency
  logic [55:0] power_mem[2][B];
  logic [47:0] vector_mem[C*B];
  logic hp_pipe_en = 1'b0;
  logic hp_pipe_bank;
  logic [BIN_W-1:0] hp_pipe_addr;
  logic cv_pipe_en = 1'b0;
  logic [CV_AW-1:0] cv_pipe_addr;

  always @(posedge clk) begin
    hp_pipe_en   <= hp_rd_en;
    hp_pipe_bank <= hp_rd_bank;
    hp_pipe_addr <= hp_rd_addr;
    if (hp_pipe_en) hp_rd_data <= power_mem[hp_pipe_bank][hp_pipe_addr];
    cv_pipe_en   <= trk_cv_rd_en;
    cv_pipe_addr <= trk_cv_rd_addr;
    if (cv_pipe_en) cv_rd_data <= vector_mem[cv_pipe_addr];
  end

  // Reference model of the track table, written from the specification
  typedef struct {
    bit live;
    bit manual;
    int gen;
    int range_start;
    int span;
    int angle;
  } entry_t;

  typedef struct {
    int state;
    int range_start;
    int span;
    int angle;
    int hits;
    int misses;
    int shadows;
  } tracked_t;

  localparam int FREE = 0;
  localparam int TENTATIVE = 1;
  localparam int LIVE = 2;

  entry_t   table_model[S];
  tracked_t slot_model [S];
  bit       died_now   [S];
  bit       reborn     [S];

  function automatic logic [TT_W-1:0] pack_entry(input entry_t entry);
    logic [TT_W-1:0] bits;
    bits = '0;
    bits[TT_LIVE] = entry.live;
    bits[TT_MANUAL] = entry.manual;
    bits[TT_GEN_LSB+:8] = entry.gen[7:0];
    bits[TT_RANGE_LSB+:8] = entry.range_start[7:0];
    bits[TT_SPAN_LSB+:4] = entry.span[3:0];
    bits[TT_ANGLE_LSB+:4] = entry.angle[3:0];
    return bits;
  endfunction

  function automatic logic [TT_W*S-1:0] model_table();
    logic [TT_W*S-1:0] bits;
    for (int i = 0; i < S; i++) bits[i*TT_W+:TT_W] = pack_entry(table_model[i]);
    return bits;
  endfunction

  // The unit takes a slot's held flag only while the slot is live in the table
  function automatic logic [S-1:0] live_flags();
    logic [TT_W*S-1:0] bits;
    logic [S-1:0] live;
    bits = model_table();
    for (int i = 0; i < S; i++) live[i] = bits[i*TT_W+TT_LIVE];
    return live;
  endfunction

  function automatic int cfg_field(input logic [CFG_W-1:0] cfg, input int lsb, input int width);
    int value;
    value = 0;
    for (int b = 0; b < width; b++) value |= int'(cfg[lsb+b]) << b;
    return value;
  endfunction

  function automatic int signed4(input int value);
    return (value >= 8) ? value - 16 : value;
  endfunction

  function automatic void clear_tracked(input int i);
    slot_model[i] = '{
        state: FREE,
        range_start: 0,
        span: 1,
        angle: 0,
        hits: 0,
        misses: 0,
        shadows: 0
    };
  endfunction

  function automatic void model_run_start(input logic [CFG_W-1:0] cfg);
    for (int i = 0; i < S; i++) begin
      int sc;
      sc = HC_SLOT_LSB + i * SLOT_CFG_W;
      clear_tracked(i);
      table_model[i].gen = (table_model[i].gen + 1) % 256;
      table_model[i].live = cfg[sc+SC_MANUAL];
      table_model[i].manual = cfg[sc+SC_MANUAL];
      if (cfg[sc+SC_MANUAL]) begin
        table_model[i].range_start = cfg_field(cfg, sc + SC_RANGE_LSB, 8);
        table_model[i].span = cfg_field(cfg, sc + SC_SPAN_LSB, 4);
        table_model[i].angle = cfg_field(cfg, sc + SC_ANGLE_LSB, 4);
      end else begin
        table_model[i].range_start = 0;
        table_model[i].span = 1;
        table_model[i].angle = 0;
      end
    end
  endfunction

  // Table for the next hop from the closed hop's set and the tracker state
  function automatic void model_swap(input logic [CFG_W-1:0] cfg);
    bit track_en;
    track_en = cfg[HC_TRACK_EN];
    for (int i = 0; i < S; i++) begin
      entry_t next;
      int sc;
      sc = HC_SLOT_LSB + i * SLOT_CFG_W;
      next.manual = cfg[sc+SC_MANUAL];
      if (next.manual) begin
        clear_tracked(i);
        next.live = 1'b1;
        next.range_start = cfg_field(cfg, sc + SC_RANGE_LSB, 8);
        next.span = cfg_field(cfg, sc + SC_SPAN_LSB, 4);
        next.angle = cfg_field(cfg, sc + SC_ANGLE_LSB, 4);
      end else begin
        if (!track_en) clear_tracked(i);
        next.live = slot_model[i].state == LIVE;
        next.range_start = next.live ? slot_model[i].range_start : 0;
        next.span = next.live ? slot_model[i].span : 1;
        next.angle = next.live ? slot_model[i].angle : 0;
      end
      next.gen = table_model[i].gen;
      if ((!next.manual && track_en && reborn[i]) ||
          next.live != table_model[i].live || next.manual != table_model[i].manual ||
          (next.manual && (next.range_start != table_model[i].range_start ||
                           next.span != table_model[i].span ||
                           next.angle != table_model[i].angle)))
        next.gen = (next.gen + 1) % 256;
      table_model[i] = next;
      reborn[i] = 0;
    end
  endfunction


  // Reference model of the tracker, written from the specification
  typedef logic [127:0] wide_t;
  int steer_re[int][int];
  int steer_im[int][int];
  int det_count_seen = 0;
  int births_seen = 0;
  int deaths_seen = 0;
  int shared_seen = 0;
  int held_moves = 0;
  int tie_angles = 0;
  int equal_peaks = 0;
  int second_angles = 0;
  int shadowed_seen = 0;
  int shadow_deaths = 0;
  int gated_births = 0;
  int below_min_range = 0;
  int held_outside = 0;
  int near_claims = 0;

  function automatic int round_away(input real value);
    return (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  function automatic void build_steering();
    real pi, phi;
    pi = 3.14159265358979323846;
    for (int a = -C / 2; a < C / 2; a++) begin
      for (int n = 0; n < C; n++) begin
        phi = -2.0 * pi * a * (n - (C - 1) / 2.0) / C;
        steer_re[a][n] = round_away(16384.0 * $cos(phi));
        steer_im[a][n] = round_away(16384.0 * $sin(phi));
      end
    end
  endfunction

  function automatic longint sext(input logic [23:0] value);
    return longint'($signed(value));
  endfunction

  typedef struct {
    int bin;
    wide_t power;
    int angle;
  } det_t;

  function automatic wide_t beam_power(input int bin, input int a);
    longint re, im;
    wide_t d;
    re = 0;
    im = 0;
    for (int n = 0; n < C; n++) begin
      logic [47:0] y;
      y = vector_mem[n*B+bin];
      re += steer_re[a][n] * sext(y[23:0]) - steer_im[a][n] * sext(y[47:24]);
      im += steer_re[a][n] * sext(y[47:24]) + steer_im[a][n] * sext(y[23:0]);
    end
    d = wide_t'(re * re) + wide_t'(im * im);
    if (re > 64'sd3037000499 || re < -64'sd3037000499 || im > 64'sd3037000499 ||
        im < -64'sd3037000499) begin
      d = square_wide(re) + square_wide(im);
    end
    return d;
  endfunction

  function automatic void model_detect(input logic [CFG_W-1:0] cfg, input int bank,
                                       output det_t dets[$]);
    int guard, train, scale, max_det, min_range, peak_width, second;
    wide_t power[B];
    det_t  peaks[$];
    guard      = cfg_field(cfg, HC_GUARD_LSB, 4);
    train      = cfg_field(cfg, HC_TRAIN_LSB, 4);
    scale      = cfg_field(cfg, HC_SCALE_LSB, 8);
    max_det    = cfg_field(cfg, HC_MAX_DET_LSB, 4);
    min_range  = cfg_field(cfg, HC_MIN_RANGE_LSB, 8);
    peak_width = cfg_field(cfg, HC_PEAK_LSB, 4);
    second     = cfg_field(cfg, HC_SECOND_LSB, 4);
    for (int r = 0; r < B; r++) power[r] = wide_t'(power_mem[bank][r]);
    dets.delete();
    // Smallest-of CA-CFAR and peaks over the peak width
    for (int r = 0; r < B; r++) begin
      wide_t z_lead, z_lag;
      int n_lead, n_lag;
      bit detected, shape;
      z_lead = 0;
      z_lag  = 0;
      n_lead = 0;
      n_lag  = 0;
      for (int k = guard + 1; k <= guard + train; k++) begin
        if (r - k >= 0) begin
          z_lead += power[r-k];
          n_lead++;
        end
        if (r + k < B) begin
          z_lag += power[r+k];
          n_lag++;
        end
      end
      detected = (n_lead > 0 && 16 * n_lead * power[r] > scale * z_lead) ||
          (n_lag > 0 && 16 * n_lag * power[r] > scale * z_lag);
      shape = 1'b1;
      for (int k = 1; k <= peak_width; k++) begin
        wide_t below, above;
        below = (r - k >= 0) ? power[r-k] : 0;
        above = (r + k < B) ? power[r+k] : 0;
        if (!(power[r] > below && power[r] >= above)) shape = 1'b0;
      end
      if (detected && shape && r < min_range) below_min_range++;
      if (detected && shape && r >= min_range) begin
        det_t peak;
        int   at;
        peak.bin = r;
        peak.power = power[r];
        peak.angle = 0;
        at = peaks.size();
        foreach (peaks[q]) if (peaks[q].power == power[r]) equal_peaks++;
        for (int q = 0; q < peaks.size(); q++)
        if (power[r] > peaks[q].power) begin
          at = q;
          break;
        end
        peaks.insert(at, peak);
      end
    end
    // First and second angle of each kept peak
    for (int q = 0; q < peaks.size() && q < max_det; q++) begin
      wide_t d[C];
      int first, best2;
      det_t det;
      first = 0;
      for (int i = 0; i < C; i++) begin
        d[i] = beam_power(peaks[q].bin, i - C / 2);
        if (i > 0 && d[i] > d[first]) first = i;
        else if (i > 0 && d[i] == d[first]) tie_angles++;
      end
      det = peaks[q];
      det.angle = first - C / 2;
      dets.push_back(det);
      best2 = -1;
      for (int i = 0; i < C; i++) begin
        if (i == first) continue;
        if (d[i] > d[(i+C-1)%C] && d[i] >= d[(i+1)%C] && (best2 < 0 || d[i] > d[best2])) best2 = i;
      end
      if (best2 >= 0 && second != 0 && 16 * d[best2] >= second * d[first]) begin
        det.angle = best2 - C / 2;
        dets.push_back(det);
        second_angles++;
      end
    end
  endfunction

  function automatic wide_t square_wide(input longint value);
    wide_t magnitude;
    magnitude = (value < 0) ? wide_t'(-value) : wide_t'(value);
    return magnitude * magnitude;
  endfunction

  function automatic int abs_int(input int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic void model_track(input logic [CFG_W-1:0] cfg, input int bank,
                                      input logic [S-1:0] held);
    det_t dets[$];
    int gate_r, gate_a, birth, death, default_span;
    int pick[S];
    int pick_dist[S];
    int owner[16];
    bit taken[16];
    bit gated[16];
    bit assigned[S];
    int assigned_det[S];
    det_t claims[$];
    foreach (died_now[i]) died_now[i] = 0;
    gate_r = cfg_field(cfg, HC_GATE_R_LSB, 8);
    gate_a = cfg_field(cfg, HC_GATE_A_LSB, 4);
    birth = cfg_field(cfg, HC_BIRTH_LSB, 4);
    death = cfg_field(cfg, HC_DEATH_LSB, 4);
    default_span = cfg_field(cfg, HC_SPAN_LSB, 4);
    model_detect(cfg, bank, dets);
    det_count_seen += dets.size();
    foreach (gated[j]) gated[j] = 0;
    // Each taking part slot picks its nearest gated detection
    for (int i = 0; i < S; i++) begin
      bit tracked;
      tracked = !cfg[HC_SLOT_LSB+i*SLOT_CFG_W+SC_MANUAL];
      pick[i] = -1;
      pick_dist[i] = 0;
      assigned[i] = 1'b0;
      if (!tracked || slot_model[i].state == FREE) continue;
      foreach (dets[j]) begin
        int dr, da, centre;
        centre = slot_model[i].range_start + slot_model[i].span / 2;
        dr = abs_int(dets[j].bin - centre);
        da = abs_int(dets[j].angle - signed4(slot_model[i].angle));
        if (dr <= gate_r && da <= gate_a) gated[j] = 1;
        if (held[i] && (dets[j].bin < slot_model[i].range_start ||
                        dets[j].bin > slot_model[i].range_start + slot_model[i].span - 1)) begin
          if (dr <= gate_r && da <= gate_a) held_outside++;
          continue;
        end
        if (dr <= gate_r && da <= gate_a && (pick[i] < 0 || dr + da < pick_dist[i])) begin
          pick[i] = j;
          pick_dist[i] = dr + da;
        end
      end
    end
    // A detection picked by several slots goes to the nearest, then the lower slot
    for (int j = 0; j < 16; j++) begin
      int pickers;
      owner[j] = -1;
      pickers  = 0;
      for (int i = 0; i < S; i++)
      if (pick[i] == j) begin
        pickers++;
        if (owner[j] < 0 || pick_dist[i] < pick_dist[owner[j]]) owner[j] = i;
      end
      if (pickers > 1) shared_seen++;
      taken[j] = owner[j] >= 0;
      if (owner[j] >= 0) begin
        assigned[owner[j]] = 1'b1;
        assigned_det[owner[j]] = j;
      end
    end
    // Updates of the taking part slots
    for (int i = 0; i < S; i++) begin
      bit tracked;
      tracked = !cfg[HC_SLOT_LSB+i*SLOT_CFG_W+SC_MANUAL];
      if (!tracked) continue;
      if (slot_model[i].state == LIVE) begin
        if (held[i]) begin
          if (assigned[i]) held_moves++;
        end else if (assigned[i]) begin
          int r_d;
          r_d = dets[assigned_det[i]].bin;
          slot_model[i].range_start = (r_d - slot_model[i].span / 2 < 0) ? 0 :
              r_d - slot_model[i].span / 2;
          slot_model[i].angle = dets[assigned_det[i]].angle & 15;
          slot_model[i].misses = 0;
          slot_model[i].shadows = 0;
        end else if (pick[i] >= 0) begin
          shadowed_seen++;
          slot_model[i].shadows++;
          if (slot_model[i].shadows >= 8 * death) begin
            clear_tracked(i);
            died_now[i] = 1;
            deaths_seen++;
            shadow_deaths++;
          end
        end else begin
          slot_model[i].misses++;
          if (slot_model[i].misses >= death) begin
            clear_tracked(i);
            died_now[i] = 1;
            deaths_seen++;
          end
        end
      end else if (slot_model[i].state == TENTATIVE) begin
        if (assigned[i]) begin
          int r_d;
          r_d = dets[assigned_det[i]].bin;
          slot_model[i].hits++;
          slot_model[i].range_start = (r_d - slot_model[i].span / 2 < 0) ? 0 :
              r_d - slot_model[i].span / 2;
          slot_model[i].angle = dets[assigned_det[i]].angle & 15;
          if (slot_model[i].hits >= birth) begin
            slot_model[i].state = LIVE;
            births_seen++;
          end
        end else begin
          clear_tracked(i);
        end
      end
    end
    // Births: unassigned detections outside every gate and away from this
    // run's earlier claims take the lowest free tracked slots
    claims.delete();
    foreach (dets[j]) begin
      bit near;
      if (taken[j]) continue;
      if (gated[j]) begin
        gated_births++;
        continue;
      end
      near = 1'b0;
      foreach (claims[c])
      if (abs_int(
              dets[j].bin - claims[c].bin
          ) <= gate_r && abs_int(
              dets[j].angle - claims[c].angle
          ) <= gate_a)
        near = 1'b1;
      if (near) begin
        near_claims++;
        continue;
      end
      for (int i = 0; i < S; i++) begin
        bit tracked;
        tracked = !cfg[HC_SLOT_LSB+i*SLOT_CFG_W+SC_MANUAL];
        if (tracked && slot_model[i].state == FREE) begin
          int r_d;
          r_d = dets[j].bin;
          slot_model[i].state = (birth == 1) ? LIVE : TENTATIVE;
          if (birth == 1 && died_now[i]) reborn[i] = 1;
          if (birth == 1) births_seen++;
          slot_model[i].hits = 1;
          slot_model[i].misses = 0;
          slot_model[i].shadows = 0;
          slot_model[i].span = default_span;
          slot_model[i].range_start = (r_d - default_span / 2 < 0) ? 0 : r_d - default_span / 2;
          slot_model[i].angle = dets[j].angle & 15;
          claims.push_back(dets[j]);
          break;
        end
      end
    end
  endfunction

  // Random per-hop set
  function automatic logic [CFG_W-1:0] random_cfg(input bit track_en, input int manual_rate);
    logic [CFG_W-1:0] cfg;
    cfg = '0;
    cfg[HC_TRACK_EN] = track_en;
    cfg[HC_MAX_DET_LSB+:4] = 4'($urandom_range(1, 8));
    cfg[HC_GUARD_LSB+:4] = 4'($urandom_range(0, 7));
    cfg[HC_TRAIN_LSB+:4] = 4'($urandom_range(1, 15));
    cfg[HC_SCALE_LSB+:8] = 8'($urandom_range(20, 255));
    cfg[HC_GATE_R_LSB+:8] = 8'($urandom_range(0, 12));
    cfg[HC_GATE_A_LSB+:4] = 4'($urandom_range(0, 3));
    cfg[HC_BIRTH_LSB+:4] = 4'($urandom_range(1, 4));
    cfg[HC_DEATH_LSB+:4] = 4'($urandom_range(1, 4));
    cfg[HC_SPAN_LSB+:4] = 4'($urandom_range(1, 8));
    cfg[HC_MIN_RANGE_LSB+:8] =
        8'($urandom_range(0, 3) == 0 ? $urandom_range(0, B + 4) : $urandom_range(0, 6));
    cfg[HC_PEAK_LSB+:4] = 4'($urandom_range(1, 7));
    cfg[HC_SECOND_LSB+:4] = 4'($urandom_range(0, 15));
    for (int i = 0; i < S; i++) begin
      int sc;
      sc = HC_SLOT_LSB + i * SLOT_CFG_W;
      cfg[sc+SC_MANUAL] = $urandom_range(0, 99) < manual_rate;
      cfg[sc+SC_RANGE_LSB+:8] = 8'($urandom_range(0, B - 1));
      cfg[sc+SC_SPAN_LSB+:4] = 4'($urandom_range(1, 8));
      cfg[sc+SC_ANGLE_LSB+:4] = 4'($urandom_range(0, C - 1) - C / 2);
    end
    return cfg;
  endfunction

  // The table may change only at the end of an ack cycle or at the run start
  logic [TT_W*S-1:0] table_before;
  logic change_allowed = 1'b1;
  int acks = 0;
  int gen_advances = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (track_table !== table_before && !change_allowed)
        fail($sformatf("track table changed at cycle %0d without a swap", cycle));
      table_before   = track_table;
      change_allowed = swap_ack || (hop_evt_valid && hop_evt_start);
      if (swap_ack) acks++;
    end else begin
      table_before   = track_table;
      change_allowed = 1'b0;
    end
  end

  // Hop-power banks stay free after a reset or a run start until a hop-power done
  bit banks_free = 1'b1;
  int bank_checks = 0;

  always @(posedge clk) begin
    if (rst_n && banks_free) begin
      bank_checks++;
      if (hp_bank_busy !== 2'b00)
        fail($sformatf(
             "hop-power banks %b busy at cycle %0d before any hop-power done", hp_bank_busy, cycle
             ));
    end
    if (!rst_n || (hop_evt_valid && hop_evt_start)) banks_free <= 1'b1;
    else if (hp_done_valid) banks_free <= 1'b0;
  end

  // Channel-vector releases: one for each sample, in order, with its tag
  int samples_sent = 0;
  int releases = 0;
  logic [CV_TAG_W-1:0] sent_tags[$];

  always @(negedge clk) begin
    if (rst_n && cv_release) begin
      releases++;
      if (sent_tags.size() == 0) begin
        fail("channel vectors released ahead of their sample");
      end else if (cv_release_tag !== sent_tags[0]) begin
        fail($sformatf("release tag %h, expected %h", cv_release_tag, sent_tags[0]));
        void'(sent_tags.pop_front());
      end else begin
        void'(sent_tags.pop_front());
      end
    end
  end

  task automatic pulse_run_start(input logic [CFG_W-1:0] cfg);
    hop_evt_valid = 1'b1;
    hop_evt_start = 1'b1;
    hop_evt_hop = 0;
    hop_evt_complete = 1'b0;
    hop_evt_cfg = cfg;
    @(negedge clk);
    hop_evt_valid = 1'b0;
    hop_evt_start = 1'b0;
    model_run_start(cfg);
  endtask

  task automatic swap_for_hop(input int hop, input bit pending, input logic [CFG_W-1:0] cfg);
    int waited;
    swap_req = 1'b1;
    waited   = 0;
    while (!swap_ack) begin
      @(negedge clk);
      waited++;
      if (waited > 20000) begin
        fail($sformatf("no swap ack for hop %0d", hop));
        break;
      end
    end
    @(negedge clk);
    swap_req = 1'b0;
    if (pending) model_swap(cfg);
    if (track_table !== model_table())
      fail($sformatf(
           "table after the swap for hop %0d: %h, expected %h", hop, track_table, model_table()));
  endtask

  // Gap samples of a hop: mostly none, often the last, sometimes every sample
  int gap_last_runs = 0;
  int gap_only_hops = 0;

  function automatic logic [15:0] random_gaps();
    logic [15:0] gaps;
    case ($urandom_range(
        0, 7
    ))
      0, 1: gaps = 16'h8000 | (16'($urandom()) & 16'($urandom()) & 16'($urandom()));
      2: gaps = 16'hFFFF;
      3: gaps = 16'h7FFF;
      4: gaps = 16'($urandom()) & 16'($urandom());
      default: gaps = '0;
    endcase
    return gaps;
  endfunction

  // Channel-vector hold, from the cycles of the events that start and end it
  int hold_end_cycle = -1;
  int hold_power_cycle = -1;
  int hold_second_cycle = -1;
  int hold_clear_cycle = -1;
  bit hold_run = 1'b0;
  int hold_cycles = 0;
  int hold_late_seconds = 0;

  always @(posedge clk) begin
    if (!rst_n || (hop_evt_valid && hop_evt_start)) begin
      hold_run <= 1'b0;
      hold_second_cycle <= -1;
    end else begin
      if (hop_evt_valid) begin
        hold_end_cycle   <= cycle;
        hold_power_cycle <= -1;
        hold_clear_cycle <= -1;
        hold_run         <= hop_evt_cfg[HC_TRACK_EN] && hop_evt_complete;
      end
      if (hp_done_valid) hold_power_cycle <= cycle;
      if (bf_sample_valid && bf_sample_tag[3:0] == 4'd14) begin
        hold_second_cycle <= cycle;
        if (hold_run && hold_power_cycle >= 0) hold_late_seconds++;
      end
      if (bf_sample_valid && bf_sample_last) begin
        hold_second_cycle <= -1;
        hold_power_cycle  <= -1;
      end
    end
  end

  // Form the hold in force as ingest does: the unit's hold, or the hop-end
  // event of a hop with a tracker run in its own cycle
  wire event_hold = hop_end_valid && hop_end_complete && hop_end_cfg[HC_TRACK_EN];
  wire hold_in_force = cv_hold || event_hold;
  wire [CV_TAG_W-5:0] hold_in_force_hop = event_hold ? hop_end_hop[CV_TAG_W-5:0] : cv_hold_hop;

  always @(negedge clk) begin
    if (rst_n) begin
      bit expected;
      if (hold_clear_cycle < 0 && hold_power_cycle >= 0 && hold_second_cycle >= 0)
        hold_clear_cycle = hold_power_cycle > hold_second_cycle ? hold_power_cycle :
            hold_second_cycle;
      expected = hold_run && cycle > hold_end_cycle &&
          !(hold_clear_cycle >= 0 && cycle > hold_clear_cycle);
      if (hold_in_force !== expected)
        fail($sformatf(
             "channel-vector hold %b at cycle %0d, expected %b", hold_in_force, cycle, expected));
      if (cv_hold !== (expected && !event_hold))
        fail($sformatf("unit hold %b at cycle %0d, expected %b", cv_hold, cycle,
                       expected && !event_hold));
      if (hold_in_force === 1'b1 && hold_in_force_hop !== 3'(hop_evt_hop))
        fail("hold names the wrong hop");
      if (cv_hold === 1'b1 && cv_hold_hop !== 3'(hop_evt_hop)) fail("unit hold names the wrong hop");
      if (expected) hold_cycles++;
    end
  end

  // One hop: samples, hop-end event, hop-power done and decisions. The hop end
  // comes before the second-last or the last sample, as the beamformer's
  // backlog allows.
  task automatic run_hop(input int hop, input logic [CFG_W-1:0] cfg, input logic [15:0] gaps,
                         input int held);
    int end_before;
    bit complete;
    complete   = gaps != 16'hFFFF;
    end_before = $urandom_range(0, 3) == 0 ? 14 : 15;
    if (cfg[HC_TRACK_EN] && complete && gaps[15]) gap_last_runs++;
    if (!complete) gap_only_hops++;
    for (int m = 0; m < 16; m++) begin
      repeat ($urandom_range(2, 12)) @(negedge clk);
      if (m == end_before) begin
        hop_evt_valid = 1'b1;
        hop_evt_hop = hop;
        hop_evt_complete = complete;
        hop_evt_cfg = cfg;
        @(negedge clk);
        hop_evt_valid = 1'b0;
        repeat ($urandom_range(1, 20)) @(negedge clk);
        hp_done_valid = 1'b1;
        hp_done_hop = hop;
        hp_done_last_gap = gaps[15];
        @(negedge clk);
        hp_done_valid = 1'b0;
        repeat ($urandom_range(0, 20)) @(negedge clk);
      end
      bf_sample_valid = 1'b1;
      bf_sample_last  = m == 15;
      bf_sample_gap   = gaps[m];
      bf_sample_tag   = {hop[2:0], m[3:0]};
      sent_tags.push_back(bf_sample_tag);
      samples_sent++;
      @(negedge clk);
      bf_sample_valid = 1'b0;
      bf_sample_last  = 1'b0;
      bf_sample_gap   = 1'b0;
    end
    repeat ($urandom_range(50, 400)) @(negedge clk);
    slot_held = (held < 0) ? S'($urandom()) & S'($urandom()) : S'(held);
    if (cfg[HC_TRACK_EN] && complete) model_track(cfg, hop % 2, slot_held & live_flags());
    decisions_done = 1'b1;
    @(negedge clk);
    decisions_done = 1'b0;
  endtask


  // Targets of the tracker scenario: a power peak with two shoulders and a
  // channel vector steered to the target's angle
  typedef struct {
    int bin;
    int angle;
    int shift;
  } target_t;

  target_t targets[$];

  function automatic logic [23:0] wide_part(input int size);
    return 24'($signed($urandom_range(0, (1 << (size + 1)) - 1)) - (1 << size));
  endfunction

  function automatic void fill_hop(input int hop, input bit wide);
    int bank;
    bank = hop % 2;
    // Move, drop and add targets
    foreach (targets[t]) begin
      targets[t].bin += $urandom_range(0, 2) - 1;
      if (targets[t].bin < 0) targets[t].bin = 0;
      if (targets[t].bin > B - 1) targets[t].bin = B - 1;
    end
    if (targets.size() > 0 && $urandom_range(0, 5) == 0)
      targets.delete($urandom_range(0, targets.size() - 1));
    // Two companions merge half way, which leaves two slots at equal distance
    if (targets.size() >= 2 && $urandom_range(
            0, 3
        ) == 0 && targets[0].angle == targets[1].angle &&
            ((targets[1].bin - targets[0].bin) % 2) == 0 && targets[0].bin != targets[1].bin) begin
      targets[0].bin = (targets[0].bin + targets[1].bin) / 2;
      targets.delete(1);
    end
    // Two occupants close in and share one peak, so a live slot is shadowed
    if (targets.size() >= 2 && $urandom_range(0, 5) == 0 && targets[0].bin < B - 1) begin
      targets[1].bin   = targets[0].bin + 1;
      targets[1].angle = targets[0].angle;
    end
    if (targets.size() < 6 && $urandom_range(0, 2) == 0) begin
      target_t target;
      target.bin = $urandom_range(0, 3) == 0 ? ($urandom_range(0, 1) ? 0 : B - 1) :
          $urandom_range(0, B - 1);
      target.angle = $urandom_range(0, C - 1) - C / 2;
      target.shift = $urandom_range(30, 54);
      targets.push_back(target);
      // A close companion gives slots that compete for one detection
      if ($urandom_range(0, 2) == 0 && target.bin < B - 4) begin
        target.bin += $urandom_range(2, 4);
        targets.push_back(target);
      end
    end
    for (int r = 0; r < B; r++) power_mem[bank][r] = 56'($urandom_range(60000, 65535));
    foreach (targets[t]) begin
      logic [55:0] peak;
      peak = 56'(1) << targets[t].shift;
      power_mem[bank][targets[t].bin] += peak;
      if (targets[t].bin > 0) power_mem[bank][targets[t].bin-1] += peak >> 2;
      if (targets[t].bin < B - 1) power_mem[bank][targets[t].bin+1] += peak >> 2;
    end
    // Two peaks of exactly equal power now and then
    if (targets.size() >= 2 && $urandom_range(
            0, 2
        ) == 0 && targets[0].bin > 0 && targets[0].bin < B - 1 && targets[1].bin > 0 &&
            targets[1].bin < B - 1 &&
            (targets[0].bin > targets[1].bin + 2 || targets[1].bin > targets[0].bin + 2)) begin
      for (int k = -1; k <= 1; k++)
      power_mem[bank][targets[1].bin+k] = power_mem[bank][targets[0].bin+k];
    end
    for (int a = 0; a < C * B; a++)
    vector_mem[a] = {24'($signed(10'($urandom()))), 24'($signed(10'($urandom())))};
    foreach (targets[t]) begin
      int scale, other, other_scale;
      bit pair;
      pair = $urandom_range(0, 2) == 0;
      scale = $urandom_range(0, 4) == 0 ? 0 : $urandom_range(16, pair ? 255 : 511);
      // A second occupant in the same bin at another angle now and then
      other = $urandom_range(0, C - 1) - C / 2;
      other_scale = pair ? $urandom_range(4, 255) : 0;
      for (int n = 0; n < C; n++) begin
        int re, im;
        re = steer_re[targets[t].angle][n] * scale + steer_re[other][n] * other_scale;
        im = -steer_im[targets[t].angle][n] * scale - steer_im[other][n] * other_scale;
        vector_mem[n*B+targets[t].bin] = {24'(im), 24'(re)};
      end
    end
    // Replace half the steered vectors with random ones of every size up to full scale
    if (wide) begin
      foreach (targets[t]) begin
        if ($urandom_range(0, 1)) begin
          int size;
          size = $urandom_range(0, 23);
          for (int n = 0; n < C; n++)
          vector_mem[n*B+targets[t].bin] = {wide_part(size), wide_part(size)};
        end
      end
    end
  endfunction

  // Directed cases: stimulus and expected tables from dv/unit/track/directed.py
  int directed_checks = 0;

  function automatic int read_int(input int fd);
    int value, got;
    got = $fscanf(fd, "%d", value);
    if (got != 1) begin
      $display("FAIL: directed case file ends early");
      $fatal(1, "directed file");
    end
    return value;
  endfunction

  task automatic check_directed(input int hop, input int expected[S][6], input int gen0[S]);
    for (int i = 0; i < S; i++) begin
      logic [TT_W-1:0] entry;
      int gen_step;
      entry = track_table[i*TT_W+:TT_W];
      gen_step = (int'(entry[TT_GEN_LSB+:8]) - gen0[i] + 256) % 256;
      directed_checks++;
      if (entry[TT_LIVE] !== 1'(expected[i][0]) || gen_step != expected[i][1] ||
          int'(entry[TT_RANGE_LSB+:8]) != expected[i][2] ||
          int'(entry[TT_SPAN_LSB+:4]) != expected[i][3] ||
          entry[TT_ANGLE_LSB+:4] !== 4'(expected[i][4]) ||
          entry[TT_MANUAL] !== 1'(expected[i][5]))
        fail($sformatf(
             "directed hop %0d slot %0d: live %0d, generation +%0d, range %0d, span %0d, angle %0d, manual %0d; expected %0d, +%0d, %0d, %0d, %0d, %0d",
             hop,
             i,
             entry[TT_LIVE],
             gen_step,
             entry[TT_RANGE_LSB+:8],
             entry[TT_SPAN_LSB+:4],
             signed4(
                 int'(entry[TT_ANGLE_LSB+:4])
             ),
             entry[TT_MANUAL],
             expected[i][0],
             expected[i][1],
             expected[i][2],
             expected[i][3],
             expected[i][4],
             expected[i][5]
             ));
    end
  endtask

  task automatic run_directed();
    string path;
    int fd, runs;
    if (!$value$plusargs("directed=%s", path)) begin
      fail("no +directed case file");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    runs = read_int(fd);
    for (int run = 0; run < runs; run++) begin
      logic [CFG_W-1:0] cfg;
      logic [CFG_W-1:0] closed_cfg;
      int hops;
      int gen0[S];
      int expected[S][6];
      cfg = '0;
      cfg[HC_TRACK_EN] = 1'b1;
      cfg[HC_MAX_DET_LSB+:4] = 4'(read_int(fd));
      cfg[HC_GUARD_LSB+:4] = 4'(read_int(fd));
      cfg[HC_TRAIN_LSB+:4] = 4'(read_int(fd));
      cfg[HC_SCALE_LSB+:8] = 8'(read_int(fd));
      cfg[HC_GATE_R_LSB+:8] = 8'(read_int(fd));
      cfg[HC_GATE_A_LSB+:4] = 4'(read_int(fd));
      cfg[HC_BIRTH_LSB+:4] = 4'(read_int(fd));
      cfg[HC_DEATH_LSB+:4] = 4'(read_int(fd));
      cfg[HC_SPAN_LSB+:4] = 4'(read_int(fd));
      cfg[HC_MIN_RANGE_LSB+:8] = 8'(read_int(fd));
      cfg[HC_PEAK_LSB+:4] = 4'(read_int(fd));
      cfg[HC_SECOND_LSB+:4] = 4'(read_int(fd));
      for (int i = 0; i < S; i++) cfg[HC_SLOT_LSB+i*SLOT_CFG_W+SC_SPAN_LSB+:4] = 4'd1;
      hops = read_int(fd);
      $display("directed run %0d of %0d, %0d hops", run, runs, hops);
      pulse_run_start(cfg);
      @(negedge clk);
      for (int i = 0; i < S; i++) gen0[i] = int'(track_table[i*TT_W+TT_GEN_LSB+:8]);
      closed_cfg = cfg;
      for (int hop = 0; hop < hops; hop++) begin
        logic [CFG_W-1:0] hop_cfg;
        int held, entries, manual, manual_range, manual_span, manual_angle;
        swap_for_hop(hop, hop > 0, closed_cfg);
        if (hop > 0) check_directed(hop - 1, expected, gen0);
        held = read_int(fd);

        // Apply the hop's TRACK_EN and manual slots
        hop_cfg = cfg;
        hop_cfg[HC_TRACK_EN] = 1'(read_int(fd));
        manual = read_int(fd);
        manual_range = read_int(fd);
        manual_span = read_int(fd);
        manual_angle = read_int(fd);
        for (int i = 0; i < S; i++) begin
          int sc;
          sc = HC_SLOT_LSB + i * SLOT_CFG_W;
          if (manual >> i & 1) begin
            hop_cfg[sc+SC_MANUAL] = 1'b1;
            hop_cfg[sc+SC_RANGE_LSB+:8] = 8'(manual_range);
            hop_cfg[sc+SC_SPAN_LSB+:4] = 4'(manual_span);
            hop_cfg[sc+SC_ANGLE_LSB+:4] = 4'(manual_angle);
          end
        end
        for (int r = 0; r < B; r++) begin
          logic [55:0] value;
          if ($fscanf(fd, "%h", value) != 1) begin
            $display("FAIL: directed case file ends early");
            $fatal(1, "directed file");
          end
          power_mem[hop%2][r] = value;
        end
        foreach (vector_mem[a]) vector_mem[a] = '0;
        entries = read_int(fd);
        for (int e = 0; e < entries; e++) begin
          int bin, n, re, im;
          bin = read_int(fd);
          n = read_int(fd);
          re = read_int(fd);
          im = read_int(fd);
          vector_mem[n*B+bin] = {24'(im), 24'(re)};
        end
        for (int i = 0; i < S; i++) for (int f = 0; f < 6; f++) expected[i][f] = read_int(fd);
        run_hop(hop, hop_cfg, 16'h0000, held);
        closed_cfg = hop_cfg;
      end
      swap_for_hop(hops, 1'b1, closed_cfg);
      check_directed(hops - 1, expected, gen0);
    end
    $fclose(fd);
    $display("%0d directed slot checks", directed_checks);
  endtask

  // Scenario
  initial begin
    logic [CFG_W-1:0] cfg;
    logic [TT_W*S-1:0] old_table;
    int hops;
    $display("tb_track: NUM_TX=%0d N=%0d slots=%0d", NUM_TX, N, S);
    for (int i = 0; i < S; i++) table_model[i] = '{0, 0, 0, 0, 0, 0};
    foreach (power_mem[bank, bin]) power_mem[bank][bin] = '0;
    foreach (vector_mem[a]) vector_mem[a] = '0;
    build_steering();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Table part: manual slots, reprogramming and the tracker switched on and off
    for (int run = 0; run < 2; run++) begin
      cfg = random_cfg(run == 1, 50);
      $display("run %0d starts", run);
      pulse_run_start(cfg);
      @(negedge clk);
      if (track_table !== model_table())
        fail($sformatf("run-start table %h, expected %h", track_table, model_table()));
      hops = 12;
      for (int hop = 0; hop < hops; hop++) begin
        logic [CFG_W-1:0] hop_cfg;
        old_table = track_table;
        swap_for_hop(hop, hop > 0, cfg);
        for (int i = 0; i < S; i++)
        if (track_table[i*TT_W+TT_GEN_LSB+:8] != old_table[i*TT_W+TT_GEN_LSB+:8]) gen_advances++;
        // Keep most manual settings and reprogram some, so that both cases occur
        hop_cfg = $urandom_range(0, 2) == 0 ? random_cfg($urandom_range(0, 1), 50) : cfg;
        if ($urandom_range(0, 1) == 0) begin
          int i, sc;
          i = $urandom_range(0, S - 1);
          sc = HC_SLOT_LSB + i * SLOT_CFG_W;
          hop_cfg[sc+SC_RANGE_LSB+:8] = 8'($urandom_range(0, B - 1));
        end
        run_hop(hop, hop_cfg, random_gaps(), -1);
        cfg = hop_cfg;
      end
      swap_for_hop(hops, 1'b1, cfg);
      repeat (50) @(negedge clk);
      if (busy) fail("busy after the last swap");
    end

    // Tracker: targets that appear, move, share detections and vanish
    for (int run = 2; run < 5; run++) begin
      cfg = random_cfg(1'b1, 20);
      if (run < 4) $display("run %0d starts with the tracker", run);
      else $display("run %0d starts with the tracker and channel vectors of every size", run);
      pulse_run_start(cfg);
      targets.delete();
      foreach (power_mem[bank, bin]) power_mem[bank][bin] = '0;
      hops = 40;
      for (int hop = 0; hop < hops; hop++) begin
        logic [CFG_W-1:0] hop_cfg;
        logic [15:0] gaps;
        swap_for_hop(hop, hop > 0, cfg);
        hop_cfg = $urandom_range(0, 3) == 0 ? random_cfg(1'b1, 20) : cfg;
        gaps    = $urandom_range(0, 3) == 0 ? random_gaps() : 16'h0000;
        fill_hop(hop, run == 4);
        run_hop(hop, hop_cfg, gaps, -1);
        cfg = hop_cfg;
      end
      swap_for_hop(hops, 1'b1, cfg);
      repeat (50) @(negedge clk);
      if (busy) fail("busy after the last swap");
    end
    run_directed();

    // Reset while the tracker holds a hop-power bank
    $display("reset with a hop-power bank held");
    cfg = random_cfg(1'b1, 0);
    pulse_run_start(cfg);
    swap_for_hop(0, 1'b0, cfg);
    hop_evt_valid = 1'b1;
    hop_evt_hop = 0;
    hop_evt_complete = 1'b1;
    hop_evt_cfg = cfg;
    @(negedge clk);
    hop_evt_valid = 1'b0;
    repeat (3) @(negedge clk);
    hp_done_valid = 1'b1;
    hp_done_hop = 0;
    hp_done_last_gap = 1'b0;
    @(negedge clk);
    hp_done_valid = 1'b0;
    if (hp_bank_busy !== 2'b01)
      fail($sformatf("hop-power banks %b after the done of hop 0", hp_bank_busy));
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    if (hp_bank_busy !== 2'b00) fail($sformatf("hop-power banks %b in reset", hp_bank_busy));
    rst_n = 1'b1;
    for (int i = 0; i < S; i++) table_model[i] = '{0, 0, 0, 0, 0, 0};
    repeat (20) @(negedge clk);
    if (track_table !== model_table()) fail("track table not cleared by the reset");
    if (busy) fail("busy after the reset");
    $display("%0d cycles checked for free hop-power banks", bank_checks);

    $display("%0d detections, %0d births, %0d deaths, %0d shared detections, %0d held slots",
             det_count_seen, births_seen, deaths_seen, shared_seen, held_moves);
    $display("%0d equal beam powers, %0d peaks of equal power", tie_angles, equal_peaks);
    $display(
        "%0d second angles, %0d shadowed slots, %0d births kept out by a gate, %0d peaks below the minimum range",
        second_angles, shadowed_seen, gated_births, below_min_range);
    $display("%0d deaths after shadowed runs", shadow_deaths);
    $display(
        "%0d gated detections outside a held slot's span, %0d births kept out by an earlier claim",
        held_outside, near_claims);
    if (det_count_seen == 0 || births_seen == 0 || deaths_seen == 0 || held_moves == 0 ||
        equal_peaks == 0 || tie_angles == 0 || (S > 2 && shared_seen == 0) ||
        second_angles == 0 || (S > 2 && shadowed_seen == 0) || gated_births == 0 ||
        below_min_range == 0 || held_outside == 0 || near_claims == 0 || shadow_deaths == 0)
      fail("the tracker scenario missed one of its cases");

    $display("%0d tracked hops ending in a gap, %0d hops without a complete sample", gap_last_runs,
             gap_only_hops);
    $display("%0d cycles of channel-vector hold, %0d holds that waited for the second-last sample",
             hold_cycles, hold_late_seconds);
    if (gap_last_runs == 0 || gap_only_hops == 0 || hold_late_seconds == 0)
      fail("the gap hops missed one of their cases");

    if (releases != samples_sent)
      fail($sformatf("%0d channel-vector releases for %0d samples", releases, samples_sent));
    $display("%0d swaps, %0d generation advances, %0d releases", acks, gen_advances, releases);
    if (errors == 0) begin
      $display("PASS: tb_track, %0d cycles", cycle);
    end else begin
      $display("FAIL: tb_track, %0d errors", errors);
      $fatal(1, "tb_track failed");
    end
    $finish;
  end

  // Register each hop end as the ingest unit does, after every stimulus
  // process so that their random seeds stay as they were
  always @(posedge clk) begin
    hop_end_valid <= rst_n && hop_evt_valid && !hop_evt_start;
    if (hop_evt_valid && !hop_evt_start) begin
      hop_end_hop      <= hop_evt_hop;
      hop_end_complete <= hop_evt_complete;
      hop_end_cfg      <= hop_evt_cfg;
    end
  end

endmodule
