// Bracken-RSP ingest unit testbench

`timescale 1ns / 1ps

module tb_ingest #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam int N = SAMPLES_PER_RAMP;
  localparam int R = RAMPS_PER_HOP;
  localparam int SP = 2 * N + 128;
  localparam int TOL = 16;
  localparam int LEGAL_SPACING = 2000;
  localparam int READOUT_DELAY = 9;
  localparam int RELEASE_DELAY = 20;
  localparam int START_DELAY = 8;
  localparam int CLUTTER_DELAY = 4 * N + 40;
  localparam int CLUTTER_ROOM = 8;
  localparam longint CYCLE_BUDGET = 4_000_000;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cyc = 0;
  int     failures = 0;

  always #1 clk = ~clk;

  // Unit ports
  logic                 adc_valid = 1'b0;
  logic [         47:0] adc_data = '0;
  logic                 adc_ramp_start = 1'b0;
  logic                 adc_tx_index = 1'b0;
  logic                 run = 1'b0;
  logic                 run_start = 1'b0;
  logic [         43:0] chirp_cfg = '0;
  logic [HOP_CFG_W-1:0] hop_cfg = '0;
  wire                  cfg_load;
  wire  [         31:0] hop_number;
  wire                  anchored;
  wire                  rd_valid;
  wire  [         31:0] rd_data;
  wire                  rd_first;
  wire                  rd_frame;
  wire                  rd_last;
  wire                  desc_valid;
  wire  [         51:0] desc_data;
  wire                  hop_evt_valid;
  wire                  hop_evt_start;
  wire  [         31:0] hop_evt_hop;
  wire  [HOP_CFG_W-1:0] hop_evt_cfg;
  wire                  hop_end_valid;
  wire  [         31:0] hop_end_hop;
  wire                  hop_end_complete;
  wire  [HOP_CFG_W-1:0] hop_end_cfg;
  logic                 cv_release = 1'b0;
  logic [ CV_TAG_W-1:0] cv_release_tag = '0;
  logic [          1:0] hp_bank_busy = 2'b00;
  logic                 bf_sample_start = 1'b0;
  logic                 cv_hold = 1'b0;
  logic                 desc_done = 1'b0;
  logic [ CV_TAG_W-5:0] cv_hold_hop = '0;
  wire  [          8:0] ingest_err;
  wire                  busy;

  brk_ingest #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .adc_valid       (adc_valid),
      .adc_data        (adc_data),
      .adc_ramp_start  (adc_ramp_start),
      .adc_tx_index    (adc_tx_index),
      .run             (run),
      .run_start       (run_start),
      .chirp_cfg       (chirp_cfg),
      .hop_cfg         (hop_cfg),
      .cfg_load        (cfg_load),
      .hop_number      (hop_number),
      .anchored        (anchored),
      .rd_valid        (rd_valid),
      .rd_data         (rd_data),
      .rd_first        (rd_first),
      .rd_frame        (rd_frame),
      .rd_last         (rd_last),
      .desc_valid      (desc_valid),
      .desc_data       (desc_data),
      .desc_done       (desc_done),
      .hop_evt_valid   (hop_evt_valid),
      .hop_evt_start   (hop_evt_start),
      .hop_evt_hop     (hop_evt_hop),
      .hop_evt_cfg     (hop_evt_cfg),
      .hop_end_valid   (hop_end_valid),
      .hop_end_hop     (hop_end_hop),
      .hop_end_complete(hop_end_complete),
      .hop_end_cfg     (hop_end_cfg),
      .cv_release      (cv_release),
      .cv_release_tag  (cv_release_tag),
      .hp_bank_busy    (hp_bank_busy),
      .bf_sample_start (bf_sample_start),
      .cv_hold         (cv_hold),
      .cv_hold_hop     (cv_hold_hop),
      .ingest_err      (ingest_err),
      .busy            (busy)
  );

  task automatic fail(input string message);
    failures++;
    $error("[%0d] %s", cyc, message);
  endtask

  // Rounding and the range window from the specification's formulas
  function automatic longint rne(input longint value, input int shift);
    longint quotient;
    longint remainder;
    longint half;
    quotient  = value >>> shift;
    remainder = value - (quotient <<< shift);
    half      = 64'sd1 <<< (shift - 1);
    if (remainder > half || (remainder == half && quotient[0])) return quotient + 1;
    return quotient;
  endfunction

  function automatic int window_weight(input int n);
    real angle;
    real value;
    angle = 3.14159265358979323846 * n / N;
    value = 32768.0 * $sin(angle) * $sin(angle);
    return $rtoi(value + 0.5);
  endfunction

  int window_table[N];

  initial begin
    for (int n = 0; n < N; n++) window_table[n] = window_weight(n);
  end

  // Register file stand-in: shadow set, active set and loads
  logic   [         19:0] shadow_spacing;
  logic   [         15:0] shadow_tol;
  logic   [          3:0] shadow_reanchor;
  logic   [          3:0] shadow_alpha;
  int                     load_count;
  logic   [HOP_CFG_W-1:0] set_of_hop      [int];
  logic   [          3:0] alpha_of_hop    [int];
  longint                 load_cycle      [int];

  function automatic logic [HOP_CFG_W-1:0] make_set(input int tag);
    logic [HOP_CFG_W-1:0] value;
    for (int i = 0; i < HOP_CFG_W; i += 32) value[i+:32] = 32'hC0DE_0000 + tag * 32'h0001_0101;
    return value;
  endfunction

  function automatic logic [43:0] make_chirp_cfg();
    logic [43:0] value;
    value = '0;
    value[CC_SPACING_LSB+:CC_SPACING_W] = shadow_spacing;
    value[CC_TOL_LSB+:CC_TOL_W] = shadow_tol;
    value[CC_REANCHOR_LSB+:4] = shadow_reanchor;
    value[CC_ALPHA_LSB+:4] = shadow_alpha;
    return value;
  endfunction

  // Load the active sets as the register file does: the run-start set so that
  // it is in place in the start cycle, a hop's set at its cfg_load
  task automatic load_set(input bit first);
    if (first) load_count = 0;
    else load_count++;
    chirp_cfg <= make_chirp_cfg();
    hop_cfg   <= make_set(load_count);
    set_of_hop[load_count] = make_set(load_count);
    alpha_of_hop[load_count] = shadow_alpha;
    load_cycle[load_count] = cyc;
    shadow_alpha = 4'd4 + 4'((load_count + 1) % 7);
  endtask

  always @(posedge clk) begin
    if (cfg_load) load_set(1'b0);
  end

  // Front end: strobes with a stream of sample sets after each
  typedef struct {
    longint t;
    bit     tx;
    int     count;
    int     label;
    int     offset;
    int     clip_lane;
  } ramp_t;

  ramp_t         ramps             [$];
  logic   [47:0] stream_data       [N];
  int            stream_left = 0;
  int            stream_index = 0;
  int            stream_label = -1;
  longint        stream_strobe = 0;
  logic   [47:0] chirp_samples     [int] [N];
  longint        chirp_last_cycle  [int];
  longint        strobe_cycle      [int];

  function automatic logic [11:0] make_sample(input int offset);
    int value;
    value = offset + $signed($urandom_range(0, 1200)) - 600;
    if (value > 2046) value = 2046;
    if (value < -2047) value = -2047;
    return value[11:0];
  endfunction

  task automatic schedule(input longint t, input bit tx, input int count, input int label,
                          input int offset = 0, input int clip_lane = -1);
    ramp_t ramp;
    ramp.t = t;
    ramp.tx = tx;
    ramp.count = count;
    ramp.label = label;
    ramp.offset = offset;
    ramp.clip_lane = clip_lane;
    ramps.push_back(ramp);
  endtask

  // Schedule whole ramps for consecutive slots, the first at base, one spacing apart
  task automatic schedule_slots(input longint base, input int first, input int count,
                                input int spacing = SP);
    for (int k = first; k < first + count; k++)
      schedule(base + (k - first) * spacing, k % NUM_TX, N, k);
  endtask

  always @(negedge clk) begin
    ramp_t ramp;
    adc_valid      <= 1'b0;
    adc_ramp_start <= 1'b0;
    adc_tx_index   <= 1'b0;
    adc_data       <= '0;
    if (stream_left > 0 && cyc > stream_strobe) begin
      adc_valid <= 1'b1;
      adc_data  <= stream_data[stream_index];
      stream_index++;
      stream_left--;
      if (stream_index == N && stream_label >= 0) begin
        chirp_samples[stream_label] = stream_data;
        chirp_last_cycle[stream_label] = cyc;
      end
    end
    if (ramps.size() > 0 && ramps[0].t == cyc) begin
      ramp = ramps.pop_front();
      adc_ramp_start <= 1'b1;
      adc_tx_index   <= ramp.tx;
      stream_strobe = cyc;
      stream_left   = ramp.count;
      stream_index  = 0;
      stream_label  = ramp.label;
      if (ramp.label >= 0) strobe_cycle[ramp.label] = cyc;
      for (int n = 0; n < N; n++) begin
        for (int lane = 0; lane < 4; lane++) begin
          stream_data[n][12*lane+:12] = make_sample(ramp.offset + 300 * lane);
        end
      end
      if (ramp.clip_lane >= 0) begin
        stream_data[37][12*ramp.clip_lane+:12] = (ramp.clip_lane % 2) ? 12'h7FF : 12'h800;
      end
    end else if (ramps.size() > 0 && ramps[0].t < cyc) begin
      fail($sformatf("ramp scheduled at %0d is in the past", ramps[0].t));
      void'(ramps.pop_front());
    end
  end

  // Release each chirp's channel-vector group after its last read-out point,
  // tagged with the chirp's sample, one release a cycle
  typedef struct {
    logic [CV_TAG_W-1:0] tag;
    longint              due;
  } release_t;

  bit                      release_hold = 0;
  logic     [CV_TAG_W-1:0] admitted_tags    [$];
  release_t                releases         [$];

  always @(negedge clk) begin
    cv_release <= 1'b0;
    if (releases.size() > 0 && cyc >= releases[0].due && !release_hold) begin
      cv_release     <= 1'b1;
      cv_release_tag <= releases[0].tag;
      void'(releases.pop_front());
    end
  end

  always @(posedge clk) begin
    release_t item;
    if (desc_valid && !desc_data[DESC_GAP])
      admitted_tags.push_back({desc_data[DESC_HOP_LSB+:3], desc_data[DESC_SAMPLE_LSB+:4]});
    if (rd_valid && rd_last) begin
      if (admitted_tags.size() == 0) begin
        fail("read-out ended with no admitted chirp");
      end else begin
        item.tag = admitted_tags.pop_front();
        item.due = cyc + RELEASE_DELAY;
        releases.push_back(item);
      end
    end
  end

  // Return each descriptor from the clutter filter in order, a gap two cycles
  // after it arrives and a chirp after its clutter pass. While the test holds
  // the returns, only those it grants go, one a cycle.
  bit     done_hold = 0;
  int     done_grant = 0;
  longint done_due      [$];
  longint last_done_due = 0;

  always @(posedge clk) begin
    if (desc_valid) begin
      last_done_due = (desc_data[DESC_GAP] ? cyc + 2 : cyc + CLUTTER_DELAY);
      if (done_due.size() > 0 && last_done_due <= done_due[$]) last_done_due = done_due[$] + 1;
      done_due.push_back(last_done_due);
    end
  end

  always @(negedge clk) begin
    desc_done <= 1'b0;
    if (done_due.size() > 0 && cyc >= done_due[0] && (!done_hold || done_grant > 0)) begin
      desc_done <= 1'b1;
      void'(done_due.pop_front());
      if (done_hold) done_grant--;
    end
  end

  // Room in the clutter filter. A slot issued in cycle i, whose descriptor
  // leaves in i + 1, needs fewer than eight slots issued before cycle i that
  // have not returned before cycle i. While the test watches the issue, every
  // return must let exactly one slot go in the cycle after it.
  bit       room_watch = 0;
  longint   issued_total = 0;
  longint   returned_total = 0;
  longint   returned_before_issue = 0;
  longint   done_cycles           [$];
  bit [1:0] done_delay = '0;

  always @(posedge clk) begin
    if (desc_valid && issued_total - returned_before_issue >= CLUTTER_ROOM)
      fail($sformatf(
           "descriptor issued with %0d earlier ones held", issued_total - returned_before_issue));
    if (room_watch && desc_valid != done_delay[1])
      fail(desc_valid ? "descriptor issued without a return before it" :
               "no descriptor in the cycle after the issue that a return allowed");
    returned_before_issue = returned_total;
    issued_total += desc_valid;
    returned_total += desc_done;
    if (desc_done) done_cycles.push_back(cyc);
    done_delay = {done_delay[0], desc_done};
  end

  // Start each slow-time sample in the beamformer a few cycles after the
  // descriptor of its last ramp, one a cycle, unless the test holds them
  bit     start_hold = 0;
  longint start_due      [$];
  longint start_cycles   [$];

  always @(negedge clk) begin
    bf_sample_start <= 1'b0;
    if (start_due.size() > 0 && cyc >= start_due[0] && !start_hold) begin
      bf_sample_start <= 1'b1;
      start_cycles.push_back(cyc);
      void'(start_due.pop_front());
    end
  end

  always @(posedge clk) begin
    if (desc_valid && desc_data[DESC_TX] == NUM_TX - 1) start_due.push_back(cyc + START_DELAY);
  end

  // Error pulses of the current scenario, by class
  longint err_cycles[ING_ERR_W][$];

  always @(posedge clk) begin
    for (int i = 0; i < ING_ERR_W; i++) if (ingest_err[i]) err_cycles[i].push_back(cyc);
  end

  // Expectations of the current scenario
  int     expect_cause    [int];
  bit     check_delay;
  int     skip_delay      [int];
  longint expect_end      [int];
  longint expect_admit    [int];
  int     expect_err      [ING_ERR_W];
  int     err_count       [ING_ERR_W];
  int     desc_count;
  int     slot_seen;
  int     next_hop_event;
  int     gap_hops;
  longint run_start_cycle;
  bit     tx0_gap;

  function automatic bit slot_gap(input int slot);
    return expect_cause.exists(slot);
  endfunction

  // Descriptors
  typedef struct {
    int     slot;
    longint last_cycle;
  } readout_t;

  readout_t readouts[$];

  always @(posedge clk) begin
    if (desc_valid) begin
      int             slot;
      int             cause;
      int             hop;
      bit             gap;
      bit             last_tx;
      bit             sample_gap;
      logic     [3:0] clip;
      readout_t       item;
      slot  = slot_seen;
      hop   = slot / R;
      cause = expect_cause.exists(slot) ? expect_cause[slot] : GAP_NONE;
      gap   = (cause != GAP_NONE);
      slot_seen++;
      desc_count++;
      if (desc_data[DESC_HOP_LSB+:32] != hop)
        fail($sformatf("slot %0d: hop %0d", slot, desc_data[31:0]));
      if (desc_data[DESC_SAMPLE_LSB+:4] != (slot / NUM_TX) % 16)
        fail($sformatf("slot %0d: sample %0d", slot, desc_data[DESC_SAMPLE_LSB+:4]));
      if (desc_data[DESC_TX] != slot % NUM_TX) fail($sformatf("slot %0d: tx wrong", slot));
      if (desc_data[DESC_GAP] != gap || desc_data[DESC_CAUSE_LSB+:3] != cause)
        fail($sformatf(
             "slot %0d: gap %0b cause %0d, expected cause %0d",
             slot,
             desc_data[DESC_GAP],
             desc_data[DESC_CAUSE_LSB+:3],
             cause
             ));
      if (desc_data[DESC_FIRST] != (slot % R == 0) || desc_data[DESC_LAST] != (slot % R == R - 1))
        fail($sformatf("slot %0d: first or last flag wrong", slot));
      last_tx = (slot % NUM_TX == NUM_TX - 1);
      sample_gap = gap || (NUM_TX == 2 && slot_gap(slot - 1));
      if (last_tx && desc_data[DESC_SAMPLE_GAP] != sample_gap)
        fail($sformatf("slot %0d: sample gap flag %0b", slot, desc_data[DESC_SAMPLE_GAP]));
      if (!gap) begin
        if (!chirp_samples.exists(slot)) begin
          fail($sformatf("slot %0d: complete descriptor for a ramp never sent whole", slot));
        end else begin
          clip = '0;
          for (int n = 0; n < N; n++) begin
            for (int lane = 0; lane < 4; lane++) begin
              if (chirp_samples[slot][n][12*lane+:12] == 12'h7FF ||
                  chirp_samples[slot][n][12*lane+:12] == 12'h800)
                clip[lane] = 1'b1;
            end
          end
          if (desc_data[DESC_CLIP_LSB+:4] != clip)
            fail($sformatf(
                 "slot %0d: clip flags %b, expected %b", slot, desc_data[DESC_CLIP_LSB+:4], clip));
          if (desc_data[DESC_ALPHA_LSB+:4] != alpha_of_hop[hop])
            fail($sformatf(
                 "slot %0d: clutter shift %0d, expected %0d",
                 slot,
                 desc_data[DESC_ALPHA_LSB+:4],
                 alpha_of_hop[hop]
                 ));
          if (expect_admit.exists(slot) && cyc != expect_admit[slot] + 1)
            fail($sformatf(
                 "slot %0d: admitted at %0d, expected %0d", slot, cyc - 1, expect_admit[slot]));
          item.slot = slot;
          item.last_cycle = chirp_last_cycle[slot];
          readouts.push_back(item);
        end
      end
    end
  end

  // Read-out, bit-exact against the mean and window formulas
  int point = 0;
  int mean          [4];
  int readout_count;

  always @(posedge clk) begin
    if (rd_valid) begin
      int frame;
      int n;
      int slot;
      longint expect_re;
      longint expect_im;
      if (readouts.size() == 0) begin
        fail("read-out without an admitted chirp");
      end else begin
        slot  = readouts[0].slot;
        frame = point / N;
        n     = point % N;
        if (point == 0) begin
          for (int lane = 0; lane < 4; lane++) begin
            longint sum;
            sum = 0;
            for (int k = 0; k < N; k++) sum += $signed(chirp_samples[slot][k][12*lane+:12]);
            mean[lane] = rne(sum, LOG2_N);
          end
          if (check_delay && !skip_delay.exists(
                  slot
              ) && cyc - readouts[0].last_cycle != READOUT_DELAY)
            fail($sformatf(
                 "slot %0d: read-out started %0d cycles after the last sample",
                 slot,
                 cyc - readouts[0].last_cycle
                 ));
        end
        expect_re = rne(($signed(chirp_samples[slot][n][24*frame+:12]) - mean[2*frame]) *
                        window_table[n], 12);
        expect_im = rne(($signed(chirp_samples[slot][n][24*frame+12+:12]) - mean[2*frame+1]) *
                        window_table[n], 12);
        if ($signed(rd_data[15:0]) != expect_re || $signed(rd_data[31:16]) != expect_im)
          fail($sformatf(
               "slot %0d point %0d: got %0d %0d, expected %0d %0d",
               slot,
               point,
               $signed(
                   rd_data[15:0]
               ),
               $signed(
                   rd_data[31:16]
               ),
               expect_re,
               expect_im
               ));
        if (rd_first != (n == 0) || rd_frame != frame || rd_last != (point == 2 * N - 1))
          fail($sformatf("slot %0d point %0d: flags wrong", slot, point));
        point++;
        if (point == 2 * N) begin
          point = 0;
          readout_count++;
          void'(readouts.pop_front());
        end
      end
    end
  end

  // Hop events and loads. A hop end leaves the unit registered, one cycle
  // after the cycle that resolves the hop's last slot.
  always @(posedge clk) begin
    if (hop_end_valid != (hop_evt_valid && !hop_evt_start))
      fail("registered hop end differs from the hop event");
    if (hop_end_valid && (hop_end_hop != hop_evt_hop || hop_end_cfg != hop_evt_cfg))
      fail("registered hop end carries another hop or set than the hop event");
    if (hop_evt_valid) begin
      if (hop_evt_start) begin
        if (cyc != run_start_cycle + 1) fail("start event not in the cycle after run_start");
        if (hop_evt_hop != 0 || hop_evt_cfg != set_of_hop[0]) fail("start event hop or set wrong");
      end else begin
        bit complete;
        complete = 1'b0;
        for (int first = hop_evt_hop * R; first < (hop_evt_hop + 1) * R; first += NUM_TX) begin
          if (!slot_gap(first) && !(NUM_TX == 2 && slot_gap(first + 1))) complete = 1'b1;
        end
        if (!complete) gap_hops++;
        if (hop_evt_hop != next_hop_event)
          fail($sformatf("hop event for hop %0d, expected %0d", hop_evt_hop, next_hop_event));
        if (!set_of_hop.exists(hop_evt_hop) || hop_evt_cfg != set_of_hop[hop_evt_hop])
          fail($sformatf("hop %0d event carries the wrong per-hop set", hop_evt_hop));
        if (hop_end_complete != complete)
          fail($sformatf("hop %0d complete sample flag %0b", hop_evt_hop, hop_end_complete));
        if (expect_end.exists(hop_evt_hop) && expect_end[hop_evt_hop] + 1 != cyc)
          fail($sformatf(
               "hop %0d ended at %0d, expected %0d", hop_evt_hop, cyc - 1, expect_end[hop_evt_hop]
               ));
        $display("[%0d] hop %0d ended, complete sample %0b", cyc - 1, hop_evt_hop,
                 hop_end_complete);
        next_hop_event++;
      end
    end
    for (int i = 0; i < ING_ERR_W; i++) if (ingest_err[i]) err_count[i]++;
  end

  always @(posedge clk) cyc <= cyc + 1;

  initial begin
    #(2 * CYCLE_BUDGET);
    $error("cycle budget of %0d cycles used up", CYCLE_BUDGET);
    $display("FAIL tb_ingest: watchdog");
    $finish;
  end

  // Scenario control
  task automatic wait_cycle(input longint t);
    while (cyc < t) @(negedge clk);
  endtask

  task automatic start_run(input int reanchor = 3, input int spacing = SP,
                           input int tolerance = TOL);
    shadow_spacing  = spacing;
    shadow_tol      = tolerance;
    shadow_reanchor = reanchor;
    shadow_alpha    = 4;
    expect_cause.delete();
    skip_delay.delete();
    expect_end.delete();
    expect_admit.delete();
    chirp_samples.delete();
    chirp_last_cycle.delete();
    strobe_cycle.delete();
    set_of_hop.delete();
    alpha_of_hop.delete();
    load_cycle.delete();
    check_delay = 0;
    for (int i = 0; i < ING_ERR_W; i++) begin
      expect_err[i] = 0;
      err_count[i]  = 0;
    end
    desc_count = 0;
    slot_seen = 0;
    next_hop_event = 0;
    readout_count = 0;
    @(negedge clk);
    while (busy || start_due.size() > 0) @(negedge clk);
    start_cycles.delete();
    for (int i = 0; i < ING_ERR_W; i++) err_cycles[i].delete();
    admitted_tags.delete();
    releases.delete();
    load_set(1'b1);
    run_start <= 1'b1;
    run_start_cycle = cyc;
    @(negedge clk);
    run_start <= 1'b0;
    run       <= 1'b1;
  endtask

  task automatic stop_run(input string name, input int slots);
    @(negedge clk);
    run <= 1'b0;
    @(negedge clk);
    while (busy || start_due.size() > 0) @(negedge clk);
    repeat (20) @(negedge clk);
    if (anchored) fail("still anchored after the stop");
    if (desc_count != slots) fail($sformatf("%0d descriptors, expected %0d", desc_count, slots));
    if (readouts.size() != 0 || point != 0) fail("read-outs left over after the stop");
    for (int i = 0; i < ING_ERR_W; i++) begin
      if (err_count[i] != expect_err[i])
        fail($sformatf(
             "error class %0d counted %0d times, expected %0d", i, err_count[i], expect_err[i]));
    end
    $display("[%0d] %s done: %0d descriptors, %0d read-outs, %0d failures so far", cyc, name,
             desc_count, readout_count, failures);
  endtask

  // Let count held returns go, one a cycle, and give the cycle of the first
  task automatic grant_returns(input int count, output longint first);
    int seen;
    seen = done_cycles.size();
    done_grant = count;
    while (done_cycles.size() < seen + count) @(negedge clk);
    first = done_cycles[seen];
  endtask

  // Nominal hops with jitter, clipped lanes, a held hop-power bank and bit-exact read-out
  task automatic scenario_nominal();
    longint t0;
    longint t       [int];
    longint hp_fall;
    longint cv_fall;
    int     slots;
    $display("[%0d] nominal: %0d slots", cyc, 2 * R + 4);
    start_run();
    t0 = cyc + 40;
    slots = 2 * R + 4;
    for (int k = 0; k < slots; k++) begin
      int jitter;
      jitter = (k == 0) ? 0 : $signed($urandom_range(0, 2 * TOL - 8)) - (TOL - 4);
      t[k]   = (k == 0) ? t0 : t[k-1] + SP + jitter;
      schedule(t[k], k % NUM_TX, N, k, 200 * (k % 5) - 400,
               (k == 3) ? 2 : (k == 6) ? 1 : (k == 9) ? 0 : -1);
    end
    expect_err[ERR_CLIP] = 3;
    check_delay = 1;
    for (int h = 0; h < 2; h++) expect_end[h] = t[(h+1)*R-1] + N;

    // Hold the hop-power bank of hop 1 past its first chirp
    skip_delay[R] = 1;
    skip_delay[R+1] = 1;
    hp_fall = t[R] + N + 150;
    expect_admit[R] = hp_fall;
    wait_cycle(t[R] - 100);
    hp_bank_busy <= 2'b10;
    wait_cycle(hp_fall);
    hp_bank_busy <= 2'b00;

    // Hold the channel vectors of hop 1 from before its last chirp, which
    // keeps its time, past the first chirp of hop 2
    skip_delay[2*R] = 1;
    skip_delay[2*R+1] = 1;
    cv_fall = t[2*R] + N + 150;
    expect_admit[2*R] = cv_fall;
    wait_cycle(t[2*R-1] - 100);
    cv_hold     <= 1'b1;
    cv_hold_hop <= 3'd1;
    wait_cycle(cv_fall);
    cv_hold <= 1'b0;

    wait_cycle(t[slots-1] + N + 40);
    for (int h = 1; h < 3; h++) begin
      if (!load_cycle.exists(h)) fail($sformatf("no load for hop %0d", h));
      else if (load_cycle[h] != t[h*R-1] + SP - TOL)
        fail($sformatf(
             "load for hop %0d at %0d, expected %0d", h, load_cycle[h], t[h*R-1] + SP - TOL));
    end
    if (next_hop_event != 2) fail($sformatf("%0d hop events, expected 2", next_hop_event));
    if (hop_number != 2) fail($sformatf("hop number %0d, expected 2", hop_number));
    stop_run("nominal", slots);
  endtask

  // Missing, early, wrong-TX and cut-short strobes and a front end that stops
  task automatic scenario_faults();
    longint t0;
    int     slots;
    $display("[%0d] faults", cyc);
    start_run();
    t0 = cyc + 40;
    slots = R + 4;
    for (int k = 0; k < slots; k++) begin
      longint tk;
      tk = t0 + k * SP;
      case (k)
        3, R - 1: ;
        5: schedule(tk - TOL - 10, k % NUM_TX, N, -1);
        7: schedule(tk, (NUM_TX == 2) ? ~(k % 2) : 1'b1, N, -1);
        9: begin
          schedule(tk, k % NUM_TX, N, -1);
          schedule(tk + 100, 1'b0, 0, -1);
        end
        11: schedule(tk, k % NUM_TX, 100, -1);
        12: ;
        14: begin
          schedule(tk, k % NUM_TX, N, k);
          schedule(tk + N, 1'b0, 0, -1);
        end
        default: schedule(tk, k % NUM_TX, N, k);
      endcase
    end
    expect_cause[3] = GAP_MISSING;
    expect_cause[5] = GAP_MISSING;
    expect_cause[7] = GAP_WRONG_TX;
    expect_cause[9] = GAP_CUT_SHORT;
    expect_cause[11] = GAP_CUT_SHORT;
    expect_cause[12] = GAP_MISSING;
    expect_cause[R-1] = GAP_MISSING;
    expect_end[0] = t0 + (R - 1) * SP + TOL + 1;
    expect_err[ERR_MISSING] = 4;
    expect_err[ERR_EARLY] = 3;
    expect_err[ERR_WRONG_TX] = 1;
    expect_err[ERR_CUT_SHORT] = 2;
    expect_err[ERR_STRAY] = 2 * N;
    expect_err[ERR_PAIR_GAP] = (NUM_TX == 2) ? 7 : 0;
    check_delay = 1;
    wait_cycle(t0 + (slots - 1) * SP + N + 40);
    if (next_hop_event != 1) fail($sformatf("%0d hop events, expected 1", next_hop_event));
    stop_run("faults", slots);
  endtask

  // A hop of gaps only, its first ramp cut short by the window close of the next
  task automatic scenario_gap_hop();
    longint t0;
    int     slots;
    int     empty_before;
    $display("[%0d] hop without a complete sample", cyc);
    start_run();
    t0 = cyc + 40;
    slots = R + 4;
    empty_before = gap_hops;
    schedule(t0, 1'b0, 100, -1);
    schedule_slots(t0 + R * SP, R, slots - R);
    expect_cause[0] = GAP_CUT_SHORT;
    for (int k = 1; k < R; k++) expect_cause[k] = GAP_MISSING;
    expect_end[0] = t0 + (R - 1) * SP + TOL + 1;
    expect_err[ERR_MISSING] = R - 1;
    expect_err[ERR_CUT_SHORT] = 1;
    check_delay = 1;
    wait_cycle(t0 + (slots - 1) * SP + N + 40);
    if (gap_hops != empty_before + 1)
      fail($sformatf("%0d hops without a complete sample, expected 1", gap_hops - empty_before));
    stop_run("hop without a complete sample", slots);
  endtask

  // Chirps wait for their channel-vector group until both banks are taken
  task automatic scenario_overrun();
    longint t0;
    int     slots;
    $display("[%0d] overrun", cyc);
    start_run();
    t0 = cyc + 40;
    slots = 10;
    schedule_slots(t0, 0, slots);
    if (NUM_TX == 2) begin
      expect_cause[5] = GAP_OVERRUN;
      expect_err[ERR_OVERRUN] = 1;
      expect_err[ERR_PAIR_GAP] = 1;
    end else begin
      expect_cause[4] = GAP_OVERRUN;
      expect_cause[5] = GAP_OVERRUN;
      expect_err[ERR_OVERRUN] = 2;
    end
    expect_err[ERR_STRAY] = expect_err[ERR_OVERRUN] * N;
    wait_cycle(t0 + 3 * SP / 2);
    release_hold = 1;
    wait_cycle(t0 + 9 * SP / 2);
    release_hold = 0;
    wait_cycle(t0 + (slots - 1) * SP + N + 40);
    stop_run("overrun", slots);
  endtask

  // The front end restarts its sequence half a spacing off the timeline
  task automatic scenario_reanchor();
    longint t0;
    longint u3;
    int     slots;
    int     first;
    $display("[%0d] re-anchor", cyc);
    start_run(3);
    t0 = cyc + 40;
    schedule_slots(t0, 0, 6);
    first = (NUM_TX == 2) ? 10 : 9;
    u3 = t0 + 8 * SP + SP / 2;
    schedule(u3 - 2 * SP, 1'b0, N, -1);
    schedule(u3 - SP, (NUM_TX == 2), N, -1);
    schedule_slots(u3, first, 4);
    slots = first + 4;
    expect_cause[6] = GAP_MISSING;
    expect_cause[7] = GAP_MISSING;
    expect_cause[8] = GAP_MISSING;
    if (NUM_TX == 2) expect_cause[9] = GAP_REANCHOR;
    expect_err[ERR_MISSING] = 3;
    expect_err[ERR_EARLY] = 3;
    expect_err[ERR_REANCHOR] = 1;
    expect_err[ERR_STRAY] = 2 * N;
    check_delay = 1;
    wait_cycle(u3 + 3 * SP + N + 40);
    stop_run("re-anchor", slots);
  endtask

  // An accepted strobe cuts a partial ramp short and reuses its bank at once
  task automatic scenario_cut_reuse();
    longint t0;
    int     partial;
    int     slots;
    $display("[%0d] cut and reuse", cyc);
    start_run();
    t0 = cyc + 40;
    partial = (NUM_TX == 2) ? 3 : 2;
    slots = 10;
    for (int k = 0; k < slots; k++) schedule(t0 + k * SP, k % NUM_TX, (k == partial) ? 100 : N, k);
    expect_cause[partial] = GAP_CUT_SHORT;
    expect_err[ERR_CUT_SHORT] = 1;
    expect_err[ERR_PAIR_GAP] = (NUM_TX == 2) ? 1 : 0;
    release_hold = 1;
    wait_cycle(t0 + (partial + 1) * SP + 10);
    release_hold = 0;
    wait_cycle(t0 + (slots - 1) * SP + N + 40);
    stop_run("cut and reuse", slots);
  endtask

  // Run stopped in the middle of a ramp
  task automatic scenario_stop();
    longint t0;
    $display("[%0d] stop mid-ramp", cyc);
    start_run();
    t0 = cyc + 40;
    for (int k = 0; k < 4; k++) schedule(t0 + k * SP, k % NUM_TX, N, (k < 3) ? k : -1);
    check_delay = 1;
    wait_cycle(t0 + 3 * SP + 100);
    if (!anchored) fail("not anchored during the run");
    stop_run("stop mid-ramp", 3);
  endtask

  // Two stray strobes one cycle inside or outside an edge of the agreement window
  // The spacing is above the minimum of both builds, so the set is legal. The
  // first stray strobe lies half a spacing off the timeline to keep both strobes
  // out of every window.
  task automatic scenario_stray_edge(input int distance);
    longint t0;
    longint stray_time;
    longint anchor_time;
    bit     agree;
    bit     anchor_tx;
    int     anchor_slot;
    int     first;
    int     slots;
    int     pair_gaps;
    agree = (distance >= LEGAL_SPACING - TOL) && (distance <= LEGAL_SPACING + TOL);
    $display("[%0d] stray strobes %0d cycles apart, %0s the agreement window", cyc, distance,
             agree ? "inside" : "outside");
    start_run(2, LEGAL_SPACING);
    t0 = cyc + 40;

    // Schedule six slots on the timeline, then the stray strobes
    schedule_slots(t0, 0, 6, LEGAL_SPACING);
    stray_time = t0 + 6 * LEGAL_SPACING + LEGAL_SPACING / 2;
    schedule(stray_time, 1'b0, N, -1);
    anchor_time = stray_time + distance;
    anchor_slot = 8;
    anchor_tx   = (NUM_TX == 2);
    if (!agree) begin
      schedule(anchor_time, (NUM_TX == 2), N, -1);
      anchor_time += LEGAL_SPACING;
      anchor_slot = 9;
      anchor_tx   = 1'b0;
    end

    // Schedule the re-anchoring strobe and three more at the spacing
    first = (anchor_slot % NUM_TX == anchor_tx) ? anchor_slot : anchor_slot + 1;
    schedule_slots(anchor_time, first, 4, LEGAL_SPACING);
    slots = first + 4;

    // Expect missing slots up to the re-anchor and one re-anchor gap if the TX differs
    for (int k = 6; k < anchor_slot; k++) expect_cause[k] = GAP_MISSING;
    if (first != anchor_slot) expect_cause[anchor_slot] = GAP_REANCHOR;
    pair_gaps = 0;
    if (NUM_TX == 2) begin
      for (int k = 1; k < slots; k += 2) if (slot_gap(k - 1) != slot_gap(k)) pair_gaps++;
    end
    expect_err[ERR_MISSING] = anchor_slot - 6;
    expect_err[ERR_EARLY] = agree ? 2 : 3;
    expect_err[ERR_REANCHOR] = 1;
    expect_err[ERR_STRAY] = agree ? N : 2 * N;
    expect_err[ERR_PAIR_GAP] = pair_gaps;
    check_delay = 1;
    wait_cycle(anchor_time + 3 * LEGAL_SPACING + N + 40);
    stop_run($sformatf("stray strobes %0d apart", distance), slots);
  endtask

  // After a missing slot the front end restarts its TX sequence on the ramp
  // grid, so each strobe lands in a window with the other TX index
  task automatic scenario_tx_restart();
    longint t0;
    int     slots;
    $display("[%0d] TX sequence restarted on the ramp grid", cyc);
    start_run(3);
    t0 = cyc + 40;
    schedule_slots(t0, 0, 6);

    // Slot 6 gets no ramp, slots 7 to 9 get TX 0, 1 and 0
    schedule(t0 + 7 * SP, 1'b0, N, -1);
    schedule(t0 + 8 * SP, 1'b1, N, -1);
    schedule_slots(t0 + 9 * SP, 10, 4);
    slots = 14;

    // Expect the third strobe of the new sequence to re-anchor into slot 10
    expect_cause[6] = GAP_MISSING;
    expect_cause[7] = GAP_WRONG_TX;
    expect_cause[8] = GAP_WRONG_TX;
    expect_cause[9] = GAP_WRONG_TX;
    expect_err[ERR_MISSING] = 1;
    expect_err[ERR_WRONG_TX] = 3;
    expect_err[ERR_REANCHOR] = 1;
    expect_err[ERR_STRAY] = 2 * N;
    check_delay = 1;
    wait_cycle(t0 + 12 * SP + N + 40);
    if (err_cycles[ERR_REANCHOR].size() != 1 || err_cycles[ERR_REANCHOR][0] != t0 + 9 * SP + 1)
      fail("re-anchoring not on the third strobe of the new sequence");
    stop_run("TX restart", slots);
  endtask

  // The restarted sequence re-anchors on the last slot of hop 0, so hop 1's
  // first slot takes the strobe and its set loads in that cycle
  task automatic scenario_tx_restart_hop();
    longint t0;
    $display("[%0d] TX sequence restarted on the grid at the end of a hop", cyc);
    start_run(3);
    t0 = cyc + 40;
    schedule_slots(t0, 0, R - 3);
    schedule(t0 + (R - 3) * SP, 1'b0, N, -1);
    schedule(t0 + (R - 2) * SP, 1'b1, N, -1);
    schedule_slots(t0 + (R - 1) * SP, R, 4);
    for (int k = R - 3; k < R; k++) expect_cause[k] = GAP_WRONG_TX;
    expect_end[0] = t0 + (R - 1) * SP;
    expect_err[ERR_WRONG_TX] = 3;
    expect_err[ERR_REANCHOR] = 1;
    expect_err[ERR_STRAY] = 2 * N;
    expect_err[ERR_PAIR_GAP] = 1;
    check_delay = 1;
    wait_cycle(t0 + (R + 2) * SP + N + 40);
    if (!load_cycle.exists(1) || load_cycle[1] != t0 + (R - 1) * SP)
      fail("hop 1's set not loaded in the re-anchoring cycle");
    if (next_hop_event != 1) fail($sformatf("%0d hop events, expected 1", next_hop_event));
    stop_run("TX restart at a hop end", R + 4);
  endtask

  // A wrong-TX strobe at the window's far edge starts a run that the next
  // stray strobe extends to REANCHOR
  task automatic scenario_wrong_tx_run();
    longint t0;
    longint wrong_time;
    longint stray_time;
    $display("[%0d] wrong-TX strobe starting a run", cyc);
    start_run(2);
    t0 = cyc + 40;
    schedule_slots(t0, 0, 6);
    wrong_time = t0 + 6 * SP + TOL;
    stray_time = wrong_time + SP + TOL;
    schedule(wrong_time, 1'b1, N, -1);
    schedule_slots(stray_time, 8, 4);
    expect_cause[6] = GAP_WRONG_TX;
    expect_cause[7] = GAP_MISSING;
    expect_err[ERR_MISSING] = 1;
    expect_err[ERR_EARLY] = 1;
    expect_err[ERR_WRONG_TX] = 1;
    expect_err[ERR_REANCHOR] = 1;
    expect_err[ERR_STRAY] = N;
    check_delay = 1;
    wait_cycle(stray_time + 3 * SP + N + 40);
    stop_run("wrong-TX run", 12);
  endtask

  // The largest spacing with a tolerance of 2: the window of slot 1 closes
  // past 2^20 cycles after its base
  task automatic scenario_long_spacing();
    longint anchor_time;
    longint late_time;
    $display("[%0d] spacing 0xFFFFF, tolerance 2", cyc);
    start_run(3, 20'hFFFFF, 2);
    anchor_time = cyc + 40;
    late_time   = anchor_time + 20'hFFFFF + 2 + 1 + 3;
    schedule(anchor_time, 1'b0, N, 0);
    schedule(late_time, (NUM_TX == 2), 0, -1);
    expect_cause[1] = GAP_MISSING;
    expect_err[ERR_MISSING] = 1;
    expect_err[ERR_EARLY] = 1;
    expect_err[ERR_PAIR_GAP] = (NUM_TX == 2) ? 1 : 0;
    wait_cycle(late_time + 20);
    if (err_cycles[ERR_MISSING].size() != 1 || err_cycles[ERR_MISSING][0] != anchor_time + 'h100003)
      fail($sformatf("MISSING of slot 1 not set in cycle %0d", anchor_time + 'h100003));
    if (err_cycles[ERR_EARLY].size() != 1 || err_cycles[ERR_EARLY][0] != late_time + 1)
      fail("late strobe not EARLY");
    stop_run("long spacing", 2);
  endtask

  // Five samples wait for the beamformer, so the next window is held until
  // the first of them starts, then opens and closes at once
  task automatic scenario_sample_hold();
    longint t0;
    longint release_time;
    int     held;
    $display("[%0d] beamformer sample limit", cyc);
    start_run(3);
    t0 = cyc + 40;
    held = 5 * NUM_TX;
    start_hold = 1;
    schedule_slots(t0, 0, held);

    // Send the held slot's ramp anyway, then resume half a spacing after the release
    schedule(t0 + held * SP, held % NUM_TX, N, -1);
    schedule_slots(t0 + (held + 1) * SP, held + 1, 4);
    expect_cause[held] = GAP_MISSING;
    expect_err[ERR_MISSING] = 1;
    expect_err[ERR_EARLY] = 1;
    expect_err[ERR_STRAY] = N;
    expect_err[ERR_PAIR_GAP] = (NUM_TX == 2) ? 1 : 0;
    check_delay = 1;
    release_time = t0 + held * SP + SP / 2;
    wait_cycle(release_time);
    start_hold = 0;
    wait_cycle(t0 + (held + 4) * SP + N + 40);
    if (start_cycles.size() == 0 || err_cycles[ERR_MISSING].size() != 1 ||
        err_cycles[ERR_MISSING][0] != start_cycles[0] + 3)
      fail("held window did not close in the cycle after the first sample start");
    stop_run("sample limit", held + 5);
  endtask

  // The clutter filter returns nothing until eight descriptors are held, so
  // two chirps wait for room and the gaps behind them fill the queue up to
  // its limit, then the returns go one or two at a time and at last all
  task automatic scenario_desc_room();
    localparam int RESUME = 24;
    longint t0;
    longint done_at;
    longint lift;
    longint expect_missing[$];
    int     waiting;
    int     first_missing;
    $display("[%0d] clutter filter full", cyc);

    // Wait for the returns of the last run, which the hold would keep
    while (done_due.size() > 0) @(negedge clk);
    start_run();
    t0 = cyc + 40;
    done_hold = 1;

    // Schedule two gaps among the first eight slots, two chirps that wait
    // for room, then nothing until the resumed chirps
    schedule_slots(t0, 0, 4);
    schedule_slots(t0 + 6 * SP, 6, 4);
    schedule_slots(t0 + RESUME * SP, RESUME, 4);
    expect_cause[4] = GAP_MISSING;
    expect_cause[5] = GAP_MISSING;
    for (int k = 10; k < RESUME; k++) expect_cause[k] = GAP_MISSING;
    expect_err[ERR_MISSING] = RESUME - 8;
    skip_delay[8] = 1;
    skip_delay[9] = 1;
    check_delay = 1;

    // Expect the windows held once the waiting slots reach the queue limit,
    // eight slots in the large build and five samples in the small build
    waiting = (NUM_TX == 2) ? 8 : 5;
    wait_cycle(t0 + (8 + waiting + 2) * SP);
    if (desc_count != CLUTTER_ROOM)
      fail($sformatf("%0d descriptors with no return, expected %0d", desc_count, CLUTTER_ROOM));
    if (err_count[ERR_MISSING] != waiting)
      fail($sformatf("%0d MISSING gaps before the windows were held, expected %0d",
                     err_count[ERR_MISSING], waiting));
    $display("[%0d] %0d descriptors held, %0d slots waiting", cyc, desc_count, waiting);

    // Let one return go for each waiting chirp, a read-out apart, then two in
    // consecutive cycles for two gaps. Each issue lets one more window open
    // in the cycle after the slot or its sample leaves the count, and it
    // closes in the next cycle.
    room_watch = 1;
    lift = (NUM_TX == 2) ? 2 : 3 + START_DELAY;
    first_missing = err_cycles[ERR_MISSING].size();
    for (int chirp = 0; chirp < 2; chirp++) begin
      grant_returns(1, done_at);
      expect_missing.push_back(done_at + lift + 2);
      wait_cycle(done_at + 2 * N + 64);
    end
    grant_returns(2, done_at);
    expect_missing.push_back(done_at + lift + 2);
    expect_missing.push_back(done_at + lift + 5);
    wait_cycle(done_at + 2 * N + 64);
    room_watch = 0;
    if (err_cycles[ERR_MISSING].size() - first_missing != expect_missing.size()) begin
      fail($sformatf("%0d MISSING gaps after four returns, expected %0d",
                     err_cycles[ERR_MISSING].size() - first_missing, expect_missing.size()));
    end else begin
      foreach (expect_missing[i])
        if (err_cycles[ERR_MISSING][first_missing+i] != expect_missing[i])
          fail($sformatf("MISSING %0d after the returns at %0d, expected %0d", i,
                         err_cycles[ERR_MISSING][first_missing+i], expect_missing[i]));
    end
    $display("[%0d] four returns issued %0d descriptors", cyc, desc_count - CLUTTER_ROOM);

    // Let every return go and take the resumed chirps
    done_hold  = 0;
    done_grant = 0;
    wait_cycle(t0 + (RESUME + 3) * SP + N + 40);
    stop_run("clutter filter full", RESUME + 4);
  endtask

  // Stop the run while two chirps wait for room, then let the returns go
  task automatic scenario_desc_room_stop();
    longint t0;
    int     seen;
    $display("[%0d] stop while the clutter filter is full", cyc);

    // Wait for the returns of the last run, which the hold would keep
    while (done_due.size() > 0) @(negedge clk);
    start_run();
    t0 = cyc + 40;
    done_hold = 1;
    schedule_slots(t0, 0, 10);
    skip_delay[8] = 1;
    skip_delay[9] = 1;
    check_delay = 1;
    wait_cycle(t0 + 9 * SP + N + 40);
    run <= 1'b0;

    // Expect busy to stay high with nothing issued while the returns are held
    repeat (4 * N) begin
      @(negedge clk);
      if (!busy) begin
        fail("busy fell while two chirps wait for room");
        break;
      end
    end
    if (desc_count != CLUTTER_ROOM)
      fail($sformatf("%0d descriptors with no return, expected %0d", desc_count, CLUTTER_ROOM));

    // Expect the first waiting chirp admitted in the cycle after the first return
    seen = done_cycles.size();
    done_hold = 0;
    while (done_cycles.size() == seen) @(negedge clk);
    expect_admit[8] = done_cycles[seen] + 1;
    stop_run("stop while full", 10);
  endtask

  initial begin
    $display("tb_ingest: NUM_TX %0d, N %0d, spacing %0d, tolerance %0d", NUM_TX, N, SP, TOL);
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    repeat (5) @(negedge clk);
    scenario_nominal();
    scenario_faults();
    scenario_gap_hop();
    scenario_overrun();
    scenario_reanchor();
    scenario_cut_reuse();
    scenario_stop();
    scenario_stray_edge(LEGAL_SPACING - TOL - 1);
    scenario_stray_edge(LEGAL_SPACING - TOL);
    scenario_stray_edge(LEGAL_SPACING + TOL);
    scenario_stray_edge(LEGAL_SPACING + TOL + 1);
    if (NUM_TX == 2) begin
      scenario_tx_restart();
      scenario_tx_restart_hop();
    end
    scenario_wrong_tx_run();
    scenario_sample_hold();
    scenario_desc_room();
    scenario_desc_room_stop();
    scenario_long_spacing();
    if (failures == 0) begin
      $display("PASS tb_ingest (%0d cycles)", cyc);
    end else begin
      $error("%0d checks failed", failures);
      $display("FAIL tb_ingest: %0d checks failed", failures);
    end
    $finish;
  end

endmodule
