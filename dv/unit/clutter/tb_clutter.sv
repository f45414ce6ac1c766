// Clutter filter unit testbench

`timescale 1ns / 1ps

module tb_clutter #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
);

  localparam N = SAMPLES_PER_RAMP;
  localparam B = N / 2;
  localparam C = 4 * NUM_TX;
  localparam R = 16 * NUM_TX;
  localparam BIN_W = $clog2(N) - 1;
  localparam CV_AW = $clog2(2 * NUM_TX * N);
  localparam int CYCLE_BUDGET = 400000;
  localparam int MAX_OUTSTANDING = 6;
  localparam int MAX_ADMITTED = 3;

  // Descriptor fields
  localparam DESC_SAMPLE_LSB = 32;
  localparam DESC_TX = 36;
  localparam DESC_GAP = 37;
  localparam DESC_CAUSE_LSB = 38;
  localparam DESC_CLIP_LSB = 41;
  localparam DESC_ALPHA_LSB = 45;
  localparam DESC_FIRST = 49;
  localparam DESC_LAST = 50;
  localparam DESC_SAMPLE_GAP = 51;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run_start = 1'b0;
  logic desc_valid = 1'b0;
  logic [51:0] desc_data = '0;
  logic prof_valid = 1'b0;
  logic [47:0] prof_data = '0;
  logic [BIN_W-1:0] prof_bin = '0;
  logic prof_lane = 1'b0;
  logic prof_frame = 1'b0;
  logic prof_first = 1'b0;
  logic prof_last = 1'b0;
  logic chirp_done_valid;
  logic [51:0] chirp_done_desc;
  logic bf_cv_rd_en = 1'b0;
  logic [CV_AW-1:0] bf_cv_rd_addr = '0;
  logic trk_cv_rd_en = 1'b0;
  logic [CV_AW-1:0] trk_cv_rd_addr = '0;
  logic [47:0] cv_rd_data;
  logic hp_rd_en = 1'b0;
  logic hp_rd_bank = 1'b0;
  logic [BIN_W-1:0] hp_rd_addr = '0;
  logic [55:0] hp_rd_data;
  logic hp_done_valid;
  logic [31:0] hp_done_hop;
  logic hp_done_last_gap;
  logic obs_cv_valid;
  logic [CV_AW-1:0] obs_cv_addr;
  logic [47:0] obs_cv_data;
  logic obs_hp_valid;
  logic obs_hp_bank;
  logic [BIN_W-1:0] obs_hp_addr;
  logic [55:0] obs_hp_data;
  logic busy;

  brk_clutter #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .run_start       (run_start),
      .desc_valid      (desc_valid),
      .desc_data       (desc_data),
      .prof_valid      (prof_valid),
      .prof_data       (prof_data),
      .prof_bin        (prof_bin),
      .prof_lane       (prof_lane),
      .prof_frame      (prof_frame),
      .prof_first      (prof_first),
      .prof_last       (prof_last),
      .chirp_done_valid(chirp_done_valid),
      .chirp_done_desc (chirp_done_desc),
      .bf_cv_rd_en     (bf_cv_rd_en),
      .bf_cv_rd_addr   (bf_cv_rd_addr),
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
      .busy            (busy)
  );

  // Observation points of the bound checker
  assign obs_cv_valid = dut.u_checker.obs_cv_valid;
  assign obs_cv_addr  = dut.u_checker.obs_cv_addr;
  assign obs_cv_data  = dut.u_checker.obs_cv_data;
  assign obs_hp_valid = dut.u_checker.obs_hp_valid;
  assign obs_hp_bank  = dut.u_checker.obs_hp_bank;
  assign obs_hp_addr  = dut.u_checker.obs_hp_addr;
  assign obs_hp_data  = dut.u_checker.obs_hp_data;

  always #1 clk = ~clk;

  // Cycle count and watchdog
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

  // Reference model, written from the clutter filter section of the specification
  longint bg_re[C][B];
  longint bg_im[C][B];
  longint cv_re[C][B];
  longint cv_im[C][B];
  longint hp_model[2][B];
  bit seeded[2];
  bit hop_seen;
  int model_hop;
  longint hop_power[int][B];

  function automatic longint sext24(input logic [23:0] value);
    return longint'($signed(value));
  endfunction

  function automatic longint sat24(input longint value);
    if (value > 64'sd8388607) return 64'sd8388607;
    if (value < -64'sd8388608) return -64'sd8388608;
    return value;
  endfunction

  // Expected output streams
  typedef struct packed {
    logic last;
    logic [CV_AW-1:0] addr;
    logic [47:0] data;
  } cv_write_t;
  typedef struct packed {
    logic bank;
    logic [BIN_W-1:0] addr;
    logic [55:0] data;
  } hp_write_t;
  typedef struct packed {
    logic [31:0] hop;
    logic last_gap;
  } hp_done_t;

  cv_write_t cv_expect[$];
  hp_write_t hp_expect[$];
  logic [51:0] done_expect[$];
  hp_done_t hp_done_expect[$];
  int latency_seen = -1;
  int last_cv_cycle = 0;
  int chirp_end_cycle[$];
  int cv_writes = 0;
  int hp_writes = 0;
  int chirps_done = 0;
  int hops_checked = 0;
  int saturated = 0;

  // Model of one complete chirp, filled as its points are driven
  task automatic model_chirp_start(input int tx, input int hop, output bit seed, output bit fresh);
    seed = !seeded[tx];
    seeded[tx] = 1'b1;
    fresh = !hop_seen || (hop != model_hop);
    hop_seen = 1'b1;
    model_hop = hop;
  endtask

  longint lane_power_a;

  task automatic model_point(input int tx, input int shift, input bit seed, input bit fresh,
                             input int hop, input int frame, input int lane, input int bin,
                             input logic [47:0] x);
    int channel;
    longint xr, xi, yr, yi, gr, gi, power, sum;
    channel = 4 * tx + 2 * frame + lane;
    xr = sext24(x[23:0]);
    xi = sext24(x[47:24]);
    if (seed) begin
      yr = 0;
      yi = 0;
      bg_re[channel][bin] = xr * 1024;
      bg_im[channel][bin] = xi * 1024;
    end else begin
      gr = bg_re[channel][bin];
      gi = bg_im[channel][bin];
      yr = sat24(xr - (gr >>> 10));
      yi = sat24(xi - (gi >>> 10));
      if (yr != xr - (gr >>> 10) || yi != xi - (gi >>> 10)) saturated++;
      bg_re[channel][bin] = gr + ((xr * 1024 - gr) >>> shift);
      bg_im[channel][bin] = gi + ((xi * 1024 - gi) >>> shift);
    end
    cv_re[channel][bin] = yr;
    cv_im[channel][bin] = yi;
    cv_expect.push_back('{last: frame == 1 && bin == B - 1 && lane == 1,
                        addr: CV_AW'(channel * B + bin), data: {yi[23:0], yr[23:0]}});
    power = yr * yr + yi * yi;
    if (lane == 0) begin
      lane_power_a = power;
    end else begin
      sum = (fresh && frame == 0) ? 0 : hp_model[hop%2][bin];
      sum += lane_power_a + power;
      hp_model[hop%2][bin] = sum;
      hop_power[hop][bin]  = sum;
      hp_expect.push_back('{bank: hop[0], addr: BIN_W'(bin), data: 56'(sum)});
    end
  endtask

  // Slot list of the scenario
  typedef struct {
    logic [51:0] desc;
    bit gap;
    int style;
  } slot_t;

  slot_t slots[$];
  int run_slots_end[$];

  function automatic logic [51:0] make_desc(input int hop, input int sample, input int tx,
                                            input bit gap, input int shift, input bit first,
                                            input bit last, input bit sample_gap);
    logic [51:0] desc;
    desc = '0;
    desc[31:0] = hop;
    desc[DESC_SAMPLE_LSB+:4] = sample[3:0];
    desc[DESC_TX] = tx[0];
    desc[DESC_GAP] = gap;
    desc[DESC_CAUSE_LSB+:3] = gap ? 3'd1 : 3'd0;
    desc[DESC_CLIP_LSB+:4] = gap ? 4'd0 : 4'($urandom_range(0, 15));
    desc[DESC_ALPHA_LSB+:4] = shift[3:0];
    desc[DESC_FIRST] = first;
    desc[DESC_LAST] = last;
    desc[DESC_SAMPLE_GAP] = sample_gap;
    return desc;
  endfunction

  // Build the slots of a run of some hops; gap_rate in percent. A run with a
  // stop slot ends after that slot, a complete chirp, as a run stopped there.
  task automatic add_run(input int hops, input int gap_rate, input int forced_gap_slot,
                         input bit every_tx_first = 1'b0, input int stop_slot = -1);
    bit gap_of[$];
    int total;
    total = hops * R;
    for (int k = 0; k < total; k++) gap_of.push_back($urandom_range(0, 99) < gap_rate);
    if (forced_gap_slot >= 0) gap_of[forced_gap_slot] = 1'b1;
    // Keep slot 0 complete so that the seed is exercised at once
    gap_of[0] = 1'b0;
    // Or one complete chirp of every TX, so that every background word is seeded again
    if (every_tx_first) for (int k = 0; k < NUM_TX; k++) gap_of[k] = 1'b0;
    if (stop_slot >= 0) begin
      gap_of[stop_slot] = 1'b0;
      total = stop_slot + 1;
    end
    for (int k = 0; k < total; k++) begin
      slot_t slot;
      int hop, sample, tx, shift;
      bit sample_gap;
      hop = k / R;
      sample = (k / NUM_TX) % 16;
      tx = k % NUM_TX;
      shift = $urandom_range(4, 10);
      sample_gap = 1'b0;
      if (tx == NUM_TX - 1) begin
        for (int t = 0; t < NUM_TX; t++) sample_gap |= gap_of[k-t];
      end
      slot.gap = gap_of[k];
      slot.style = $urandom_range(0, 3);
      slot.desc =
          make_desc(hop, sample, tx, gap_of[k], shift, (k % R) == 0, (k % R) == R - 1, sample_gap);
      slots.push_back(slot);
    end
    run_slots_end.push_back(slots.size());
  endtask

  function automatic logic [23:0] draw_part(input int style);
    case (style)
      0: return 24'($urandom());
      1: return 24'($signed(12'($urandom())));
      2: return 24'(($urandom_range(0, 1) != 0) ? 24'h7fffff : 24'h800000);
      default: return 24'($signed(20'($urandom())));
    endcase
  endfunction

  // Descriptor and data drivers
  bit bank_reading[2];
  int gaps_behind = 0;
  int complete_dones = 0;
  int desc_sent = 0;
  int chirps_admitted = 0;
  int chirps_started = 0;
  int admitted_slot[$];
  bit gap_sweep = 1'b0;
  int sweep_boundaries[2] = '{0, 0};
  int boundary_hits[2][2] = '{'{0, 0}, '{0, 0}};
  bit chirp_seen = 1'b0;
  bit last_chirp_bank;
  int last_point_cycle;

  task automatic send_descriptors(input int first_slot, input int end_slot);
    for (int k = first_slot; k < end_slot; k++) begin
      while ((desc_sent - chirps_done) >= MAX_OUTSTANDING ||
             (!slots[k].gap && (chirps_admitted - chirps_started) >= MAX_ADMITTED) ||
             (!slots[k].gap && bank_reading[slots[k].desc[0]]))
      @(negedge clk);
      // Send the sweep's descriptors at once, so that its chirps keep the gaps chosen
      if (!gap_sweep)
        repeat ($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 200)) @(negedge clk);
      desc_valid = 1'b1;
      desc_data  = slots[k].desc;
      @(negedge clk);
      desc_valid = 1'b0;
      desc_sent++;
      if (slots[k].gap && complete_dones < chirps_admitted) gaps_behind++;
      if (!slots[k].gap) begin
        admitted_slot.push_back(k);
        chirps_admitted++;
      end
    end
  endtask

  task automatic stream_chirps(input int count);
    for (int j = 0; j < count; j++) begin
      int k, tx, hop, shift, gap;
      bit seed, fresh, bank;
      logic [51:0] desc;
      while (admitted_slot.size() == 0) @(negedge clk);
      k = admitted_slot.pop_front();
      desc = slots[k].desc;
      tx = NUM_TX == 2 ? int'(desc[DESC_TX]) : 0;
      hop = int'(desc[31:0]);
      shift = int'(desc[DESC_ALPHA_LSB+:4]);
      bank = desc[0];
      // Leave the data back to back with the previous chirp about a third of the
      // time, or step the gap through 0 to 9 cycles so that background writes
      // meet the reads of the next chirp at both parities. At a hop boundary
      // the sweep takes 1 and then 3 cycles into each bank, where the old
      // chirp's last pairs still read and write the other bank.
      if (gap_sweep) begin
        gap = j % 10;
        if (chirp_seen && bank != last_chirp_bank) begin
          gap = (sweep_boundaries[bank] % 2 == 0) ? 1 : 3;
          sweep_boundaries[bank]++;
        end
        repeat (gap) @(negedge clk);
      end else if ($urandom_range(0, 2) != 0) begin
        repeat ($urandom_range(1, 40)) @(negedge clk);
      end
      gap = cycle - last_point_cycle - 1;
      if (chirp_seen && bank != last_chirp_bank && (gap == 1 || gap == 3)) begin
        boundary_hits[bank][gap/2]++;
        $display("hop boundary into bank %0d, %0d cycles after the last chirp, at cycle %0d", bank,
                 gap, cycle);
      end
      model_chirp_start(tx, hop, seed, fresh);
      chirps_started++;
      for (int frame = 0; frame < 2; frame++) begin
        for (int bin = 0; bin < B; bin++) begin
          for (int lane = 0; lane < 2; lane++) begin
            logic [47:0] x;
            x = {draw_part(slots[k].style), draw_part(slots[k].style)};
            prof_valid = 1'b1;
            prof_data = x;
            prof_bin = BIN_W'(bin);
            prof_lane = lane[0];
            prof_frame = frame[0];
            prof_first = (bin == 0) && (lane == 0);
            prof_last = (bin == B - 1) && (lane == 1);
            model_point(tx, shift, seed, fresh, hop, frame, lane, bin, x);
            if (frame == 1 && bin == B - 1 && lane == 1) chirp_end_cycle.push_back(cycle);
            @(negedge clk);
          end
        end
      end
      prof_valid = 1'b0;
      prof_first = 1'b0;
      prof_last = 1'b0;
      chirp_seen = 1'b1;
      last_chirp_bank = bank;
      last_point_cycle = cycle - 1;
    end
  endtask

  // Expected chirp-done and hop-done order follows the slot order
  task automatic expect_done(input int first_slot, input int end_slot);
    for (int k = first_slot; k < end_slot; k++) begin
      done_expect.push_back(slots[k].desc);
      if (slots[k].desc[DESC_LAST])
        hp_done_expect.push_back('{hop: slots[k].desc[31:0],
                                 last_gap: slots[k].desc[DESC_SAMPLE_GAP]});
    end
  endtask

  // Monitors
  int last_hop_end_cycle = -1000;

  always @(negedge clk) begin
    if (rst_n && obs_cv_valid) begin
      cv_write_t expected;
      expected = '0;
      if (cv_expect.size() == 0) begin
        fail($sformatf("unexpected channel-vector write at address %0d", obs_cv_addr));
      end else begin
        expected = cv_expect.pop_front();
        if (expected.addr !== obs_cv_addr || expected.data !== obs_cv_data)
          fail($sformatf(
               "channel-vector write %0d: address %0d data %h, expected %0d %h",
               cv_writes,
               obs_cv_addr,
               obs_cv_data,
               expected.addr,
               expected.data
               ));
      end
      cv_writes++;
      if (expected.last) last_cv_cycle = cycle;
    end
    if (rst_n && obs_hp_valid) begin
      hp_write_t expected;
      if (hp_expect.size() == 0) begin
        fail("unexpected hop-power write");
      end else begin
        expected = hp_expect.pop_front();
        if (expected !== {obs_hp_bank, obs_hp_addr, obs_hp_data})
          fail($sformatf(
               "hop-power write %0d: bank %0d bin %0d data %h, expected %0d %0d %h",
               hp_writes,
               obs_hp_bank,
               obs_hp_addr,
               obs_hp_data,
               expected.bank,
               expected.addr,
               expected.data
               ));
      end
      hp_writes++;
    end
    if (rst_n && chirp_done_valid) begin
      logic [51:0] expected;
      if (done_expect.size() == 0) begin
        fail("unexpected chirp done");
      end else begin
        expected = done_expect.pop_front();
        if (expected !== chirp_done_desc)
          fail($sformatf(
               "chirp done %0d: descriptor %h, expected %h", chirps_done, chirp_done_desc, expected
               ));
        if (!expected[DESC_GAP]) begin
          int latency;
          complete_dones++;
          if (last_cv_cycle != cycle - 1)
            fail($sformatf(
                 "chirp done %0d cycles after the last channel-vector write", cycle - last_cv_cycle
                 ));
          latency = last_cv_cycle - chirp_end_cycle.pop_front();
          if (latency_seen < 0) latency_seen = latency;
          else if (latency != latency_seen)
            fail($sformatf("clutter latency %0d differs from %0d", latency, latency_seen));
        end
      end
      chirps_done++;
      if (chirp_done_desc[DESC_LAST]) last_hop_end_cycle = cycle;
    end
  end

  // Background and hop-power writes that waited one cycle for a read
  int held_writes = 0;
  int held_power_writes = 0;

  always @(negedge clk) begin
    if (rst_n && dut.u_background.hold_valid) held_writes++;
    if (rst_n && (dut.g_bank[0].u_hop_power.hold_valid || dut.g_bank[1].u_hop_power.hold_valid))
      held_power_writes++;
  end

  // Hop done, then read the finished bank back through the tracker's port
  hp_done_t hp_done_seen[$];

  always @(negedge clk) begin
    if (rst_n && hp_done_valid) begin
      hp_done_t expected;
      if (hp_done_expect.size() == 0) begin
        fail("unexpected hop-power done");
      end else begin
        expected = hp_done_expect.pop_front();
        if (expected !== {hp_done_hop, hp_done_last_gap})
          fail($sformatf(
               "hop-power done for hop %0d gap %0d, expected %0d %0d",
               hp_done_hop,
               hp_done_last_gap,
               expected.hop,
               expected.last_gap
               ));
        if (cycle - last_hop_end_cycle > 20)
          fail("hop-power done does not follow the chirp done of the hop's last slot");
      end
      hp_done_seen.push_back('{hop: hp_done_hop, last_gap: hp_done_last_gap});
    end
  end

  task automatic read_hop_banks();
    forever begin
      hp_done_t done;
      int hop;
      while (hp_done_seen.size() == 0) @(negedge clk);
      done = hp_done_seen.pop_front();
      hop  = int'(done.hop);
      if (!hop_power.exists(hop)) continue;
      bank_reading[hop%2] = 1'b1;
      fork
        begin
          for (int bin = 0; bin < B; bin++) begin
            hp_rd_en   = 1'b1;
            hp_rd_bank = done.hop[0];
            hp_rd_addr = BIN_W'(bin);
            @(negedge clk);
          end
          hp_rd_en = 1'b0;
        end
        begin
          repeat (2) @(negedge clk);
          for (int bin = 0; bin < B; bin++) begin
            if (bin > 0) @(negedge clk);
            if (hp_rd_data !== 56'(hop_power[hop][bin]))
              fail($sformatf(
                   "hop %0d power read of bin %0d: %h, expected %h",
                   hop,
                   bin,
                   hp_rd_data,
                   56'(hop_power[hop][bin])
                   ));
          end
        end
      join
      bank_reading[hop%2] = 1'b0;
      hops_checked++;
    end
  endtask

  // Read every channel vector through both ports in turn
  task automatic read_channel_vectors();
    logic [CV_AW-1:0] addr_q[$];
    for (int a = 0; a < C * B; a++) begin
      bit use_track;
      use_track = $urandom_range(0, 1);
      bf_cv_rd_en    = !use_track;
      trk_cv_rd_en   = use_track;
      bf_cv_rd_addr  = CV_AW'(a);
      trk_cv_rd_addr = CV_AW'(C * B - 1 - a);
      addr_q.push_back(use_track ? CV_AW'(C * B - 1 - a) : CV_AW'(a));
      @(negedge clk);
      bf_cv_rd_en  = 1'b0;
      trk_cv_rd_en = 1'b0;
      if (addr_q.size() == 2) check_cv_read(addr_q.pop_front());
    end
    @(negedge clk);
    check_cv_read(addr_q.pop_front());
  endtask

  task automatic check_cv_read(input logic [CV_AW-1:0] addr);
    int channel, bin;
    logic [47:0] expected;
    channel = int'(addr) / B;
    bin = int'(addr) % B;
    expected = {cv_im[channel][bin][23:0], cv_re[channel][bin][23:0]};
    if (cv_rd_data !== expected)
      fail($sformatf(
           "channel-vector read of address %0d: %h, expected %h", addr, cv_rd_data, expected));
  endtask

  // Drive the points of one chirp; stop_after below 2N cuts it short
  task automatic drive_chirp(input int tx, input int hop, input int shift, input int style,
                             input int stop_after);
    bit seed, fresh;
    int point;
    model_chirp_start(tx, hop, seed, fresh);
    point = 0;
    for (int frame = 0; frame < 2; frame++) begin
      for (int bin = 0; bin < B; bin++) begin
        for (int lane = 0; lane < 2; lane++) begin
          logic [47:0] x;
          if (point == stop_after) return;
          x = {draw_part(style), draw_part(style)};
          prof_valid = 1'b1;
          prof_data = x;
          prof_bin = BIN_W'(bin);
          prof_lane = lane[0];
          prof_frame = frame[0];
          prof_first = (bin == 0) && (lane == 0);
          prof_last = (bin == B - 1) && (lane == 1);
          model_point(tx, shift, seed, fresh, hop, frame, lane, bin, x);
          if (frame == 1 && bin == B - 1 && lane == 1) chirp_end_cycle.push_back(cycle);
          @(negedge clk);
          prof_valid = 1'b0;
          prof_first = 1'b0;
          prof_last  = 1'b0;
          point++;
        end
      end
    end
  endtask

  // A seed chirp of TX 0, then a reset in the middle of the next one, while
  // background reads and writes are in flight
  task automatic reset_mid_chirp();
    logic [51:0] desc;
    int stop_after;
    start_run();
    desc = make_desc(0, 0, 0, 1'b0, 5, 1'b1, 1'b0, 1'b0);
    done_expect.push_back(desc);
    for (int k = 0; k < 2; k++) begin
      desc_valid = 1'b1;
      desc_data  = desc;
      @(negedge clk);
      desc_valid = 1'b0;
      desc[DESC_SAMPLE_LSB+:4] = 4'd1;
      desc[DESC_FIRST] = 1'b0;
    end
    repeat (2) @(negedge clk);
    drive_chirp(0, 0, 5, 3, 2 * N);
    stop_after = $urandom_range(16, 2 * N - 16);
    drive_chirp(0, 0, 5, 3, stop_after);
    $display("reset after %0d points of the second chirp, at cycle %0d", stop_after, cycle);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // Forget the cut chirp: its writes, its done and the model's state
    cv_expect.delete();
    hp_expect.delete();
    done_expect.delete();
    chirp_end_cycle.delete();
    chirps_done = desc_sent;
    @(negedge clk);
    if (busy !== 1'b0) fail("busy after the reset in mid-chirp");
  endtask

  task automatic start_run();
    @(negedge clk);
    run_start = 1'b1;
    @(negedge clk);
    run_start = 1'b0;
    seeded = '{default: 1'b0};
    hop_seen = 1'b0;
    hop_power.delete();
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(negedge clk);
      quiet = (busy || hp_done_seen.size() != 0 || bank_reading[0] || bank_reading[1]) ? 0 :
          quiet + 1;
    end
  endtask

  // Scenario
  initial begin
    int run_first;
    $display("tb_clutter: NUM_TX=%0d N=%0d", NUM_TX, N);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (busy !== 1'b0) fail("busy after reset");

    fork
      read_hop_banks();
    join_none

    // Run 0: three hops, slot R is a gap so hop 1 starts with one
    add_run(3, 25, R);
    // Run 1: stopped in hop 1 after the TX0 chirp of a sample in its middle
    add_run(2, 10, -1, 1'b0, R + NUM_TX * $urandom_range(4, 11));
    // Run 2: stopped in hop 0 after the last chirp of a sample in its middle
    add_run(1, 10, -1, 1'b0, NUM_TX * $urandom_range(4, 11) + NUM_TX - 1);
    // Run 3: one hop, few gaps, whose hop 0 follows the stop inside hop 0
    add_run(1, 10, -1);
    // Run 4: five hops, gaps between the chirps stepped through 0 to 9 cycles
    add_run(5, 10, -1);
    // Run 5, after a reset in mid-chirp: one hop that seeds every TX again
    add_run(1, 10, -1, 1'b1);

    run_first = 0;
    for (int run = 0; run < run_slots_end.size(); run++) begin
      int run_end, complete;
      run_end  = run_slots_end[run];
      complete = 0;
      for (int k = run_first; k < run_end; k++) complete += slots[k].gap ? 0 : 1;
      gap_sweep = run == 4;
      if (run == 5) reset_mid_chirp();
      $display("run %0d: %0d slots, %0d complete chirps", run, run_end - run_first, complete);
      if (!slots[run_end-1].desc[DESC_LAST])
        $display(
            "run %0d stops inside hop %0d (bank %0d) after slot %0d",
            run,
            slots[run_end-1].desc[31:0],
            slots[run_end-1].desc[0],
            run_end - 1 - run_first
        );
      start_run();
      expect_done(run_first, run_end);
      fork
        send_descriptors(run_first, run_end);
        stream_chirps(complete);
      join
      wait_idle();
      $display("run %0d done at cycle %0d: %0d chirp dones, %0d hops read back", run, cycle,
               chirps_done, hops_checked);
      run_first = run_end;
    end

    $display("reading back every channel vector");
    read_channel_vectors();
    wait_idle();

    if (cv_expect.size() != 0)
      fail($sformatf("%0d channel-vector writes missing", cv_expect.size()));
    if (hp_expect.size() != 0) fail($sformatf("%0d hop-power writes missing", hp_expect.size()));
    if (done_expect.size() != 0) fail($sformatf("%0d chirp dones missing", done_expect.size()));
    if (hp_done_expect.size() != 0) fail("hop-power dones missing");
    if (saturated == 0) fail("no output was saturated");
    if (gaps_behind == 0) fail("no gap descriptor queued behind a complete chirp");
    if (held_writes == 0) fail("no background write waited for a read");
    if (held_power_writes == 0) fail("no hop-power write waited for a read");
    for (int bank = 0; bank < 2; bank++) begin
      for (int gap = 1; gap <= 3; gap += 2) begin
        if (boundary_hits[bank][gap/2] == 0)
          fail($sformatf("no hop boundary into bank %0d %0d cycles after the last chirp", bank, gap
               ));
      end
    end
    $display("%0d background and %0d hop-power writes waited one cycle for a read", held_writes,
             held_power_writes);
    $display("%0d gap descriptors queued behind a complete chirp", gaps_behind);
    $display("%0d channel-vector writes, %0d hop-power writes, %0d saturated points", cv_writes,
             hp_writes, saturated);
    $display("clutter latency, last input point to last channel-vector write: %0d cycles",
             latency_seen);
    if (errors == 0) begin
      $display("PASS: tb_clutter");
    end else begin
      $display("FAIL: tb_clutter, %0d errors", errors);
      $fatal(1, "tb_clutter failed");
    end
    $finish;
  end

endmodule
