// Column engine unit testbench

module tb_stft;

  parameter NUM_TX = 2;
  parameter SAMPLES_PER_RAMP = 512;
  parameter NUM_SLOTS = 8;

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam RING_DEPTH = NUM_SLOTS * STFT_N;
  localparam CYCLES_PER_HOP = NUM_SLOTS * STFT_N + 800;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  reg                        hop_evt_valid = 1'b0;
  reg  [      HOP_CFG_W-1:0] hop_evt_cfg = '0;
  reg                        bf_hop_valid = 1'b0;
  reg  [          HOP_W-1:0] bf_hop_hop = '0;
  reg  [                3:0] bf_hop_clip = '0;
  reg  [SLOT_INFO_BUS_W-1:0] bf_slot_info = '0;
  wire                       ring_rd_en;
  wire [        RING_AW-1:0] ring_rd_addr;
  wire [         2*RING_W:0] ring_rd_data;
  wire                       read_done;
  wire                       col_bin_valid;
  wire [    BIN_POWER_W-1:0] col_bin_data;
  wire [      STFT_LOG2-1:0] col_bin_index;
  wire                       col_done_valid;
  wire [     COL_INFO_W-1:0] col_info;
  reg                        col_rd_en = 1'b0;
  reg  [                1:0] col_rd_bank = '0;
  reg  [      STFT_LOG2-1:0] col_rd_addr = '0;
  wire [    BIN_POWER_W-1:0] col_rd_data;
  reg                        col_release = 1'b0;
  wire                       busy;

  brk_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH(2 * RING_W + 1)
  ) u_ring (
      .clk    (clk),
      .wr_en  (1'b0),
      .wr_addr('0),
      .wr_data('0),
      .rd_en  (ring_rd_en),
      .rd_addr(ring_rd_addr),
      .rd_data(ring_rd_data)
  );

  brk_stft #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .hop_evt_valid (hop_evt_valid),
      .hop_evt_start (1'b0),
      .hop_evt_cfg   (hop_evt_cfg),
      .bf_hop_valid  (bf_hop_valid),
      .bf_hop_hop    (bf_hop_hop),
      .bf_hop_clip   (bf_hop_clip),
      .bf_slot_info  (bf_slot_info),
      .ring_rd_en    (ring_rd_en),
      .ring_rd_addr  (ring_rd_addr),
      .ring_rd_data  (ring_rd_data),
      .read_done     (read_done),
      .col_bin_valid (col_bin_valid),
      .col_bin_data  (col_bin_data),
      .col_bin_index (col_bin_index),
      .col_done_valid(col_done_valid),
      .col_info      (col_info),
      .col_rd_en     (col_rd_en),
      .col_rd_bank   (col_rd_bank),
      .col_rd_addr   (col_rd_addr),
      .col_rd_data   (col_rd_data),
      .col_release   (col_release),
      .busy          (busy)
  );

  // Expected columns
  string                    vector_dir;
  int                       num_hops;
  int                       num_columns;
  reg     [ COL_INFO_W-3:0] expect_info      [$];
  reg     [BIN_POWER_W-1:0] expect_bins      [$] [STFT_N];
  int                       errors = 0;
  int                       actual_fd = 0;
  int                       columns_seen = 0;
  int                       columns_read = 0;
  int                       reads_done = 0;
  longint                   cycle = 0;
  longint                   cycle_limit;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  // Read the expected file
  task automatic load_expected();
    int fd;
    int code;
    reg [31:0] field[12];
    fd = $fopen({vector_dir, "/stft_expected.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stft_expected.txt", vector_dir);
    num_columns = 0;
    while (!$feof(
        fd
    )) begin
      reg [ COL_INFO_W-3:0] info;
      reg [BIN_POWER_W-1:0] column_bins[STFT_N];
      code = $fscanf(fd, "%h", field[0]);
      if (code != 1) break;
      for (int i = 1; i < 12; i++) code = $fscanf(fd, "%h", field[i]);
      for (int k = 0; k < STFT_N; k++) code = $fscanf(fd, "%h", column_bins[k]);
      info = '0;
      info[CI_HOP_LSB+:32] = field[0];
      info[CI_SLOT_LSB+:4] = field[1][3:0];
      info[CI_GEN_LSB+:8] = field[2][7:0];
      info[CI_LIVE] = field[3][0];
      info[CI_MANUAL] = field[4][0];
      info[CI_VALID] = field[5][0];
      info[CI_SCALE_LSB+:SCALE_W] = field[6][SCALE_W-1:0];
      info[CI_GAPS_LSB+:8] = field[7][7:0];
      info[CI_RANGE_LSB+:8] = field[8][7:0];
      info[CI_ANGLE_LSB+:4] = field[9][3:0];
      info[CI_SPAN_LSB+:4] = field[10][3:0];
      info[CI_CLIP_LSB+:4] = field[11][3:0];
      expect_info.push_back(info);
      expect_bins.push_back(column_bins);
      num_columns++;
    end
    $fclose(fd);
  endtask

  // Drive the hops
  initial begin
    int fd;
    int code;
    reg [31:0] value;
    reg [31:0] hop;
    reg [31:0] clip;
    reg [31:0] gap_limit;
    reg [HOP_CFG_W-1:0] cfg;
    reg [31:0] field[8];
    reg [31:0] gap;
    reg [31:0] re;
    reg [31:0] im;
    if (!$value$plusargs("vectors=%s", vector_dir)) $fatal(1, "give +vectors=DIR");
    load_expected();
    actual_fd = $fopen({vector_dir, "/stft_actual.txt"}, "w");
    if (actual_fd == 0) $fatal(1, "cannot write %s/stft_actual.txt", vector_dir);
    fd = $fopen({vector_dir, "/stft_in.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stft_in.txt", vector_dir);
    code = $fscanf(fd, "%d", num_hops);
    cycle_limit = longint'(num_hops) * CYCLES_PER_HOP + 2000;
    $display("tb_stft: %0d slots, %0d hops, %0d columns", NUM_SLOTS, num_hops, num_columns);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    for (int h = 0; h < num_hops; h++) begin
      code = $fscanf(fd, "%h %h %h", hop, clip, gap_limit);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        reg [SLOT_INFO_W-1:0] info;
        for (int i = 0; i < 7; i++) code = $fscanf(fd, "%h", field[i]);
        info = '0;
        info[SI_LIVE] = field[0][0];
        info[SI_MANUAL] = field[1][0];
        info[SI_GEN_LSB+:8] = field[2][7:0];
        info[SI_RANGE_LSB+:8] = field[3][7:0];
        info[SI_SPAN_LSB+:4] = field[4][3:0];
        info[SI_ANGLE_LSB+:4] = field[5][3:0];
        info[SI_FILL_LSB+:8] = field[6][7:0];
        bf_slot_info[s*SLOT_INFO_W+:SLOT_INFO_W] <= info;
      end
      // Load the rings through the back door once the previous hop is read
      for (int address = 0; address < RING_DEPTH; address++) begin
        code = $fscanf(fd, "%h %h %h", gap, re, im);
        u_ring.g_model.mem[address] = {gap[0], im[RING_W-1:0], re[RING_W-1:0]};
      end
      // Hop-end event with the hop's gap limit, then the beamformer's hand-off
      cfg = '0;
      cfg[HC_GAP_LIM_LSB+:8] = gap_limit[7:0];
      hop_evt_cfg   <= cfg;
      hop_evt_valid <= 1'b1;
      @(posedge clk);
      hop_evt_valid <= 1'b0;
      hop_evt_cfg   <= '1;
      repeat ($urandom_range(0, 3)) @(posedge clk);
      bf_hop_valid <= 1'b1;
      bf_hop_hop   <= hop;
      bf_hop_clip  <= clip[3:0];
      @(posedge clk);
      bf_hop_valid <= 1'b0;
      bf_slot_info <= '1;
      bf_hop_hop   <= '1;
      do @(posedge clk); while (!read_done);
      reads_done++;
      $display("tb_stft: hop %0d read at cycle %0d", h, cycle);
      if ($urandom_range(0, 2) == 0) repeat (int'($urandom_range(1, 600))) @(posedge clk);
    end
    $fclose(fd);
  end

  // Check the bin stream of each column
  reg [BIN_POWER_W-1:0] stream_bins        [STFT_N];
  bit                   stream_seen        [STFT_N];
  int                   stream_count = 0;
  reg [            1:0] expect_bank = 2'd0;
  int                   read_queue         [     $];
  reg [            1:0] bank_queue         [     $];

  always @(posedge clk) begin
    if (rst_n && col_done_valid) begin
      int n;
      n = columns_seen;
      if (n >= num_columns) begin
        fail("more columns than expected");
      end else begin
        if (stream_count != STFT_N)
          fail($sformatf("column %0d streamed %0d bins", n, stream_count));
        if (col_info[COL_INFO_W-3:0] !== expect_info[n]) begin
          fail($sformatf(
               "column %0d info %h, expected %h", n, col_info[COL_INFO_W-3:0], expect_info[n]));
        end
        if (col_info[CI_BANK_LSB+:2] !== expect_bank)
          fail($sformatf("column %0d in bank %0d", n, col_info[CI_BANK_LSB+:2]));
        for (int k = 0; k < STFT_N; k++) begin
          if (stream_bins[k] !== expect_bins[n][k]) begin
            fail($sformatf(
                 "column %0d (hop %0h slot %0d) bin %0d is %0h, expected %0h",
                 n,
                 expect_info[n][CI_HOP_LSB+:32],
                 expect_info[n][CI_SLOT_LSB+:4],
                 k,
                 stream_bins[k],
                 expect_bins[n][k]
                 ));
          end
        end
        // Keep the streamed column for the float64 check
        $fwrite(actual_fd, "%0h %0h %0h", col_info[CI_HOP_LSB+:32], col_info[CI_SLOT_LSB+:4],
                col_info[CI_SCALE_LSB+:SCALE_W]);
        for (int k = 0; k < STFT_N; k++) $fwrite(actual_fd, " %0h", stream_bins[k]);
        $fwrite(actual_fd, "\n");
        read_queue.push_back(n);
        bank_queue.push_back(col_info[CI_BANK_LSB+:2]);
      end
      expect_bank = (expect_bank == 2'd2) ? 2'd0 : expect_bank + 2'd1;
      columns_seen++;
      stream_count = 0;
      for (int k = 0; k < STFT_N; k++) stream_seen[k] = 1'b0;
      if (columns_seen % NUM_SLOTS == 0)
        $display("tb_stft: %0d columns checked at cycle %0d", columns_seen, cycle);
    end
    if (rst_n && col_bin_valid) begin
      if (stream_seen[col_bin_index]) fail($sformatf("bin %0d streamed twice", col_bin_index));
      stream_seen[col_bin_index] = 1'b1;
      stream_bins[col_bin_index] = col_bin_data;
      stream_count++;
    end
  end

  // Read each column back from its bank, as the feature pass does, then release it
  int read_column;
  reg [2:0] check_valid = '0;
  reg [STFT_LOG2-1:0] check_addr[3];
  int check_column[3];
  int check_column_next;

  longint done_queue[$];

  always @(posedge clk)
    if (rst_n && col_done_valid)
      done_queue.push_back(cycle + longint'($urandom_range(0, 40)));

  initial begin
    reg [1:0] bank;
    bit reading;
    bit release_next;
    int k;
    reading = 0;
    release_next = 0;
    k = 0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      col_release <= release_next;
      if (release_next) columns_read++;
      release_next = 0;
      if (!reading && read_queue.size() != 0 && done_queue.size() != 0 && cycle >= done_queue[0]) begin
        void'(done_queue.pop_front());
        read_column = read_queue.pop_front();
        bank = bank_queue.pop_front();
        reading = 1;
        k = 0;
      end
      if (reading) begin
        col_rd_en <= 1'b1;
        col_rd_bank <= bank;
        col_rd_addr <= k[STFT_LOG2-1:0];
        check_column_next <= read_column;
        if (k == STFT_N - 1) begin
          reading = 0;
          release_next = 1;
        end
        k++;
      end else begin
        col_rd_en <= 1'b0;
      end
    end
  end

  // Compare read data two cycles after each request
  always @(posedge clk) begin
    check_valid <= {check_valid[1:0], col_rd_en};
    check_addr[0] <= col_rd_addr;
    check_addr[1] <= check_addr[0];
    check_column[0] <= check_column_next;
    check_column[1] <= check_column[0];
    if (check_valid[1] && col_rd_data !== expect_bins[check_column[1]][check_addr[1]]) begin
      fail($sformatf(
           "column %0d address %0d reads %0h, expected %0h",
           check_column[1],
           check_addr[1],
           col_rd_data,
           expect_bins[check_column[1]][check_addr[1]]
           ));
    end
  end

  // Finish, or stop at the cycle budget
  initial begin
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (cycle > cycle_limit && cycle_limit > 0) begin
        $error("tb_stft: cycle budget of %0d reached with %0d of %0d columns", cycle_limit,
               columns_seen, num_columns);
        $display("tb_stft: FAIL");
        $finish;
      end
      if (num_columns > 0 && columns_read == num_columns && !busy && check_valid == 3'b000) begin
        repeat (20) @(posedge clk);
        if (columns_seen != num_columns) fail("extra columns at the end");
        if (reads_done != num_hops) fail("read_done count differs from the hop count");
        $fclose(actual_fd);
        if (errors == 0) $display("tb_stft: PASS (%0d columns)", columns_seen);
        else begin
          $error("tb_stft: %0d errors", errors);
          $display("tb_stft: FAIL");
        end
        $finish;
      end
    end
  end

endmodule
