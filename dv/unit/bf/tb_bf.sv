// Beamformer unit testbench
`timescale 1ns / 1ps

module tb_bf #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam CV_WORDS = NUM_CH * NUM_BINS;
  localparam RING_WORDS = NUM_SLOTS * STFT_N;
  localparam SAMPLE_LATENCY = NUM_SLOTS * BF_SLOT_CYCLES + 24;
  localparam WATCHDOG_CYCLES = 1_000_000;
  localparam [47:0] POISON = 48'hBAD0_0BAD_0BAD;
  localparam MAX_REPORTS = 12;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       run_start = 1'b0;
  logic                       chirp_done_valid = 1'b0;
  logic [         DESC_W-1:0] chirp_done_desc = '0;
  logic                       cv_rd_en;
  logic [          CV_AW-1:0] cv_rd_addr;
  logic [               47:0] cv_rd_data;
  logic                       swap_req;
  logic                       swap_ack = 1'b0;
  logic [        TABLE_W-1:0] track_table = '0;
  logic                       stft_read_done = 1'b0;
  logic                       cen_valid = 1'b0;
  logic [                3:0] cen_slot = '0;
  logic [                7:0] cen_gen = '0;
  logic [                7:0] cen_value = '0;
  logic                       cen_done = 1'b0;
  logic                       sample_valid;
  logic                       sample_last;
  logic                       sample_gap;
  logic [                6:0] sample_tag;
  logic                       ring_rd_en = 1'b0;
  logic [        RING_AW-1:0] ring_rd_addr = '0;
  logic [               48:0] ring_rd_data;
  logic                       hop_valid;
  logic [               31:0] hop_hop;
  logic [                3:0] hop_clip;
  logic [SLOT_INFO_BUS_W-1:0] slot_info;
  logic                       obs_ring_valid;
  logic [        RING_AW-1:0] obs_ring_addr;
  logic [               48:0] obs_ring_data;
  logic                       busy;

  brk_bf #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .run_start       (run_start),
      .chirp_done_valid(chirp_done_valid),
      .chirp_done_desc (chirp_done_desc),
      .cv_rd_en        (cv_rd_en),
      .cv_rd_addr      (cv_rd_addr),
      .cv_rd_data      (cv_rd_data),
      .swap_req        (swap_req),
      .swap_ack        (swap_ack),
      .track_table     (track_table),
      .stft_read_done  (stft_read_done),
      .cen_valid       (cen_valid),
      .cen_slot        (cen_slot),
      .cen_gen         (cen_gen),
      .cen_value       (cen_value),
      .cen_done        (cen_done),
      .sample_valid    (sample_valid),
      .sample_last     (sample_last),
      .sample_gap      (sample_gap),
      .sample_tag      (sample_tag),
      .ring_rd_en      (ring_rd_en),
      .ring_rd_addr    (ring_rd_addr),
      .ring_rd_data    (ring_rd_data),
      .hop_valid       (hop_valid),
      .hop_hop         (hop_hop),
      .hop_clip        (hop_clip),
      .slot_info       (slot_info),
      .busy            (busy)
  );

  // Observation points of the bound checker
  assign obs_ring_valid = dut.u_bf_checker.obs_ring_valid;
  assign obs_ring_addr  = dut.u_bf_checker.obs_ring_addr;
  assign obs_ring_data  = dut.u_bf_checker.obs_ring_data;

  always #1 clk = ~clk;

  // Scenario files from the model
  string         dir;
  integer        desc_fd;
  integer        table_fd;
  integer        cv_fd;
  integer        sample_fd;
  integer        ring_fd;
  integer        info_fd;
  integer        cen_fd;
  integer        count_fd;
  integer        expected_descs;
  integer        expected_samples;
  integer        expected_hops;
  integer        expected_writes;

  integer        errors = 0;
  longint        cycle = 0;
  integer        descs_sent = 0;
  integer        samples_seen = 0;
  integer        hops_seen = 0;
  integer        writes_seen = 0;
  integer        reads_checked = 0;
  integer        timed_samples = 0;
  integer        swaps = 0;
  integer        waits_for_swap = 0;
  bit            driver_done = 1'b0;
  bit            responder_busy = 1'b0;
  bit            read_done_sent = 1'b0;
  bit            cen_done_sent = 1'b0;

  logic   [47:0] cv_mem                [  CV_WORDS];
  bit            cv_listed             [  CV_WORDS];
  logic   [48:0] ring_shadow           [RING_WORDS];
  longint        arrival               [         $];
  bit            arrival_timed         [         $];

  task automatic fail(input string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  function automatic integer open_file(input string name);
    integer fd;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s/%s", dir, name);
      $fatal(1, "FAIL: scenario file missing");
    end
    return fd;
  endfunction

  // Load the next table, used at a run start and at each swap
  task automatic next_table();
    logic [TT_W-1:0] word;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if ($fscanf(table_fd, "%h", word) != 1) begin
        fail("tables.txt ran out");
        return;
      end
      track_table[TT_W*slot+:TT_W] <= word;
    end
  endtask

  // Load the channel vectors of the next sample to be beamformed
  task automatic next_vectors();
    integer count;
    integer address;
    logic [47:0] word;
    for (int index = 0; index < CV_WORDS; index++) begin
      cv_mem[index]    = POISON;
      cv_listed[index] = 1'b0;
    end
    if ($fscanf(cv_fd, "%d", count) != 1) return;
    for (int index = 0; index < count; index++) begin
      void'($fscanf(cv_fd, "%h %h", address, word));
      cv_mem[address]    = word;
      cv_listed[address] = 1'b1;
    end
  endtask

  // Clock count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
      $fatal(1, "FAIL: tb_bf watchdog");
    end
  end

  // Channel-vector memory, data two cycles after the read
  logic             cv_pipe_en;
  logic [CV_AW-1:0] cv_pipe_addr;
  logic [     47:0] cv_array_out;

  always @(posedge clk) begin
    cv_pipe_en <= cv_rd_en & rst_n;
    if (cv_rd_en && rst_n) begin
      if (!cv_listed[cv_rd_addr]) begin
        fail($sformatf("channel-vector read outside the slots' bins at %0h", cv_rd_addr));
      end
      cv_array_out <= cv_mem[cv_rd_addr];
    end
    if (cv_pipe_en) cv_rd_data <= cv_array_out;
  end

  // Ring writes against the model
  always @(posedge clk) begin
    integer address;
    logic [48:0] data;
    if (obs_ring_valid && rst_n) begin
      if ($fscanf(ring_fd, "%h %h", address, data) != 2) begin
        fail("more ring writes than expected");
      end else begin
        if (obs_ring_addr !== address[RING_AW-1:0] || obs_ring_data !== data) begin
          fail($sformatf(
               "ring write %0d: got %0h %013h, expected %0h %013h",
               writes_seen,
               obs_ring_addr,
               obs_ring_data,
               address,
               data
               ));
        end
        ring_shadow[address] = data;
      end
      writes_seen++;
    end
  end

  // Samples and their fixed latency
  always @(posedge clk) begin
    integer hop;
    integer index;
    integer gap;
    longint latency;
    if (!rst_n) begin
      // Outputs are undefined until the first clock edge in reset
    end else if (chirp_done_valid && chirp_done_desc[DESC_TX] == (NUM_TX - 1)) begin
      arrival.push_back(cycle);
      arrival_timed.push_back(!busy && chirp_done_desc[DESC_SAMPLE_LSB+:4] != 4'd0);
      if (chirp_done_desc[DESC_SAMPLE_LSB+:4] == 4'd0 && responder_busy) waits_for_swap++;
    end
    if (sample_valid && rst_n) begin
      if ($fscanf(sample_fd, "%h %h %d", hop, index, gap) != 3) begin
        fail("more samples than expected");
      end else if (sample_last !== (index == 15) || sample_gap !== gap[0] ||
                   sample_tag !== {hop[2:0], index[3:0]}) begin
        fail($sformatf(
             "sample %0d: last %0b gap %0b tag %h, expected hop %0d sample %0d gap %0d",
             samples_seen,
             sample_last,
             sample_gap,
             sample_tag,
             hop,
             index,
             gap
             ));
      end
      if (arrival.size() == 0) begin
        fail("sample_valid without a sample");
      end else begin
        latency = cycle - arrival.pop_front();
        if (arrival_timed.pop_front()) begin
          timed_samples++;
          if (latency != SAMPLE_LATENCY) begin
            fail($sformatf(
                 "sample %0d took %0d cycles, expected %0d", samples_seen, latency, SAMPLE_LATENCY
                 ));
          end
        end
      end
      if (hop_valid !== sample_last) fail("hop_valid differs from sample_last");
      samples_seen++;
      next_vectors();
    end
  end

  // Ring read port, data two cycles after the read
  logic               ring_pipe_en  [2];
  logic [RING_AW-1:0] ring_pipe_addr[2];

  always @(posedge clk) begin
    ring_pipe_en[0]   <= ring_rd_en;
    ring_pipe_addr[0] <= ring_rd_addr;
    ring_pipe_en[1]   <= ring_pipe_en[0];
    ring_pipe_addr[1] <= ring_pipe_addr[0];
    if (ring_pipe_en[1]) begin
      reads_checked++;
      if (ring_rd_data !== ring_shadow[ring_pipe_addr[1]]) begin
        fail($sformatf(
             "ring read at %0h: got %013h, expected %013h",
             ring_pipe_addr[1],
             ring_rd_data,
             ring_shadow[ring_pipe_addr[1]]
             ));
      end
    end
  end

  // Column engine and features: check the hop, read the rings, return centroids
  task automatic check_hop();
    integer hop;
    integer clip;
    logic [SLOT_INFO_W-1:0] word;
    if ($fscanf(info_fd, "%h %h", hop, clip) != 2) begin
      fail("more hops than expected");
      return;
    end
    if (hop_hop !== hop || hop_clip !== clip[3:0]) begin
      fail($sformatf("hop %0d clip %0h, expected hop %0d clip %0h", hop_hop, hop_clip, hop, clip));
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      void'($fscanf(info_fd, "%h", word));
      if (slot_info[SLOT_INFO_W*slot+:SLOT_INFO_W] !== word) begin
        fail($sformatf(
             "hop %0d slot %0d info %09h, expected %09h",
             hop,
             slot,
             slot_info[SLOT_INFO_W*slot+:SLOT_INFO_W],
             word
             ));
      end
    end
    hops_seen++;
  endtask

  task automatic read_rings(input logic [31:0] hop);
    repeat ($urandom_range(0, 150)) @(posedge clk);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int index = 0; index < SAMPLES_PER_HOP; index++) begin
        ring_rd_en   <= 1'b1;
        ring_rd_addr <= RING_AW'(slot * STFT_N + ((hop * SAMPLES_PER_HOP + index) % STFT_N));
        @(posedge clk);
      end
    end
    ring_rd_en <= 1'b0;
    repeat (3) @(posedge clk);
    stft_read_done <= 1'b1;
    read_done_sent = 1'b1;
    @(posedge clk);
    stft_read_done <= 1'b0;
  endtask

  task automatic send_centroids();
    integer count;
    integer slot;
    integer gen;
    integer value;
    integer gap;
    repeat ($urandom_range(0, 300)) @(posedge clk);
    void'($fscanf(cen_fd, "%d", count));
    for (int index = 0; index < count; index++) begin
      void'($fscanf(cen_fd, "%h %h %h", slot, gen, value));
      cen_valid <= 1'b1;
      cen_slot  <= slot[3:0];
      cen_gen   <= gen[7:0];
      cen_value <= value[7:0];
      @(posedge clk);
      // Drop the valid only where a gap follows, so it is driven once a cycle
      gap = (index == count - 1) ? 1 : $urandom_range(0, 3);
      if (gap != 0) begin
        cen_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
    end
    cen_done <= 1'b1;
    cen_done_sent = 1'b1;
    @(posedge clk);
    cen_done <= 1'b0;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (hop_valid && rst_n) begin
        responder_busy = 1'b1;
        read_done_sent = 1'b0;
        cen_done_sent  = 1'b0;
        check_hop();
        if ($urandom_range(0, 1)) begin
          read_rings(hop_hop);
          send_centroids();
        end else begin
          send_centroids();
          read_rings(hop_hop);
        end
        responder_busy = 1'b0;
      end
    end
  end

  // Tracker: acknowledge a swap and change the table at the end of the ack cycle
  initial begin
    forever begin
      @(posedge clk);
      if (swap_req && rst_n) begin
        if (!read_done_sent || !cen_done_sent) fail("swap_req before read_done and cen_done");
        repeat ($urandom_range(0, 40)) @(posedge clk);
        swap_ack <= 1'b1;
        @(posedge clk);
        swap_ack <= 1'b0;
        next_table();
        swaps++;
      end
    end
  end

  // Descriptors and run starts
  initial begin
    integer kind;
    integer delay;
    logic [DESC_W-1:0] word;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "FAIL: +vectors=DIR not given");
    desc_fd   = open_file("desc.txt");
    table_fd  = open_file("tables.txt");
    cv_fd     = open_file("cv.txt");
    sample_fd = open_file("samples.txt");
    ring_fd   = open_file("ring.txt");
    info_fd   = open_file("info.txt");
    cen_fd    = open_file("cen.txt");
    count_fd  = open_file("counts.txt");
    void'($fscanf(
        count_fd, "%d %d %d %d", expected_descs, expected_samples, expected_hops, expected_writes
    ));
    $display("tb_bf: %0d TX, %0d samples a ramp, %0d slots; %0d descriptors, %0d samples, %0d hops",
             NUM_TX, SAMPLES_PER_RAMP, NUM_SLOTS, expected_descs, expected_samples, expected_hops);
    next_vectors();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while ($fscanf(
        desc_fd, "%d %d %h", kind, delay, word
    ) == 3) begin
      if (kind == 0) begin
        // Let the last descriptor reach the queue before busy is sampled
        @(posedge clk);
        while (busy || responder_busy) @(posedge clk);
        repeat (delay) @(posedge clk);
        next_table();
        run_start <= 1'b1;
        @(posedge clk);
        run_start <= 1'b0;
        $display("tb_bf: run start at cycle %0d", cycle);
      end else begin
        repeat (delay) @(posedge clk);
        chirp_done_valid <= 1'b1;
        chirp_done_desc  <= word;
        @(posedge clk);
        chirp_done_valid <= 1'b0;
        descs_sent++;
        if (descs_sent % (32 * NUM_TX) == 0) begin
          $display("tb_bf: %0d descriptors sent, %0d samples and %0d hops checked", descs_sent,
                   samples_seen, hops_seen);
        end
      end
    end
    driver_done = 1'b1;
  end

  // Finish once everything has drained
  initial begin
    wait (driver_done);
    repeat (10) @(posedge clk);
    while (busy || responder_busy) @(posedge clk);
    repeat (10) @(posedge clk);
    if (samples_seen != expected_samples) begin
      fail($sformatf("%0d samples, expected %0d", samples_seen, expected_samples));
    end
    if (hops_seen != expected_hops)
      fail($sformatf("%0d hops, expected %0d", hops_seen, expected_hops));
    if (writes_seen != expected_writes) begin
      fail($sformatf("%0d ring writes, expected %0d", writes_seen, expected_writes));
    end
    if (timed_samples == 0) fail("no sample was timed");
    $display("tb_bf: %0d ring writes, %0d ring reads, %0d swaps", writes_seen, reads_checked,
             swaps);
    $display("tb_bf: %0d first samples of a hop arrived before the column read and centroids",
             waits_for_swap);
    if (waits_for_swap == 0) fail("no sample waited for the swap");
    $display("tb_bf: %0d samples took exactly %0d cycles from their last chirp_done",
             timed_samples, SAMPLE_LATENCY);
    if (errors != 0) begin
      $display("tb_bf: FAIL with %0d errors", errors);
      $fatal(1, "FAIL");
    end
    $display("tb_bf: PASS");
    $finish;
  end

endmodule
