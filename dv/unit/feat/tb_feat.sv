// Feature unit testbench

module tb_feat;

  parameter NUM_TX = 2;
  parameter SAMPLES_PER_RAMP = 512;
  parameter NUM_SLOTS = 8;

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam CYCLES_PER_COLUMN = 400;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  reg                    hop_evt_valid = 1'b0;
  reg  [  HOP_CFG_W-1:0] hop_evt_cfg = '0;
  reg                    col_bin_valid = 1'b0;
  reg  [BIN_POWER_W-1:0] col_bin_data = '0;
  reg  [  STFT_LOG2-1:0] col_bin_index = '0;
  reg                    col_done_valid = 1'b0;
  reg  [ COL_INFO_W-1:0] col_info = '0;
  wire                   col_rd_en;
  wire [            1:0] col_rd_bank;
  wire [  STFT_LOG2-1:0] col_rd_addr;
  wire [BIN_POWER_W-1:0] col_rd_data;
  wire                   col_release;
  wire                   feat_valid;
  wire [     FEAT_W-1:0] feat_data;
  wire                   cen_valid;
  wire [            3:0] cen_slot;
  wire [      GEN_W-1:0] cen_gen;
  wire [            7:0] cen_value;
  wire                   cen_done;
  wire                   m_axis_spec_tvalid;
  reg                    m_axis_spec_tready = 1'b0;
  wire [           31:0] m_axis_spec_tdata;
  wire                   m_axis_spec_tlast;
  wire                   spec_drop;
  wire                   busy;
  reg  [            1:0] write_bank = 2'd0;

  brk_ram_1r1w #(
      .DEPTH(3 * STFT_N),
      .WIDTH(BIN_POWER_W)
  ) u_columns (
      .clk    (clk),
      .wr_en  (col_bin_valid),
      .wr_addr({write_bank, col_bin_index}),
      .wr_data(col_bin_data),
      .rd_en  (col_rd_en),
      .rd_addr({col_rd_bank, col_rd_addr}),
      .rd_data(col_rd_data)
  );

  brk_feat #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .run_start         (1'b0),
      .hop_evt_valid     (hop_evt_valid),
      .hop_evt_start     (1'b0),
      .hop_evt_cfg       (hop_evt_cfg),
      .col_bin_valid     (col_bin_valid),
      .col_bin_data      (col_bin_data),
      .col_bin_index     (col_bin_index),
      .col_done_valid    (col_done_valid),
      .col_info          (col_info),
      .col_rd_en         (col_rd_en),
      .col_rd_bank       (col_rd_bank),
      .col_rd_addr       (col_rd_addr),
      .col_rd_data       (col_rd_data),
      .col_release       (col_release),
      .feat_valid        (feat_valid),
      .feat_data         (feat_data),
      .cen_valid         (cen_valid),
      .cen_slot          (cen_slot),
      .cen_gen           (cen_gen),
      .cen_value         (cen_value),
      .cen_done          (cen_done),
      .m_axis_spec_tvalid(m_axis_spec_tvalid),
      .m_axis_spec_tready(m_axis_spec_tready),
      .m_axis_spec_tdata (m_axis_spec_tdata),
      .m_axis_spec_tlast (m_axis_spec_tlast),
      .spec_drop         (spec_drop),
      .busy              (busy)
  );

  // Expected results
  string               vector_dir;
  int                  num_hops;
  int                  num_slots_file;
  reg     [FEAT_W-1:0] expect_feat      [$];
  int                  expect_cent      [$];
  int                  expect_cent_slot [$];
  int                  expect_cent_gen  [$];
  reg     [      31:0] expect_stream    [$] [SPEC_BEATS];
  int                  errors = 0;
  longint              cycle = 0;
  longint              cycle_limit = 0;
  bit                  driving_done = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic load_expected();
    int fd;
    int code;
    reg [FEAT_W-1:0] word;
    string text;
    reg [31:0] beat[SPEC_BEATS];
    fd = $fopen({vector_dir, "/feat_expected.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/feat_expected.txt", vector_dir);
    while ($fscanf(fd, "%h", word) == 1) expect_feat.push_back(word);
    $fclose(fd);
    fd = $fopen({vector_dir, "/feat_centroid.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/feat_centroid.txt", vector_dir);
    for (int n = 0; n < expect_feat.size(); n++) begin
      code = $fscanf(fd, "%s", text);
      if (text != "-") begin
        expect_cent.push_back(text.atohex());
        expect_cent_slot.push_back(expect_feat[n][FT_SLOT_LSB+:4]);
        expect_cent_gen.push_back(expect_feat[n][FT_GEN_LSB+:8]);
      end
    end
    $fclose(fd);
    fd = $fopen({vector_dir, "/feat_stream.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/feat_stream.txt", vector_dir);
    while ($fscanf(
        fd, "%h", beat[0]
    ) == 1) begin
      for (int b = 1; b < SPEC_BEATS; b++) code = $fscanf(fd, "%h", beat[b]);
      expect_stream.push_back(beat);
    end
    $fclose(fd);
  endtask

  function automatic int bit_reverse(int value);
    int result = 0;
    for (int b = 0; b < STFT_LOG2; b++) result |= ((value >> b) & 1) << (STFT_LOG2 - 1 - b);
    return result;
  endfunction

  // Bank ownership as the column engine keeps it
  int banks_used = 0;
  int stalls = 0;

  always @(posedge clk) begin
    if (rst_n && col_release) banks_used--;
  end

  // Drive the hops as the column engine does: bit-reversed bins, then the done pulse
  initial begin
    int fd;
    int code;
    reg [31:0] band[4];
    reg [31:0] floor_code;
    reg [HOP_CFG_W-1:0] cfg;
    reg [31:0] field[12];
    reg [BIN_POWER_W-1:0] column_bins[STFT_N];
    if (!$value$plusargs("vectors=%s", vector_dir)) $fatal(1, "give +vectors=DIR");
    load_expected();
    fd = $fopen({vector_dir, "/feat_in.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/feat_in.txt", vector_dir);
    code = $fscanf(fd, "%d %d", num_hops, num_slots_file);
    if (num_slots_file != NUM_SLOTS) $fatal(1, "vectors are for %0d slots", num_slots_file);
    cycle_limit = longint'(num_hops) * NUM_SLOTS * CYCLES_PER_COLUMN + 20000;
    $display("tb_feat: %0d slots, %0d hops, %0d columns, %0d live", NUM_SLOTS, num_hops,
             expect_feat.size(), expect_stream.size());
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    for (int h = 0; h < num_hops; h++) begin
      code = $fscanf(fd, "%h %h %h %h %h", band[0], band[1], band[2], band[3], floor_code);
      cfg = '0;
      cfg[HC_B0_LO_LSB+:8] = band[0][7:0];
      cfg[HC_B0_HI_LSB+:8] = band[1][7:0];
      cfg[HC_B1_LO_LSB+:8] = band[2][7:0];
      cfg[HC_B1_HI_LSB+:8] = band[3][7:0];
      cfg[HC_FLOOR_LSB+:16] = floor_code[15:0];
      hop_evt_cfg   <= cfg;
      hop_evt_valid <= 1'b1;
      @(posedge clk);
      hop_evt_valid <= 1'b0;
      hop_evt_cfg   <= '1;
      repeat ($urandom_range(1, 30)) @(posedge clk);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        reg [COL_INFO_W-1:0] info;
        for (int i = 0; i < 12; i++) code = $fscanf(fd, "%h", field[i]);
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
        info[CI_BANK_LSB+:2] = write_bank;
        // The column engine never waits, so a bank still held is a pace failure
        while (banks_used >= 3) begin
          stalls++;
          @(posedge clk);
        end
        banks_used++;
        for (int p = 0; p < STFT_N; p++) begin
          int k;
          k = bit_reverse(p);
          col_bin_valid <= 1'b1;
          col_bin_index <= k[STFT_LOG2-1:0];
          col_bin_data  <= column_bins[k];
          if (p == 0) col_done_valid <= 1'b0;
          @(posedge clk);
        end
        col_bin_valid <= 1'b0;
        col_done_valid <= 1'b1;
        col_info <= info;
        write_bank <= (write_bank == 2'd2) ? 2'd0 : write_bank + 2'd1;
        @(posedge clk);
        col_done_valid <= 1'b0;
      end
      if ($urandom_range(0, 3) != 0) repeat ($urandom_range(1, 1500)) @(posedge clk);
    end
    $fclose(fd);
    driving_done = 1;
  end

  // Sink: phases of steady, sparse and stalled ready
  bit sink_flush = 0;

  initial begin
    int mode;
    int stall_cycles;
    wait (rst_n);
    // Hold the sink off at the start to fill the FIFO and force drops
    if ($value$plusargs("stall_cycles=%d", stall_cycles)) begin
      $display("tb_feat: sink stalled for %0d cycles", stall_cycles);
      m_axis_spec_tready <= 1'b0;
      repeat (stall_cycles) @(posedge clk);
    end
    forever begin
      mode = $urandom_range(0, 9);
      repeat ($urandom_range(
          200, 3000
      )) begin
        @(posedge clk);
        if (sink_flush) m_axis_spec_tready <= 1'b1;
        else if (mode < 4) m_axis_spec_tready <= ($urandom_range(0, 9) != 0);
        else if (mode < 7) m_axis_spec_tready <= ($urandom_range(0, 3) == 0);
        else m_axis_spec_tready <= 1'b0;
      end
    end
  end

  // Feature sets, centroids and hop ends
  int feat_count = 0;
  int cent_count = 0;
  int cen_done_count = 0;
  bit last_slot_seen = 0;

  always @(posedge clk) begin
    if (rst_n && feat_valid) begin
      if (feat_count >= expect_feat.size()) fail("more feature sets than columns");
      else if (feat_data !== expect_feat[feat_count]) begin
        fail($sformatf(
             "feature set %0d is %h, expected %h", feat_count, feat_data, expect_feat[feat_count]));
      end
      last_slot_seen = (feat_data[FT_SLOT_LSB+:4] == NUM_SLOTS - 1);
      feat_count++;
      if (feat_count % (4 * NUM_SLOTS) == 0)
        $display("tb_feat: %0d feature sets checked at cycle %0d", feat_count, cycle);
    end
    if (rst_n && cen_valid) begin
      if (cent_count >= expect_cent.size()) fail("more centroids than valid columns");
      else if (cen_value !== expect_cent[cent_count][7:0] || cen_slot !== expect_cent_slot[cent_count][3:0] ||
               cen_gen !== expect_cent_gen[cent_count][7:0]) begin
        fail($sformatf(
             "centroid %0d is slot %0d gen %0d value %0d, expected slot %0d gen %0d value %0d",
             cent_count,
             cen_slot,
             cen_gen,
             $signed(
                 cen_value
             ),
             expect_cent_slot[cent_count],
             expect_cent_gen[cent_count],
             $signed(
                 expect_cent[cent_count][7:0]
             )
             ));
      end
      cent_count++;
    end
    if (rst_n && cen_done) begin
      if (!last_slot_seen) fail("cen_done before the last slot of the hop");
      last_slot_seen = 0;
      cen_done_count++;
    end
  end

  // Stream columns, matched in order against the live columns, skipping dropped ones
  reg [31:0] beats[SPEC_BEATS];
  int beat_count = 0;
  int stream_next = 0;
  int received = 0;
  int skipped = 0;
  int drops = 0;

  always @(posedge clk) begin
    if (rst_n && spec_drop) drops++;
    if (rst_n && m_axis_spec_tvalid && m_axis_spec_tready) begin
      if (beat_count < SPEC_BEATS) beats[beat_count] = m_axis_spec_tdata;
      if (m_axis_spec_tlast != (beat_count == SPEC_BEATS - 1))
        fail($sformatf("tlast on beat %0d", beat_count));
      beat_count++;
      if (m_axis_spec_tlast) begin
        int found;
        found = -1;
        for (int n = stream_next; n < expect_stream.size() && found < 0; n++) begin
          if (expect_stream[n][0] == beats[0] && expect_stream[n][1] == beats[1]) found = n;
        end
        if (found < 0)
          fail($sformatf(
               "stream column hop %h header %h is not an expected live column", beats[0], beats[1]
               ));
        else begin
          skipped += found - stream_next;
          for (int b = 0; b < SPEC_BEATS; b++) begin
            if (beats[b] !== expect_stream[found][b]) begin
              fail($sformatf(
                   "stream column %0d beat %0d is %h, expected %h",
                   found,
                   b,
                   beats[b],
                   expect_stream[found][b]
                   ));
            end
          end
          stream_next = found + 1;
        end
        received++;
        beat_count = 0;
      end
    end
  end

  // Finish when everything has drained, or stop at the cycle budget
  initial begin
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (cycle_limit > 0 && cycle > cycle_limit) begin
        $error("tb_feat: cycle budget of %0d reached with %0d of %0d feature sets", cycle_limit,
               feat_count, expect_feat.size());
        $display("tb_feat: FAIL");
        $finish;
      end
      if (driving_done && !busy && !sink_flush) sink_flush = 1;
      if (driving_done && !busy && sink_flush && !m_axis_spec_tvalid) begin
        repeat (50) @(posedge clk);
        if (m_axis_spec_tvalid) continue;
        skipped += expect_stream.size() - stream_next;
        $display(
            "tb_feat: %0d feature sets, %0d centroids, %0d hop ends, %0d columns streamed, %0d dropped",
            feat_count, cent_count, cen_done_count, received, drops);
        if (feat_count != expect_feat.size())
          fail("feature set count differs from the column count");
        if (cent_count != expect_cent.size())
          fail("centroid count differs from the valid column count");
        if (cen_done_count != num_hops) fail("cen_done count differs from the hop count");
        if (skipped != drops)
          fail($sformatf("%0d live columns missing but %0d drops reported", skipped, drops));
        if (beat_count != 0) fail("stream ends inside a column");
        if (stalls != 0) fail($sformatf("column writes waited %0d cycles for a bank", stalls));
        if ($test$plusargs("expect_drops") && drops == 0) fail("the stalled sink forced no drop");
        if (errors == 0) $display("tb_feat: PASS");
        else begin
          $error("tb_feat: %0d errors", errors);
          $display("tb_feat: FAIL");
        end
        $finish;
      end
    end
  end

endmodule
