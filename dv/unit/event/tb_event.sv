// Event unit testbench

`timescale 1ns / 1ps

module tb_event #(
    parameter NUM_TX           = 1,
    parameter SAMPLES_PER_RAMP = 256,
    parameter NUM_SLOTS        = 2
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam int CYCLE_BUDGET = 2_000_000;
  localparam int FIFO_BEATS = 64;
  localparam int MAX_HOPS = 256;
  localparam int SWAP_CYCLES = 5;

  // Energy codes and swings placed around the default thresholds
  localparam int NUM_LEVELS = 10;
  localparam logic [15:0] LEVELS[NUM_LEVELS] = '{
      16'h4000,
      16'h5BFF,
      16'h5C00,
      16'h5E00,
      16'h5FFF,
      16'h6000,
      16'h6200,
      16'h63FF,
      16'h6400,
      16'h7000
  };

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   run_start = 1'b0;
  logic                   hop_evt_valid = 1'b0;
  logic                   hop_evt_start = 1'b0;
  logic [           31:0] hop_evt_hop = '0;
  logic [  HOP_CFG_W-1:0] hop_evt_cfg = '0;
  logic                   feat_valid = 1'b0;
  logic [     FEAT_W-1:0] feat_data = '0;
  logic [    TABLE_W-1:0] track_table = '0;
  logic                   tvalid;
  logic                   tready = 1'b1;
  logic [           63:0] tdata;
  logic                   tlast;
  logic [3*NUM_SLOTS-1:0] slot_state;
  logic [  NUM_SLOTS-1:0] slot_held;
  logic [  NUM_SLOTS-1:0] alarm_slots;
  logic                   decisions_done;
  logic [           31:0] last_hop;
  logic                   hop_done_event;
  logic                   alarm_event;
  logic                   candidate_event;
  logic                   late_event;
  logic                   evt_drop;
  logic                   busy;

  always #1 clk = ~clk;

  // Hop events as the ingest unit registers them
  logic                 end_valid_reg = 1'b0;
  logic                 end_start_reg = 1'b0;
  logic [         31:0] end_hop_reg = '0;
  logic [HOP_CFG_W-1:0] end_cfg_reg = '0;

  brk_event #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_start        (run_start),
      .hop_evt_valid    (end_valid_reg),
      .hop_evt_start    (end_start_reg),
      .hop_evt_hop      (end_hop_reg),
      .hop_evt_cfg      (end_cfg_reg),
      .feat_valid       (feat_valid),
      .feat_data        (feat_data),
      .track_table      (track_table),
      .m_axis_evt_tvalid(tvalid),
      .m_axis_evt_tready(tready),
      .m_axis_evt_tdata (tdata),
      .m_axis_evt_tlast (tlast),
      .slot_state       (slot_state),
      .slot_held        (slot_held),
      .alarm_slots      (alarm_slots),
      .decisions_done   (decisions_done),
      .last_hop         (last_hop),
      .hop_done_event   (hop_done_event),
      .alarm_event      (alarm_event),
      .candidate_event  (candidate_event),
      .late_event       (late_event),
      .evt_drop         (evt_drop),
      .busy             (busy)
  );

  // Reference state per slot
  int            model_state              [NUM_SLOTS];
  int            model_count              [NUM_SLOTS];
  int            drive_gen                [NUM_SLOTS];
  bit            drive_live               [NUM_SLOTS];
  int            transitions              [string];

  // Expected records per hop and the scoreboard
  logic   [63:0] hop_beats                [ MAX_HOPS] [$];
  longint        hop_write                [ MAX_HOPS];
  bit            hop_late                 [ MAX_HOPS];
  bit            hop_timed                [ MAX_HOPS];
  logic   [63:0] expected                 [        $];
  int            hop_count = 0;
  longint        cycle = 0;
  int            errors = 0;
  int            written_beats = 0;
  int            sent_beats = 0;
  int            predicted_drops = 0;
  int            seen_drops = 0;
  int            predicted_alarms = 0;
  int            predicted_candidates = 0;
  int            seen_alarms = 0;
  int            seen_candidates = 0;
  int            seen_done = 0;
  int            seen_hop_done = 0;
  int            seen_late = 0;
  int            timed_checks = 0;
  int            next_write_hop = 0;
  int            next_write_record = 0;

  // Per-hop thresholds
  int            cand_timeout;
  int            still_hops;
  int            fall_swing;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic step(input int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic logic [HOP_CFG_W-1:0] make_cfg(input int swing, input int timeout,
                                                    input int hops);
    logic [HOP_CFG_W-1:0] cfg;
    cfg = '0;
    cfg[HC_MOT_ON_LSB+:16] = 16'h6400;
    cfg[HC_MOT_OFF_LSB+:16] = 16'h6000;
    cfg[HC_STILL_IN_LSB+:16] = 16'h5C00;
    cfg[HC_STILL_OUT_LSB+:16] = 16'h6000;
    cfg[HC_SWING_LSB+:7] = swing[6:0];
    cfg[HC_CAND_TO_LSB+:12] = timeout[11:0];
    cfg[HC_STILL_N_LSB+:12] = hops[11:0];
    return cfg;
  endfunction

  // Spec transition table for one hop, from the state left by the last swap
  task automatic decide(input int slot, input bit live, input bit valid, input int energy,
                        input int swing, output int state, output int count, output bit alarm_in,
                        output bit cand_in);
    int    base;
    int    base_count;
    string name;
    base       = model_state[slot];
    base_count = model_count[slot];
    if (!live) transitions["not live"]++;
    state = base;
    count = base_count;
    name  = "";
    if (live && valid) begin
      case (base)
        EV_MONITOR:
        if (energy >= 'h6400) begin
          state = EV_MOTION;
          name  = "MONITOR to MOTION";
        end
        EV_MOTION: begin
          if (swing >= fall_swing) begin
            state = EV_CANDIDATE;
            count = 0;
            name  = "MOTION to CANDIDATE";
          end else if (energy < 'h6000) begin
            state = EV_MONITOR;
            name  = "MOTION to MONITOR";
          end
        end
        EV_CANDIDATE: begin
          if (energy < 'h5C00) begin
            state = EV_STILL;
            count = 0;
            name  = "CANDIDATE to STILL_CHECK";
          end else if (base_count + 1 >= cand_timeout) begin
            state = EV_MOTION;
            count = 0;
            name  = "CANDIDATE timeout";
          end else begin
            count = base_count + 1;
            name  = "CANDIDATE timer";
          end
        end
        EV_STILL: begin
          if (energy >= 'h6000) begin
            state = EV_MOTION;
            count = 0;
            name  = "STILL_CHECK to MOTION";
          end else if (energy < 'h5C00 && base_count + 1 >= still_hops) begin
            state = EV_ALARM;
            count = 0;
            name  = "STILL_CHECK to ALARM";
          end else if (energy < 'h5C00) begin
            count = base_count + 1;
            name  = "STILL_CHECK count";
          end else begin
            name = "STILL_CHECK hold";
          end
        end
        default:
        if (energy >= 'h6400) begin
          state = EV_MOTION;
          name  = "ALARM to MOTION";
        end
      endcase
    end else if (live && !valid && base != EV_MONITOR) begin
      name = "invalid column";
    end
    if (name != "") transitions[name]++;
    alarm_in          = state == EV_ALARM && base != EV_ALARM;
    cand_in           = state == EV_CANDIDATE && base != EV_CANDIDATE;
    model_state[slot] = state;
    model_count[slot] = count;
  endtask

  function automatic logic [TABLE_W-1:0] make_table();
    logic [TABLE_W-1:0] entries;
    entries = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      entries[TT_W*slot+TT_LIVE] = drive_live[slot];
      entries[TT_W*slot+TT_MANUAL] = $urandom_range(0, 1);
      entries[TT_W*slot+TT_GEN_LSB+:8] = drive_gen[slot];
      entries[TT_W*slot+TT_RANGE_LSB+:8] = $urandom;
    end
    return entries;
  endfunction

  // Lowest generation bit of each slot in the cycle before, as the tracker keeps it
  logic [NUM_SLOTS-1:0] past_parity = '0;

  // Check the slot outputs against the reference, as a register read sees them.
  // slot_held follows the state flops, which a swap clears one cycle late, so
  // it is compared once masked as the tracker masks it and once bare, against
  // the state before the swap in the first cycle after one.
  task automatic check_slots(input string when, input bit stored[NUM_SLOTS] = '{default: 1'b0},
                             input bit use_stored = 1'b0);
    bit expect_held;
    bit kept;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      expect_held = model_state[slot] inside {EV_CANDIDATE, EV_STILL, EV_ALARM};
      kept = track_table[TT_W*slot+TT_LIVE] &&
          track_table[TT_W*slot+TT_GEN_LSB] == past_parity[slot];
      if ((slot_held[slot] && kept) !== expect_held)
        fail($sformatf("slot %0d masked held flag wrong %s", slot, when));
      if (slot_held[slot] !== (use_stored ? stored[slot] : expect_held))
        fail($sformatf("slot %0d held flag of the state flops wrong %s", slot, when));
      if (slot_state[3*slot+:3] !== model_state[slot][2:0])
        fail($sformatf(
             "slot %0d state %0d %s, expected %0d",
             slot,
             slot_state[3*slot+:3],
             when,
             model_state[slot]
             ));
      if (alarm_slots[slot] !== (model_state[slot] == EV_ALARM))
        fail($sformatf("slot %0d alarm flag wrong %s", slot, when));
    end
  endtask

  // Track-table swap: a slot renewed or left free returns to MONITOR at once
  task automatic swap();
    bit renew;
    bit held_before[NUM_SLOTS];
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      held_before[slot] = model_state[slot] inside {EV_CANDIDATE, EV_STILL, EV_ALARM};
      renew = $urandom_range(0, 99) < 4;
      if (renew) drive_gen[slot] = (drive_gen[slot] + 1) % 256;
      drive_live[slot] = $urandom_range(0, 99) >= 8;
      if (renew || !drive_live[slot]) begin
        if (model_state[slot] inside {EV_CANDIDATE, EV_STILL, EV_ALARM})
          transitions[renew?"swap renews a held slot" : "swap frees a held slot"]++;
        else if (model_state[slot] != EV_MONITOR) transitions["new generation"]++;
        model_state[slot] = EV_MONITOR;
        model_count[slot] = 0;
      end
    end
    track_table <= make_table();
    @(negedge clk);
    check_slots("after the swap", held_before, 1'b1);
    step(SWAP_CYCLES - 1);
    @(negedge clk);
    check_slots("after the swap settled");
    step();
  endtask

  function automatic logic [63:0] field(input logic [63:0] value, input int lsb, input int bits);
    return (value & ((64'd1 << bits) - 1)) << lsb;
  endfunction

  // Drive one feature set and predict its record
  task automatic send_feature(input int hop, input int slot, input bit late);
    logic [FEAT_W-1:0] data;
    bit live, valid, floor, manual, alarm_in, cand_in;
    int gen, energy, swing, state, count;
    logic [63:0] beat0, beat1, beat2, beat3;

    live   = drive_live[slot];
    valid  = $urandom_range(0, 99) >= 10;
    gen    = drive_gen[slot];
    energy = LEVELS[$urandom_range(0, NUM_LEVELS-1)];
    if (model_state[slot] inside {EV_CANDIDATE, EV_STILL} && $urandom_range(0, 1))
      energy = LEVELS[0];
    swing = $urandom_range(0, 3) == 0 ? $urandom_range(0, 64) :
        fall_swing - 1 + $urandom_range(0, 2);
    floor = $urandom_range(0, 1);
    manual = $urandom_range(0, 1);

    data = '0;
    data[FT_HOP_LSB+:32] = hop;
    data[FT_SLOT_LSB+:4] = slot;
    data[FT_GEN_LSB+:8] = gen;
    data[FT_LIVE] = live;
    data[FT_MANUAL] = manual;
    data[FT_VALID] = valid;
    data[FT_FLOOR] = floor;
    data[FT_SCALE_LSB+:SCALE_W] = $urandom;
    data[FT_GAPS_LSB+:8] = $urandom;
    data[FT_RANGE_LSB+:8] = $urandom;
    data[FT_ANGLE_LSB+:4] = $urandom;
    data[FT_SPAN_LSB+:4] = $urandom;
    data[FT_CLIP_LSB+:4] = $urandom;
    data[FT_ETOT_LSB+:16] = energy;
    data[FT_EB0_LSB+:16] = $urandom;
    data[FT_EB1_LSB+:16] = $urandom;
    data[FT_CENT_LSB+:12] = $urandom;
    data[FT_SPREAD_LSB+:16] = $urandom;
    data[FT_ENV10_LSB+:8] = $urandom;
    data[FT_ENV90_LSB+:8] = $urandom;
    data[FT_SWING_LSB+:7] = swing;

    decide(slot, live, valid, energy, swing, state, count, alarm_in, cand_in);
    predicted_alarms += alarm_in;
    predicted_candidates += cand_in;

    beat0 = field(hop, 0, 32) | field(slot, 32, 4) | field(gen, 36, 8) | field(state, 44, 3) |
        field(live, 47, 1) | field(valid, 48, 1) | field(floor, 49, 1) | field(alarm_in, 50, 1) |
        field(cand_in, 51, 1) | field(late, 52, 1) | field(manual, 53, 1) |
        field(data[FT_RANGE_LSB+:8], 56, 8);
    beat1 = field(energy, 0, 16) | field(data[FT_EB0_LSB+:16], 16, 16) |
        field(data[FT_EB1_LSB+:16], 32, 16) | field(data[FT_SCALE_LSB+:SCALE_W], 48, SCALE_W) |
        field(data[FT_GAPS_LSB+:8], 56, 8);
    beat2 = field(data[FT_CENT_LSB+:12], 0, 12) | field(data[FT_SPREAD_LSB+:16], 16, 16) | field(
        data[FT_ENV10_LSB+:8], 32, 8) | field(data[FT_ENV90_LSB+:8], 40, 8) | field(swing, 48, 7) |
        field(data[FT_ANGLE_LSB+:4], 56, 4) | field(data[FT_SPAN_LSB+:4], 60, 4);
    beat3 = field((state == EV_CANDIDATE || state == EV_STILL) ? count : 0, 0, 12) |
        field(data[FT_CLIP_LSB+:4], 12, 4);
    hop_beats[hop].push_back(beat0);
    hop_beats[hop].push_back(beat1);
    hop_beats[hop].push_back(beat2);
    hop_beats[hop].push_back(beat3);

    feat_valid <= 1'b1;
    feat_data  <= data;
    step();
    feat_valid <= 1'b0;
  endtask

  // One hop: the hop-end event, then the feature sets after a delay
  task automatic run_hop(input int delay, input int spacing, input bit late);
    int hop;
    hop = hop_count++;
    if (hop >= MAX_HOPS) $fatal(1, "hop table too small");
    cand_timeout = $urandom_range(0, 4);
    still_hops = $urandom_range(0, 5);
    fall_swing = $urandom_range(10, 40);
    hop_late[hop] = late;
    hop_timed[hop] = !late;

    hop_evt_valid <= 1'b1;
    hop_evt_hop   <= hop;
    hop_evt_cfg   <= make_cfg(fall_swing, cand_timeout, still_hops);
    step();
    hop_evt_valid <= 1'b0;
    hop_evt_cfg   <= '0;

    swap();
    step(delay - SWAP_CYCLES);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      send_feature(hop, slot, late);
      step(30);
    end
    step(spacing - delay - 1 - NUM_SLOTS * 31);
  endtask

  // Release model, sink, scoreboard and event counts. One block keeps the
  // order of the release decision and the transfer count within a cycle.
  longint check_cycle[$];
  int     check_hop  [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (hop_evt_valid && !hop_evt_start) begin
        hop_write[hop_evt_hop] = hop_late[hop_evt_hop] ? cycle : cycle + L_DEC - 1;
      end

      // The first beat shows at T_end + L_DEC when the FIFO is empty
      if (check_cycle.size() != 0 && check_cycle[0] == cycle) begin
        if (!(tvalid && tdata === hop_beats[check_hop[0]][0]))
          fail($sformatf("hop %0d first beat not shown at T_end + L_DEC", check_hop[0]));
        void'(check_cycle.pop_front());
        void'(check_hop.pop_front());
      end

      // A record is written when its first beat finds room
      if (next_write_hop < hop_count && hop_beats[next_write_hop].size() == 4 * NUM_SLOTS) begin
        longint write_at;
        write_at = hop_write[next_write_hop] + 4 * next_write_record;
        if (hop_late[next_write_hop] ? cycle >= write_at : cycle == write_at) begin
          if (next_write_record == 0 && hop_timed[next_write_hop] &&
              written_beats == sent_beats + (tvalid && tready)) begin
            timed_checks++;
            check_cycle.push_back(cycle + 1);
            check_hop.push_back(next_write_hop);
          end
          if (written_beats - sent_beats <= FIFO_BEATS - 4) begin
            for (int beat = 0; beat < 4; beat++)
            expected.push_back(hop_beats[next_write_hop][4*next_write_record+beat]);
            written_beats += 4;
          end else begin
            predicted_drops++;
          end
          next_write_record++;
          if (next_write_record == NUM_SLOTS) begin
            next_write_record = 0;
            next_write_hop++;
          end
        end
      end

      if (tvalid && tready) begin
        if (expected.size() == 0) fail($sformatf("unexpected beat %h", tdata));
        else begin
          if (tdata !== expected[0])
            fail($sformatf("beat %0d is %h, expected %h", sent_beats, tdata, expected[0]));
          if (tlast !== (sent_beats % 4 == 3)) fail("tlast misplaced");
          void'(expected.pop_front());
        end
        sent_beats++;
      end
      seen_drops += evt_drop;
      seen_alarms += alarm_event;
      seen_candidates += candidate_event;
      seen_done += decisions_done;
      seen_hop_done += hop_done_event;
      seen_late += late_event;
      if (late_event && !hop_late[last_hop]) fail($sformatf("hop %0d flagged late", last_hop));
    end
    cycle <= cycle + 1;
  end

  // Slot outputs follow the decisions
  always @(posedge clk) begin
    if (rst_n && decisions_done) check_slots("after the decisions");
  end

  // Cycle budget
  always @(posedge clk) begin
    if (cycle > CYCLE_BUDGET) $fatal(1, "cycle budget of %0d spent", CYCLE_BUDGET);
  end

  // A run starts only with the unit idle and both pending-hop entries free
  task automatic start_run();
    while (busy) step();
    if (dut.entry_valid_reg !== 2'b00)
      fail($sformatf("pending-hop entries %b taken at the run start", dut.entry_valid_reg));
    run_start     <= 1'b1;
    hop_evt_valid <= 1'b1;
    hop_evt_start <= 1'b1;
    hop_evt_cfg   <= make_cfg(20, 3, 3);
    step();
    run_start     <= 1'b0;
    hop_evt_valid <= 1'b0;
    hop_evt_start <= 1'b0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      model_state[slot] = EV_MONITOR;
      model_count[slot] = 0;
      drive_gen[slot]   = (drive_gen[slot] + 1) % 256;
      drive_live[slot]  = $urandom_range(0, 1);
    end
    track_table <= make_table();
    step();
  endtask

  initial begin
    int hops;
    int drop_hops;
    string required[$];
    required = '{
        "MONITOR to MOTION",
        "MOTION to CANDIDATE",
        "MOTION to MONITOR",
        "CANDIDATE to STILL_CHECK",
        "CANDIDATE timeout",
        "CANDIDATE timer",
        "STILL_CHECK to MOTION",
        "STILL_CHECK to ALARM",
        "STILL_CHECK count",
        "STILL_CHECK hold",
        "ALARM to MOTION",
        "not live",
        "new generation",
        "swap renews a held slot",
        "swap frees a held slot",
        "invalid column"
    };
    for (int slot = 0; slot < NUM_SLOTS; slot++) drive_gen[slot] = slot * 17;
    track_table = make_table();

    $display("tb_event: %0d slots, L_DEC %0d", NUM_SLOTS, L_DEC);
    step(5);
    rst_n <= 1'b1;
    step(2);
    if (tvalid || busy) fail("outputs active after reset");
    start_run();

    // Decisions with the sink always ready, then with random backpressure
    hops = 400 / NUM_SLOTS;
    $display("phase 1: %0d hops on time", hops);
    fork
      begin
        for (int hop = 0; hop < hops; hop++)
        run_hop($urandom_range(10, L_DEC - 40 * NUM_SLOTS), L_DEC + 60 + $urandom_range(0, 300), 0);
      end
      begin
        while (hop_count < hops / 2) step();
        while (hop_count < hops) begin
          tready <= $urandom_range(0, 2) != 0;
          step();
        end
        tready <= 1'b1;
      end
    join

    $display("phase 2: late hops");
    for (int hop = 0; hop < 3; hop++) run_hop(L_DEC + $urandom_range(0, 100), 2 * L_DEC + 200, 1);

    $display("phase 3: two hops pending");
    for (int hop = 0; hop < 8; hop++)
    run_hop($urandom_range(10, L_DEC / 2 - 40 * NUM_SLOTS), L_DEC / 2 + 20, 0);
    step(2 * L_DEC);

    // Hold the sink so that the record FIFO fills and later records drop,
    // once with whole records in it and once with a record partly sent
    drop_hops = FIFO_BEATS / (4 * NUM_SLOTS) + 3;
    for (int partial = 0; partial < 2; partial++) begin
      $display("phase 4: sink stalled for %0d hops, partial record %0d", drop_hops, partial);
      tready <= 1'b0;
      if (partial) begin
        fork
          begin
            while (!tvalid) step();
            tready <= 1'b1;
            step(3);
            tready <= 1'b0;
          end
        join_none
      end
      for (int hop = 0; hop < drop_hops; hop++)
      run_hop($urandom_range(10, L_DEC - 40 * NUM_SLOTS), L_DEC + 60, 0);
      step(L_DEC);
      tready <= 1'b1;
      step(200);
    end

    $display("phase 5: run restart");
    start_run();
    for (int hop = 0; hop < 20; hop++)
    run_hop($urandom_range(10, L_DEC - 40 * NUM_SLOTS), L_DEC + 60, 0);
    step(L_DEC + 200);

    // Final accounting
    if (expected.size() != 0) fail($sformatf("%0d beats never arrived", expected.size()));
    if (busy) fail("busy after the last release");
    if (seen_drops != predicted_drops)
      fail($sformatf("%0d drops, expected %0d", seen_drops, predicted_drops));
    if (predicted_drops == 0) fail("stall phase dropped nothing");
    if (seen_alarms != predicted_alarms)
      fail($sformatf("%0d alarm pulses, expected %0d", seen_alarms, predicted_alarms));
    if (seen_candidates != predicted_candidates)
      fail($sformatf("%0d candidate pulses, expected %0d", seen_candidates, predicted_candidates));
    if (seen_done != hop_count)
      fail($sformatf("%0d decisions_done pulses for %0d hops", seen_done, hop_count));
    if (seen_hop_done != hop_count)
      fail($sformatf("%0d hop_done pulses for %0d hops", seen_hop_done, hop_count));
    if (seen_late != 3) fail($sformatf("%0d late pulses, expected 3", seen_late));
    if (last_hop != hop_count - 1)
      fail($sformatf("last_hop %0d, expected %0d", last_hop, hop_count - 1));
    if (timed_checks < hop_count / 2)
      fail($sformatf("only %0d release times checked", timed_checks));
    foreach (required[index]) begin
      if (!transitions.exists(required[index]))
        fail($sformatf("case never reached: %s", required[index]));
    end
    foreach (transitions[name]) $display("  %-26s %0d", name, transitions[name]);
    $display("%0d hops, %0d beats, %0d drops, %0d release times checked", hop_count, sent_beats,
             seen_drops, timed_checks);
    if (errors == 0) $display("PASS tb_event");
    else $fatal(1, "FAIL tb_event: %0d errors", errors);
    $finish;
  end

  // Register the hop events as the ingest unit does, after every stimulus
  // process so that their random seeds stay as they were
  always @(posedge clk) begin
    end_valid_reg <= rst_n && hop_evt_valid;
    end_start_reg <= rst_n && hop_evt_valid && hop_evt_start;
    if (hop_evt_valid) begin
      end_hop_reg <= hop_evt_hop;
      end_cfg_reg <= hop_evt_cfg;
    end
  end

  // Keep the lowest generation bits, after every stimulus process so that
  // their random seeds stay as they were
  always @(posedge clk) begin
    for (int slot = 0; slot < NUM_SLOTS; slot++)
      past_parity[slot] <= rst_n ? track_table[TT_W*slot+TT_GEN_LSB] : 1'b0;
  end

endmodule
