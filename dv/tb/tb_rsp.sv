// Bracken-RSP top-level testbench

`timescale 1ns / 1ps

module tb_rsp #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
);

  localparam NUM_CH      = 4 * NUM_TX;
  localparam NUM_BINS    = SAMPLES_PER_RAMP / 2;
  localparam BIN_W       = $clog2(NUM_BINS);
  localparam CV_AW       = $clog2(NUM_CH) + BIN_W;
  localparam RING_AW     = $clog2(NUM_SLOTS) + 7;
  localparam L_DEC       = 6 * SAMPLES_PER_RAMP + 192 * NUM_SLOTS + 512;
  localparam CHIRP_MIN   = 4 * SAMPLES_PER_RAMP;
  localparam CHIRP_MAX   = 4 * SAMPLES_PER_RAMP + 100;
  localparam CHIRP_GOAL  = (NUM_TX == 2) ? 2600 : 1500;
  localparam DEC_GOAL    = (NUM_TX == 2) ? 8000 : 3200;
  localparam QUIET       = 3000;
  localparam HP_SETTLE   = 64;
  localparam SHOW        = 4;
  localparam [31:0] ID_VALUE = 32'h4252_4B52;

  typedef string fields_t[$];

  // Clock, reset and DUT ports
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        adc_valid = 1'b0;
  logic [47:0] adc_data = '0;
  logic        adc_ramp_start = 1'b0;
  logic        adc_tx_index = 1'b0;
  logic [11:0] paddr = '0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        evt_tvalid;
  logic        evt_tready = 1'b1;
  logic [63:0] evt_tdata;
  logic        evt_tlast;
  logic        spec_tvalid;
  logic        spec_tready = 1'b1;
  logic [31:0] spec_tdata;
  logic        spec_tlast;
  logic        irq;

  always #1 clk = ~clk;

  brk_rsp #(
      .NUM_TX(NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS(NUM_SLOTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_data(adc_data),
      .adc_ramp_start(adc_ramp_start),
      .adc_tx_index(adc_tx_index),
      .s_apb_paddr(paddr),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(3'b000),
      .s_apb_prdata(prdata),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr),
      .m_axis_evt_tvalid(evt_tvalid),
      .m_axis_evt_tready(evt_tready),
      .m_axis_evt_tdata(evt_tdata),
      .m_axis_evt_tlast(evt_tlast),
      .m_axis_spec_tvalid(spec_tvalid),
      .m_axis_spec_tready(spec_tready),
      .m_axis_spec_tdata(spec_tdata),
      .m_axis_spec_tlast(spec_tlast),
      .irq(irq)
  );

  // Cycle bookkeeping: period p follows edge p, cycle = p - origin
  longint edge_count = 0;
  longint origin = 64'sh3FFF_FFFF_FFFF_FFFF;
  longint last_output = 0;
  int     errors = 0;
  bit     finished = 1'b0;

  always @(posedge clk) edge_count <= edge_count + 1;

  // Case settings
  string  case_dir;
  string  settings[string];
  longint budget;
  longint stimulus_end;
  longint reset_at = -1;
  longint evt_stall_until = -1;
  longint spec_stall_until = -1;
  int     evt_ready_pct = 100;
  int     spec_ready_pct = 100;
  longint evt_stalls[$];
  longint spec_stalls[$];
  bit     idle_x = 1'b0;

  // Stimulus queues
  longint adc_cycle[$];
  byte    adc_kind[$];
  logic [47:0] adc_word[$];
  int     adc_next = 0;
  longint apb_cycle[$];
  logic [11:0] apb_addr[$];
  logic [31:0] apb_data[$];
  int     apb_next = 0;

  // Expected lines by stream
  string  exp_records[$];
  string  exp_columns[$];
  string  exp_ring[$];
  string  exp_cv[$];
  string  exp_hp[$];
  string  exp_chirps[$];
  string  exp_timing[$];
  string  exp_status[$];
  int     mismatches[string];
  int     matched[string];
  int     covered[string];

  // Output files
  int fd_records, fd_columns, fd_ring, fd_cv, fd_hp, fd_chirps, fd_timing;

  // ------------------------------------------------------------------
  // Text helpers

  function automatic string trim(string text);
    int last = text.len() - 1;
    while (last >= 0 && (text[last] == "\n" || text[last] == "\r" || text[last] == " "))
      last--;
    return (last < 0) ? "" : text.substr(0, last);
  endfunction

  function automatic fields_t split(string text);
    fields_t result;
    string word = "";
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == " ") begin
        if (word.len() > 0) result.push_back(word);
        word = "";
      end else begin
        word = {word, string'(text[i])};
      end
    end
    if (word.len() > 0) result.push_back(word);
    return result;
  endfunction

  task automatic load_lines(string name, inout string lines[$], input bit required);
    int    fd;
    string line;
    fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) begin
      if (required) begin
        $display("ERROR: cannot open %s/%s", case_dir, name);
        errors++;
      end
      return;
    end
    while ($fgets(line, fd) > 0) begin
      line = trim(line);
      if (line.len() > 0 && line[0] != "#") lines.push_back(line);
    end
    $fclose(fd);
  endtask

  // Compare one produced line with the head of its expected queue
  task automatic score(input string stream, ref string expected[$], input string actual,
                       input int fd, input int skip_field = -1);
    fields_t want, got;
    int shown = 0;
    bit same;
    $fdisplay(fd, "%s", actual);
    last_output = edge_count;
    if (expected.size() == 0) begin
      mismatches[stream]++;
      errors++;
      if (mismatches[stream] <= SHOW)
        $display("ERROR: %s: unexpected item at cycle %0d: %s", stream, edge_count - origin, actual);
      return;
    end
    want = split(expected[0]);
    got = split(actual);
    same = (want.size() == got.size());
    for (int i = 0; same && i < want.size(); i++)
      if (i != skip_field && want[i] != got[i]) same = 1'b0;
    if (same) begin
      matched[stream]++;
    end else begin
      mismatches[stream]++;
      errors++;
      if (mismatches[stream] <= SHOW) begin
        $display("ERROR: %s item %0d differs at cycle %0d (%0d fields expected, %0d seen)",
                 stream, (matched.exists(stream) ? matched[stream] : 0) + mismatches[stream] - 1,
                 edge_count - origin,
                 want.size(), got.size());
        for (int i = 0; i < want.size() && i < got.size() && shown < 8; i++)
          if (i != skip_field && want[i] != got[i]) begin
            $display("  field %0d: expected %s, seen %s", i, want[i], got[i]);
            shown++;
          end
      end
    end
    void'(expected.pop_front());
  endtask

  // ------------------------------------------------------------------
  // Case files

  task automatic read_case();
    int    fd;
    string line, key, value;
    fields_t words;
    fd = $fopen({case_dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/case.txt", case_dir);
    while ($fgets(line, fd) > 0) begin
      words = split(trim(line));
      if (words.size() >= 2) settings[words[0]] = words[1];

      // Read stall windows as pairs of first and end cycle
      if (words.size() >= 3 && (words[0] == "evt_stalls" || words[0] == "spec_stalls")) begin
        if (words.size() % 2 != 1) $fatal(1, "%s needs pairs of cycles", words[0]);
        for (int i = 1; i < words.size(); i++) begin
          if (words[0] == "evt_stalls") evt_stalls.push_back(words[i].atoi());
          else spec_stalls.push_back(words[i].atoi());
        end
      end
    end
    $fclose(fd);
    budget = settings.exists("budget") ? settings["budget"].atoi() : 1000000;
    stimulus_end = settings.exists("end") ? settings["end"].atoi() : 0;
    if (settings.exists("reset_at")) reset_at = settings["reset_at"].atoi();
    if (settings.exists("busy_bound")) begin
      busy_bound = settings["busy_bound"].atoi();
      stop_cycle = stimulus_end;
      poll_phase = POLL_WAIT;
    end
    if (settings.exists("evt_stall_until")) evt_stall_until = settings["evt_stall_until"].atoi();
    if (settings.exists("spec_stall_until")) spec_stall_until = settings["spec_stall_until"].atoi();
    if (settings.exists("evt_backpressure")) evt_ready_pct = 50;
    if (settings.exists("spec_backpressure")) spec_ready_pct = 50;
    if (settings.exists("adc_idle")) idle_x = (settings["adc_idle"] == "x");
    if (settings.exists("build")) begin
      if ((settings["build"] == "small") != (NUM_TX == 1))
        $fatal(1, "case is for the %s build", settings["build"]);
    end
  endtask

  task automatic read_adc();
    int     fd;
    string  line;
    longint cycle;
    int     tx, count;
    logic [11:0] lane0, lane1, lane2, lane3;
    fd = $fopen({case_dir, "/adc.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/adc.txt", case_dir);
    while ($fgets(line, fd) > 0) begin
      if (line[0] == "S") begin
        count = $sscanf(line, "S %d %d", cycle, tx);
        adc_cycle.push_back(cycle);
        adc_kind.push_back("S");
        adc_word.push_back({47'd0, tx[0]});
      end else if (line[0] == "D") begin
        count = $sscanf(line, "D %d %h %h %h %h", cycle, lane0, lane1, lane2, lane3);
        if (count != 5) $fatal(1, "bad ADC line: %s", line);
        adc_cycle.push_back(cycle);
        adc_kind.push_back("D");
        adc_word.push_back({lane3, lane2, lane1, lane0});
      end else if (line[0] == "E") begin
        count = $sscanf(line, "E %d", cycle);
      end
    end
    $fclose(fd);
  endtask

  task automatic read_apb(inout longint pre_cycle[$], inout logic [11:0] pre_addr[$],
                          inout logic [31:0] pre_data[$]);
    int     fd, count;
    string  line;
    longint cycle;
    logic [11:0] addr;
    logic [31:0] data;
    fd = $fopen({case_dir, "/apb.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/apb.txt", case_dir);
    while ($fgets(line, fd) > 0) begin
      count = $sscanf(line, "%d %h %h", cycle, addr, data);
      if (count != 3) continue;
      if (cycle < 0) begin
        pre_cycle.push_back(cycle);
        pre_addr.push_back(addr);
        pre_data.push_back(data);
      end else begin
        apb_cycle.push_back(cycle);
        apb_addr.push_back(addr);
        apb_data.push_back(data);
      end
    end
    $fclose(fd);
  endtask

  // ------------------------------------------------------------------
  // Read PWDATA that changes from setup to access (+read_pwdata_change=SEED)

  bit          read_pwdata_change = 1'b0;
  bit          read_pwdata_pending = 1'b0;
  logic [31:0] read_pwdata_state = 32'd1;
  logic [31:0] read_pwdata_access;

  // Strobes are low in reads under the option, as APB4 requires
  assign pstrb = (read_pwdata_change && !pwrite) ? 4'h0 : 4'hF;

  // Seed the generator. It is kept apart from $urandom so that the option
  // moves no other random stream, and its state is kept odd because
  // xorshift never leaves zero.
  task automatic seed_read_pwdata();
    int seed;
    if ($value$plusargs("read_pwdata_change=%d", seed)) begin
      read_pwdata_change = 1'b1;
      read_pwdata_state = {seed[30:0], 1'b1};
      $display("tb: reads drive a new PWDATA in the access phase, seed %0d", seed);
    end
  endtask

  // Step the xorshift32 generator
  function automatic logic [31:0] next_read_pwdata();
    read_pwdata_state ^= read_pwdata_state << 13;
    read_pwdata_state ^= read_pwdata_state >> 17;
    read_pwdata_state ^= read_pwdata_state << 5;
    return read_pwdata_state;
  endfunction

  // Drive a read's setup-phase PWDATA and draw its access-phase value. Two
  // successive xorshift outputs always differ.
  task automatic drive_read_pwdata_setup();
    if (!read_pwdata_change) return;
    pwdata <= next_read_pwdata();
    read_pwdata_access = next_read_pwdata();
    read_pwdata_pending = 1'b1;
  endtask

  // Change PWDATA in the access phase of a read set up with the option
  task automatic drive_read_pwdata_access();
    if (!read_pwdata_pending) return;
    pwdata <= read_pwdata_access;
    read_pwdata_pending = 1'b0;
  endtask

  // ------------------------------------------------------------------
  // APB accesses outside the timed run

  task automatic apb_access(input logic [11:0] addr, input logic write,
                            input logic [31:0] data, output logic [31:0] rdata);
    paddr   <= addr;
    pwrite  <= write;
    pwdata  <= data;
    psel    <= 1'b1;
    penable <= 1'b0;
    if (!write) drive_read_pwdata_setup();
    @(posedge clk);
    penable <= 1'b1;
    drive_read_pwdata_access();
    @(posedge clk);
    if (pready !== 1'b1 || pslverr !== 1'b0) begin
      $display("ERROR: APB %s at %03h: pready %b pslverr %b", write ? "write" : "read",
               addr, pready, pslverr);
      errors++;
    end
    rdata   = prdata;
    psel    <= 1'b0;
    penable <= 1'b0;

    // Leave one idle cycle, because Verilator mishandles a select dropped and
    // raised again by two task calls in one time step
    @(posedge clk);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    apb_access(addr, 1'b1, data, unused);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    apb_access(addr, 1'b0, 32'd0, data);
  endtask

  // ------------------------------------------------------------------
  // Register reads at the cycles the model predicts them for

  longint      read_setup[$];
  logic [11:0] read_addr[$];
  logic [31:0] read_mask[$];
  string       exp_reads[$];
  int          read_next = 0;
  int          fd_reads;

  task automatic load_reads();
    fields_t words;
    load_lines("exp_reads.txt", exp_reads, 1'b0);
    foreach (exp_reads[i]) begin
      words = split(exp_reads[i]);
      read_setup.push_back(words[0].atoi());
      read_addr.push_back(words[1].atohex());

      // A fourth field masks the bits that the specification leaves open
      read_mask.push_back((words.size() > 3) ? words[3].atohex() : 32'hFFFF_FFFF);
    end
    fd_reads = $fopen({case_dir, "/act_reads.txt"}, "w");
    if (exp_reads.size() > 0) $display("tb: %0d timed register reads", exp_reads.size());
  endtask

  // Check a read whose access phase just ended, then drive the next one
  task automatic drive_reads(longint cycle);
    if (read_next < read_setup.size() && read_setup[read_next] == cycle - 2) begin
      if (pready !== 1'b1 || pslverr !== 1'b0) begin
        $display("ERROR: timed read of %03h at cycle %0d: pready %b pslverr %b",
                 read_addr[read_next], cycle - 2, pready, pslverr);
        errors++;
      end
      if (read_mask[read_next] == 32'hFFFF_FFFF)
        score("timed reads", exp_reads,
              $sformatf("%0d %03h %08h", cycle - 2, read_addr[read_next], prdata), fd_reads);
      else
        score("timed reads", exp_reads,
              $sformatf("%0d %03h %08h %08h", cycle - 2, read_addr[read_next],
                        prdata & read_mask[read_next], read_mask[read_next]), fd_reads);
      psel    <= 1'b0;
      penable <= 1'b0;
      read_next++;
    end
    if (read_next < read_setup.size()) begin
      if (read_setup[read_next] == cycle) begin
        paddr   <= read_addr[read_next];
        pwrite  <= 1'b0;
        psel    <= 1'b1;
        penable <= 1'b0;
        drive_read_pwdata_setup();
      end else if (read_setup[read_next] == cycle - 1) begin
        penable <= 1'b1;
        drive_read_pwdata_access();
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Timed drive of one cycle, called right after the edge that starts it

  logic [2:0] post_reset_step = 3'd0;

  function automatic bit in_stall(longint cycle, bit column);
    if (column) begin
      for (int i = 0; i + 1 < spec_stalls.size(); i += 2)
        if (cycle >= spec_stalls[i] && cycle < spec_stalls[i+1]) return 1'b1;
    end else begin
      for (int i = 0; i + 1 < evt_stalls.size(); i += 2)
        if (cycle >= evt_stalls[i] && cycle < evt_stalls[i+1]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit ready_now(longint cycle, longint stall_until, int percent, bit stalled);
    if (cycle < stall_until || stalled) return 1'b0;
    if (percent >= 100) return 1'b1;
    return ($urandom_range(99) < percent);
  endfunction

  task automatic drive_cycle(longint cycle);
    // Idle lanes between sample sets
    adc_valid      <= 1'b0;
    adc_ramp_start <= 1'b0;
    adc_data       <= idle_x ? 48'hx : {$urandom, $urandom};

    // Apply the ADC lines of this cycle
    while (adc_next < adc_cycle.size() && adc_cycle[adc_next] <= cycle) begin
      if (adc_cycle[adc_next] < cycle) begin
        $display("ERROR: ADC line for cycle %0d out of order", adc_cycle[adc_next]);
        errors++;
      end else if (adc_kind[adc_next] == "S") begin
        adc_ramp_start <= 1'b1;
        adc_tx_index   <= adc_word[adc_next][0];
      end else begin
        adc_valid <= 1'b1;
        adc_data  <= adc_word[adc_next];
      end
      adc_next++;
    end

    // Finish a timed write whose access phase just ended
    if (apb_next < apb_cycle.size() && apb_cycle[apb_next] == cycle - 1) begin
      if ((pready !== 1'b1 || pslverr !== 1'b0) &&
          (reset_at < 0 || cycle - 1 < reset_at || cycle - 1 >= reset_at + 8)) begin
        $display("ERROR: timed write to %03h at cycle %0d: pready %b pslverr %b",
                 apb_addr[apb_next], cycle - 1, pready, pslverr);
        errors++;
      end
      psel    <= 1'b0;
      penable <= 1'b0;
      apb_next++;
    end

    // Start or continue the next timed write
    if (apb_next < apb_cycle.size()) begin
      if (apb_cycle[apb_next] == cycle + 1) begin
        paddr   <= apb_addr[apb_next];
        pwdata  <= apb_data[apb_next];
        pwrite  <= 1'b1;
        psel    <= 1'b1;
        penable <= 1'b0;
      end else if (apb_cycle[apb_next] == cycle) begin
        penable <= 1'b1;
      end else if (apb_cycle[apb_next] < cycle) begin
        $display("ERROR: timed write at cycle %0d missed", apb_cycle[apb_next]);
        errors++;
        apb_next++;
      end
    end

    // Reset in mid-traffic, then an access in the first cycle after it
    if (reset_at >= 0) begin
      if (cycle == reset_at) begin
        rst_n <= 1'b0;
        $display("tb: reset asserted at cycle %0d", cycle);
      end else if (cycle == reset_at + 8) begin
        rst_n   <= 1'b1;
        paddr   <= 12'h000;
        pwrite  <= 1'b0;
        psel    <= 1'b1;
        penable <= 1'b0;
        drive_read_pwdata_setup();
        post_reset_step <= 3'd1;
      end else if (post_reset_step == 3'd1) begin
        penable <= 1'b1;
        drive_read_pwdata_access();
        post_reset_step <= 3'd2;
      end else if (post_reset_step == 3'd2) begin
        if (pready !== 1'b1 || prdata !== ID_VALUE) begin
          $display("ERROR: read of ID in the first cycle after reset: pready %b data %08h",
                   pready, prdata);
          errors++;
        end else begin
          $display("tb: ID read right after reset returned %08h", prdata);
        end
        psel    <= 1'b0;
        penable <= 1'b0;
        post_reset_step <= 3'd0;
      end
    end

    drive_reads(cycle);

    // Sink readiness
    evt_tready  <= ready_now(cycle, evt_stall_until, evt_ready_pct, in_stall(cycle, 1'b0));
    spec_tready <= ready_now(cycle, spec_stall_until, spec_ready_pct, in_stall(cycle, 1'b1));
  endtask

  // ------------------------------------------------------------------
  // BUSY after the closing stop, then a new start

  typedef enum int {
    POLL_OFF,
    POLL_WAIT,
    POLL_BUSY,
    POLL_START,
    POLL_RUNNING,
    POLL_STOP,
    POLL_DONE
  } poll_phase_t;

  poll_phase_t poll_phase = POLL_OFF;
  longint      busy_bound = -1;
  longint      stop_cycle = -1;
  longint      poll_setup = -1;
  longint      start_cycle = -1;

  // Set up one APB transfer whose setup phase is this cycle
  task automatic poll_transfer(input logic [11:0] addr, input logic write, input logic [31:0] data);
    paddr   <= addr;
    pwrite  <= write;
    pwdata  <= data;
    psel    <= 1'b1;
    penable <= 1'b0;
    if (!write) drive_read_pwdata_setup();
  endtask

  // Step the polling by one cycle. A transfer set up in cycle c is in its
  // access phase in c + 1 and its read data is taken in c + 2, followed by
  // one idle cycle before the next setup.
  task automatic poll_after_stop(longint cycle);
    if (poll_phase == POLL_OFF || poll_phase == POLL_DONE) return;

    // Wait for the stop write to finish
    if (poll_phase == POLL_WAIT) begin
      if (apb_next >= apb_cycle.size() && cycle >= stop_cycle + 2) begin
        poll_phase = POLL_BUSY;
        poll_setup = cycle;
        poll_transfer(12'h014, 1'b0, 32'd0);
      end
      return;
    end
    if (cycle == poll_setup + 1) begin
      penable <= 1'b1;
      drive_read_pwdata_access();
      return;
    end
    if (cycle == poll_setup + 2) begin
      psel    <= 1'b0;
      penable <= 1'b0;
      if (pready !== 1'b1 || pslverr !== 1'b0) begin
        $display("ERROR: STATUS poll at cycle %0d: pready %b pslverr %b", poll_setup, pready,
                 pslverr);
        errors++;
      end
      case (poll_phase)
        POLL_BUSY:
        if (prdata[1] === 1'b0) begin
          $display("tb: BUSY low in the read set up in cycle %0d, %0d cycles after the stop (bound %0d)",
                   poll_setup, poll_setup - stop_cycle, busy_bound);
          poll_phase = POLL_START;
        end else if (poll_setup - stop_cycle > busy_bound) begin
          $display("ERROR: BUSY still high %0d cycles after the stop in cycle %0d (bound %0d)",
                   poll_setup - stop_cycle, stop_cycle, busy_bound);
          errors++;
          poll_phase = POLL_DONE;
        end
        POLL_START: poll_phase = POLL_RUNNING;
        POLL_RUNNING:
        if (prdata[0] === 1'b1) begin
          $display("tb: new run started, RUNNING read in cycle %0d", poll_setup + 1);
          poll_phase = POLL_STOP;
        end else if (poll_setup - start_cycle > 64) begin
          $display("ERROR: RUNNING still low %0d cycles after the start write in cycle %0d",
                   poll_setup - start_cycle, start_cycle);
          errors++;
          poll_phase = POLL_DONE;
        end
        POLL_STOP: poll_phase = POLL_DONE;
        default: ;
      endcase
      return;
    end
    if (cycle == poll_setup + 3) begin
      poll_setup = cycle;
      case (poll_phase)
        POLL_BUSY, POLL_RUNNING: poll_transfer(12'h014, 1'b0, 32'd0);
        POLL_START: begin
          start_cycle = cycle + 1;
          poll_transfer(12'h010, 1'b1, 32'd1);
        end
        POLL_STOP: poll_transfer(12'h010, 1'b1, 32'd0);
        default: ;
      endcase
    end
  endtask

  // ------------------------------------------------------------------
  // Record sink and decision latency

  logic [63:0] record_beats[4];
  int          record_beat = 0;
  bit          record_presented = 1'b0;
  int          hop_beats_left = 0;
  int          record_slot = -1;
  bit          evt_valid_before = 1'b0;
  longint      record_hop = -1;
  bit          record_hop_seen = 1'b0;
  longint      dec_min = 64'sh3FFF_FFFF_FFFF_FFFF;
  longint      dec_max = -1;
  int          dec_exact = 0;

  task automatic check_release(longint hop, longint presented, bit fifo_empty);
    fields_t words;
    longint  t_end, target;
    bit      found = 1'b0;
    while (exp_timing.size() > 0 && !found) begin
      words = split(exp_timing.pop_front());
      if (words[0].atoi() == hop) begin
        found = 1'b1;
        t_end = words[1].atoi();
        target = t_end + L_DEC;

        // A hop released late carries its release cycle as a third field
        if (words.size() > 2) target = words[2].atoi();
      end
    end
    if (!found) begin
      $display("ERROR: records of hop %0d at cycle %0d have no expected hop end", hop, presented);
      errors++;
      return;
    end
    $fdisplay(fd_timing, "%0d %0d", hop, presented - L_DEC);
    if (presented - t_end < dec_min) dec_min = presented - t_end;
    if (presented - t_end > dec_max) dec_max = presented - t_end;
    if (fifo_empty) begin
      dec_exact++;
      if (presented != target) begin
        $display("ERROR: hop %0d records presented at cycle %0d, expected %0d (T_end %0d)",
                 hop, presented, target, t_end);
        errors++;
      end
    end else if (presented < target) begin
      $display("ERROR: hop %0d records presented at cycle %0d, before %0d", hop, presented, target);
      errors++;
    end
  endtask

  // Records the model keeps for the hop at the head of the expected queue
  function automatic int kept_records(longint hop);
    fields_t     words;
    logic [63:0] beat0;
    int          count = 0;
    int          slot_before = -1;
    foreach (exp_records[i]) begin
      words = split(exp_records[i]);
      beat0 = words[0].atohex();
      if (beat0[31:0] != hop[31:0] || int'(beat0[35:32]) <= slot_before) break;
      slot_before = beat0[35:32];
      count++;
    end
    return count;
  endfunction

  task automatic count_record(logic [63:0] beat0, logic [63:0] beat3);
    covered[$sformatf("event state %0d", beat0[46:44])]++;
    if (beat0[47]) covered["record live"]++;
    if (beat0[48]) covered["column valid"]++;
    if (beat0[49]) covered["below floor"]++;
    if (beat0[50]) covered["alarm entered"]++;
    if (beat0[51]) covered["candidate entered"]++;
    if (beat0[52]) covered["released late"]++;
    if (beat3[15:12] != 0) covered["record clip flags"]++;
  endtask

  always @(posedge clk) begin
    longint cycle;
    string  line;
    cycle = edge_count - origin;
    if (!rst_n) begin
      record_beat = 0;
      record_presented = 1'b0;
      evt_valid_before = 1'b0;
      record_hop_seen = 1'b0;
      record_slot = -1;
      hop_beats_left = 0;
    end else begin
      // Note the cycle in which a hop's first record beat is presented
      if (evt_tvalid && record_beat == 0 && !record_presented) begin
        record_presented = 1'b1;
        // A run started again can repeat a hop number, so a slot that does
        // not follow the last one also starts a new hop
        if (!record_hop_seen || evt_tdata[31:0] != record_hop[31:0] ||
            int'(evt_tdata[35:32]) <= record_slot) begin
          record_hop = evt_tdata[31:0];
          record_hop_seen = 1'b1;
          check_release(record_hop, cycle, !evt_valid_before);
          hop_beats_left = 4 * kept_records(record_hop);
        end
        record_slot = evt_tdata[35:32];
      end

      // The kept records of a hop follow each other without gaps
      if (hop_beats_left > 0 && !evt_tvalid) begin
        $display("ERROR: gap in the records of hop %0d at cycle %0d with %0d beats left",
                 record_hop, cycle, hop_beats_left);
        errors++;
        hop_beats_left = 0;
      end
      if (evt_tvalid && evt_tready && hop_beats_left > 0) hop_beats_left--;
      if (evt_tvalid && !evt_tready) covered["record stalled"]++;
      if (evt_tvalid && evt_tready) begin
        record_beats[record_beat] = evt_tdata;
        if (record_beat == 3) begin
          line = $sformatf("%016h %016h %016h %016h", record_beats[0], record_beats[1],
                           record_beats[2], record_beats[3]);
          score("records", exp_records, line, fd_records);
          count_record(record_beats[0], record_beats[3]);
          record_beat = 0;
          record_presented = 1'b0;
        end else begin
          record_beat++;
        end
      end
      evt_valid_before = evt_tvalid;
    end
  end

  // ------------------------------------------------------------------
  // Column sink

  logic [31:0] column_beats[130];
  int          column_beat = 0;

  always @(posedge clk) begin
    string line;
    if (rst_n && spec_tvalid && !spec_tready) covered["column stalled"]++;
    if (!rst_n) begin
      column_beat = 0;
    end else if (spec_tvalid && spec_tready) begin
      if (column_beat == 1 && spec_tdata[13]) covered["valid column streamed"]++;
      column_beats[column_beat] = spec_tdata;
      if (column_beat == 129) begin
        line = "";
        for (int i = 0; i < 130; i++)
          line = {line, (i == 0) ? "" : " ", $sformatf("%08h", column_beats[i])};
        score("columns", exp_columns, line, fd_columns);
        column_beat = 0;
      end else begin
        column_beat++;
      end
    end
  end

  // ------------------------------------------------------------------
  // Chirp path: channel vectors, descriptors, hop power, chirp latency

  logic [47:0] cv_value[NUM_CH * NUM_BINS];
  bit          cv_written[NUM_CH * NUM_BINS];
  int          cv_writes = 0;
  longint      cv_last_cycle = -1;
  logic [55:0] hp_value[2][NUM_BINS];
  longint      chirp_latency = -1;
  bit          hp_open = 1'b0;
  longint      hp_hop = 0;
  int          hp_complete = 0;
  longint      hp_snapshot_at = -1;
  longint      hp_snapshot_hop = 0;
  bit          hp_score_pending = 1'b0;
  logic [55:0] hp_snapshot[NUM_BINS];

  task automatic score_hop_power();
    string line;
    line = $sformatf("%0d", hp_snapshot_hop);
    for (int r = 0; r < NUM_BINS; r++) line = {line, $sformatf(" %014h", hp_snapshot[r])};
    score("hop power", exp_hp, line, fd_hp);
    hp_score_pending = 1'b0;
  endtask

  // Close the open hop. Its power is scored from the snapshot taken after its
  // last complete chirp, so a hop closed before that snapshot waits for it.
  // The next hop's first slot can arrive one cycle after that chirp.
  task automatic emit_hop_power(longint cycle);
    if (hp_open && hp_complete > 0) begin
      if (hp_snapshot_at >= cycle) hp_score_pending = 1'b1;
      else score_hop_power();
    end
    hp_open = 1'b0;
    hp_complete = 0;
  endtask

  task automatic chirp_done(logic [51:0] desc, longint cycle);
    fields_t want;
    longint  hop, expected_last, latency;
    int      sample, tx, gap, cause, sample_gap, first, last;
    logic [3:0] clip;
    string   line;
    hop = desc[31:0];
    sample = desc[35:32];
    tx = desc[36];
    gap = desc[37];
    cause = desc[40:38];
    clip = desc[44:41];
    first = desc[49];
    last = desc[50];
    sample_gap = desc[51];

    // Count descriptor cover points
    covered[$sformatf("chirp cause %0d", cause)]++;
    if (clip != 0) covered["chirp clipped"]++;
    if (sample_gap && tx == NUM_TX - 1) covered["sample gap"]++;

    // Descriptor flags against its own slot
    if (first != (sample == 0 && tx == 0) || last != (sample == 15 && tx == NUM_TX - 1)) begin
      $display("ERROR: chirp descriptor hop %0d sample %0d tx %0d has first %0d last %0d",
               hop, sample, tx, first, last);
      errors++;
    end

    // Hop power of the previous hop is final once a new hop shows up. A run
    // restarted after a stop can repeat the hop number, so a first ramp also
    // closes it.
    if (hp_open && (hop != hp_hop || first)) emit_hop_power(cycle);
    if (!hp_open) begin
      hp_open = 1'b1;
      hp_hop = hop;
    end

    // A gap's turn can fall in the first cycles of the next chirp's writes,
    // so the writes stay with the next complete chirp, which must have
    // written exactly its own words. A gap that writes shows up there.
    if (gap) begin
      line = $sformatf("%0d %0d %0d 1 %0d %1h %0d -1", hop, sample, tx, cause, clip, sample_gap);
    end else begin
      hp_complete++;
      hp_snapshot_at = cycle + HP_SETTLE;
      hp_snapshot_hop = hop;
      line = "";
      if (cv_writes != 4 * NUM_BINS) begin
        $display("ERROR: chirp of hop %0d sample %0d has %0d channel-vector words, not %0d",
                 hop, sample, cv_writes, 4 * NUM_BINS);
        errors++;
      end
      if (cv_last_cycle != cycle - 1) begin
        $display("ERROR: chirp_done of hop %0d sample %0d at cycle %0d, last obs_cv write at %0d",
                 hop, sample, cycle, cv_last_cycle);
        errors++;
      end

      // Measure the chirp latency from the expected last sample set
      if (exp_chirps.size() > 0) begin
        want = split(exp_chirps[0]);
        expected_last = want[7].atoi();
        if (expected_last >= 0) begin
          latency = cv_last_cycle - expected_last;
          if (chirp_latency < 0) begin
            chirp_latency = latency;
            $display("tb: chirp latency %0d cycles (window %0d to %0d, target %0d)",
                     latency, CHIRP_MIN, CHIRP_MAX, CHIRP_GOAL);
            if (latency < CHIRP_MIN || latency > CHIRP_MAX || latency > CHIRP_GOAL) begin
              $display("ERROR: chirp latency %0d outside %0d to %0d", latency, CHIRP_MIN, CHIRP_MAX);
              errors++;
            end
          end else if (latency != chirp_latency) begin
            $display("ERROR: chirp latency %0d at hop %0d sample %0d, first chirp had %0d",
                     latency, hop, sample, chirp_latency);
            errors++;
          end
        end
      end

      // Report the last sample set implied by the first chirp's latency
      line = $sformatf("%0d %0d %0d 0 %0d %1h %0d %0d", hop, sample, tx, cause, clip,
                       sample_gap, (chirp_latency >= 0) ? cv_last_cycle - chirp_latency : -1);

      // Channel vectors of this TX
      begin
        string cv_line;
        cv_line = $sformatf("%0d %0d %0d", hop, sample, tx);
        for (int a = 4 * tx * NUM_BINS; a < (4 * tx + 4) * NUM_BINS; a++)
          cv_line = {cv_line, cv_written[a] ? $sformatf(" %012h", cv_value[a]) : " ------------"};
        score("channel vectors", exp_cv, cv_line, fd_cv);
      end
    end

    // The sample-gap flag is defined on the last ramp of a sample only
    score("chirps", exp_chirps, line, fd_chirps, (tx == NUM_TX - 1) ? -1 : 6);
    if (!gap) clear_cv();
  endtask

  task automatic clear_cv();
    for (int a = 0; a < NUM_CH * NUM_BINS; a++) cv_written[a] = 1'b0;
    cv_writes = 0;
  endtask

  always @(posedge clk) begin
    longint cycle;
    cycle = edge_count - origin;
    if (rst_n) begin
      if (tb_rsp.dut.chirp_done_valid) chirp_done(tb_rsp.dut.chirp_done_desc, cycle);
      if (tb_rsp.dut.u_clutter.u_checker.obs_cv_valid) begin
        cv_value[tb_rsp.dut.u_clutter.u_checker.obs_cv_addr] = tb_rsp.dut.u_clutter.u_checker.obs_cv_data;
        cv_written[tb_rsp.dut.u_clutter.u_checker.obs_cv_addr] = 1'b1;
        cv_writes++;
        cv_last_cycle = cycle;
      end
      if (tb_rsp.dut.u_clutter.u_checker.obs_hp_valid)
        hp_value[tb_rsp.dut.u_clutter.u_checker.obs_hp_bank][tb_rsp.dut.u_clutter.u_checker.obs_hp_addr] = tb_rsp.dut.u_clutter.u_checker.obs_hp_data;
      if (hp_snapshot_at == cycle) begin
        for (int r = 0; r < NUM_BINS; r++) hp_snapshot[r] = hp_value[hp_snapshot_hop % 2][r];
        if (hp_score_pending) score_hop_power();
      end
    end else begin
      clear_cv();
    end
  end

  // ------------------------------------------------------------------
  // Ring writes, grouped by slow-time sample

  logic [48:0] ring_value[NUM_SLOTS];
  bit          ring_seen[NUM_SLOTS];
  int          ring_count = 0;
  int          ring_index = -1;
  longint      ring_number = 0;

  always @(posedge clk) begin
    int     slot, index;
    longint number;
    fields_t want;
    string  line;
    if (!rst_n) begin
      ring_count = 0;
      for (int s = 0; s < NUM_SLOTS; s++) ring_seen[s] = 1'b0;
    end else if (tb_rsp.dut.u_bf.u_bf_checker.obs_ring_valid) begin
      slot = tb_rsp.dut.u_bf.u_bf_checker.obs_ring_addr >> 7;
      index = tb_rsp.dut.u_bf.u_bf_checker.obs_ring_addr & 7'h7F;
      if (ring_count > 0 && index != ring_index) begin
        $display("ERROR: ring write at index %0d while sample %0d has %0d of %0d slots",
                 index, ring_index, ring_count, NUM_SLOTS);
        errors++;
      end
      ring_index = index;
      ring_value[slot] = tb_rsp.dut.u_bf.u_bf_checker.obs_ring_data;
      if (!ring_seen[slot]) ring_count++;
      ring_seen[slot] = 1'b1;
      if (ring_count == NUM_SLOTS) begin
        // Label the sample with the expected number when the ring index agrees
        number = index;
        if (exp_ring.size() > 0) begin
          want = split(exp_ring[0]);
          if (((16 * want[0].atoi() + want[1].atoi()) % 128) == index)
            number = 16 * want[0].atoi() + want[1].atoi();
        end
        line = $sformatf("%0d %0d", number / 16, number % 16);
        for (int s = 0; s < NUM_SLOTS; s++) line = {line, $sformatf(" %013h", ring_value[s])};
        score("ring", exp_ring, line, fd_ring);
        ring_count = 0;
        for (int s = 0; s < NUM_SLOTS; s++) ring_seen[s] = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Final status against the model

  task automatic check_status();
    fields_t     words;
    logic [31:0] value, irq_enable;
    logic [31:0] want;
    int          index;
    if (exp_status.size() == 0) begin
      $display("ERROR: no expected status");
      errors++;
    end
    foreach (exp_status[i]) begin
      words = split(exp_status[i]);
      if (words[0] == "ERR_STATUS") begin
        apb_read(12'h028, value);
        want = words[1].atohex();
        $display("tb: ERR_STATUS %08h (expected %08h)", value, want);
      end else if (words[0] == "ERR_COUNT") begin
        index = words[1].atoi();
        apb_read(12'h040 + 4 * index, value);
        want = words[2].atoi();
      end else if (words[0] == "IRQ_STATUS") begin
        apb_read(12'h020, value);
        want = words[1].atohex();
        apb_read(12'h024, irq_enable);
        @(posedge clk);
        if (irq !== |(value & irq_enable & 32'hF)) begin
          $display("ERROR: irq %b with IRQ_STATUS %08h and IRQ_ENABLE %08h", irq, value, irq_enable);
          errors++;
        end
        $display("tb: IRQ_STATUS %08h (expected %08h)", value, want);
      end else begin
        $display("ERROR: unknown status line: %s", exp_status[i]);
        errors++;
        continue;
      end
      if (value !== want) begin
        $display("ERROR: %s read %08h, expected %08h", exp_status[i], value, want);
        errors++;
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Slot state and last hop at the end against the model's last records

  logic [63:0] final_beat0[NUM_SLOTS];
  logic [63:0] final_beat2[NUM_SLOTS];
  bit          final_seen [NUM_SLOTS];
  logic [31:0] final_hop = '0;

  // Note the last expected record of each slot before the queue is consumed
  task automatic note_final_records();
    logic [63:0] beat0, beat1, beat2, beat3;
    foreach (exp_records[i]) begin
      if ($sscanf(exp_records[i], "%h %h %h %h", beat0, beat1, beat2, beat3) != 4) continue;
      final_beat0[beat0[35:32]] = beat0;
      final_beat2[beat0[35:32]] = beat2;
      final_seen[beat0[35:32]]  = 1'b1;
      final_hop = beat0[31:0];
    end
  endtask

  task automatic check_slot_state();
    logic [31:0] value, want, alarms;
    logic [ 2:0] state;
    alarms = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (!final_seen[s]) begin
        $display("ERROR: no expected record of slot %0d for the final slot state", s);
        errors++;
        continue;
      end
      state = final_beat0[s][46:44];
      want = {final_beat2[s][63:60], final_beat2[s][59:56], final_beat0[s][63:56],
              final_beat0[s][43:36], 1'b0, state, 1'b0, state >= 3'd2, final_beat0[s][53],
              final_beat0[s][47]};
      alarms[s] = (state == 3'd4);
      apb_read(12'h300 + 4 * s, value);
      $display("tb: SLOT_STATE%0d %08h (expected %08h)", s, value, want);
      if (value !== want) begin
        $display("ERROR: SLOT_STATE%0d read %08h, expected %08h", s, value, want);
        errors++;
      end
    end
    apb_read(12'h01C, value);
    $display("tb: LAST_HOP %0d (expected %0d)", value, final_hop);
    if (value !== final_hop) begin
      $display("ERROR: LAST_HOP read %0d, expected %0d", value, final_hop);
      errors++;
    end
    apb_read(12'h02C, value);
    $display("tb: ALARM_SLOTS %08h (expected %08h)", value, alarms);
    if (value !== alarms) begin
      $display("ERROR: ALARM_SLOTS read %08h, expected %08h", value, alarms);
      errors++;
    end
  endtask

  // ------------------------------------------------------------------
  // Main sequence

  function automatic int pending();
    return exp_records.size() + exp_columns.size() + exp_ring.size() + exp_cv.size() +
           exp_hp.size() + exp_chirps.size();
  endfunction

  task automatic open_outputs();
    fd_records = $fopen({case_dir, "/act_records.txt"}, "w");
    fd_columns = $fopen({case_dir, "/act_columns.txt"}, "w");
    fd_ring    = $fopen({case_dir, "/act_ring.txt"}, "w");
    fd_cv      = $fopen({case_dir, "/act_cv.txt"}, "w");
    fd_hp      = $fopen({case_dir, "/act_hp.txt"}, "w");
    fd_chirps  = $fopen({case_dir, "/act_chirps.txt"}, "w");
    fd_timing  = $fopen({case_dir, "/act_timing.txt"}, "w");
  endtask

  initial begin
    longint      pre_cycle[$];
    logic [11:0] pre_addr[$];
    logic [31:0] pre_data[$];
    logic [31:0] value;
    longint      cycle;
    int          polls;
    string       streams[$];
    fields_t     words;

    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case=DIR given");
    seed_read_pwdata();
    $display("tb: case %s, build %0d TX, %0d samples, %0d slots", case_dir, NUM_TX,
             SAMPLES_PER_RAMP, NUM_SLOTS);
    read_case();
    read_adc();
    read_apb(pre_cycle, pre_addr, pre_data);
    load_lines("exp_records.txt", exp_records, 1'b1);
    load_lines("exp_columns.txt", exp_columns, 1'b1);
    load_lines("exp_ring.txt", exp_ring, 1'b1);
    load_lines("exp_cv.txt", exp_cv, 1'b1);
    load_lines("exp_hp.txt", exp_hp, 1'b1);
    load_lines("exp_chirps.txt", exp_chirps, 1'b1);
    load_lines("exp_timing.txt", exp_timing, 1'b1);
    load_lines("exp_status.txt", exp_status, 1'b1);
    note_final_records();
    open_outputs();
    load_reads();
    $display("tb: %0d ADC lines, %0d timed writes, expecting %0d records, %0d columns, %0d ring samples, %0d chirps",
             adc_cycle.size(), apb_cycle.size(), exp_records.size(), exp_columns.size(),
             exp_ring.size(), exp_chirps.size());

    // Reset, then the writes before the run
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    apb_read(12'h000, value);
    if (value !== ID_VALUE) begin
      $display("ERROR: ID reads %08h", value);
      errors++;
    end
    foreach (pre_addr[i]) apb_write(pre_addr[i], pre_data[i]);

    // Start the run and wait for RUNNING
    apb_write(12'h010, 32'd1);
    polls = 0;
    do begin
      apb_read(12'h014, value);
      polls++;
    end while (!value[0] && polls < 1000);
    if (!value[0]) $fatal(1, "STATUS.RUNNING never rose");
    origin = edge_count + 2;
    $display("tb: run started after %0d status reads", polls);
    drive_cycle(-1);

    // Drive the case cycle by cycle
    forever begin
      @(posedge clk);
      cycle = edge_count + 1 - origin;
      drive_cycle(cycle);
      poll_after_stop(cycle);
      if (cycle % 100000 == 0) $display("tb: cycle %0d, %0d items outstanding", cycle, pending());
      if (cycle > stimulus_end && pending() == 0 && edge_count - last_output > QUIET &&
          (poll_phase == POLL_OFF || poll_phase == POLL_DONE))
        break;
      if (cycle > budget) begin
        $display("ERROR: watchdog: cycle budget %0d spent with %0d items outstanding", budget, pending());
        errors++;
        break;
      end
    end

    // Read the status and summarize
    adc_valid <= 1'b0;
    adc_ramp_start <= 1'b0;
    @(posedge clk);
    check_status();
    if (settings.exists("final_slot_state")) check_slot_state();
    streams = '{"records", "columns", "ring", "channel vectors", "hop power", "chirps"};
    foreach (streams[i])
      $display("tb: %s %0d matched, %0d mismatched", streams[i],
               matched.exists(streams[i]) ? matched[streams[i]] : 0,
               mismatches.exists(streams[i]) ? mismatches[streams[i]] : 0);
    if (read_setup.size() > 0)
      $display("tb: timed reads %0d matched, %0d mismatched, %0d not made",
               matched.exists("timed reads") ? matched["timed reads"] : 0,
               mismatches.exists("timed reads") ? mismatches["timed reads"] : 0,
               read_setup.size() - read_next);
    if (read_next < read_setup.size()) begin
      errors++;
      $display("ERROR: %0d timed reads not made, the first at cycle %0d",
               read_setup.size() - read_next, read_setup[read_next]);
    end
    if (cv_writes != 0) begin
      errors++;
      $display("ERROR: %0d channel-vector words written after the last chirp", cv_writes);
    end
    if (pending() > 0) begin
      errors++;
      $display("ERROR: missing records %0d, columns %0d, ring %0d, cv %0d, hop power %0d, chirps %0d",
               exp_records.size(), exp_columns.size(), exp_ring.size(), exp_cv.size(),
               exp_hp.size(), exp_chirps.size());
    end
    foreach (covered[name]) $display("tb: cover %s %0d", name, covered[name]);
    if (dec_max >= 0)
      $display("tb: decision latency %0d to %0d cycles (L_DEC %0d, target %0d), %0d hops checked exactly",
               dec_min, dec_max, L_DEC, DEC_GOAL, dec_exact);
    if (chirp_latency >= 0)
      $display("tb: chirp latency %0d cycles (target %0d)", chirp_latency, CHIRP_GOAL);
    $fclose(fd_records);
    $fclose(fd_columns);
    $fclose(fd_ring);
    $fclose(fd_cv);
    $fclose(fd_hp);
    $fclose(fd_chirps);
    $fclose(fd_timing);
    $fclose(fd_reads);
    finished = 1'b1;
    if (errors > 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

  // Flush the hop power of the last hop before the summary
  always @(posedge clk) begin
    if (edge_count - origin == stimulus_end + 2 * L_DEC && hp_open)
      emit_hop_power(edge_count - origin);
  end

endmodule
