// Register map and run control from the specification

`timescale 1ns / 1ps

module tb_regs_spec #(
    parameter NUM_TX           = 1,
    parameter SAMPLES_PER_RAMP = 256,
    parameter NUM_SLOTS        = 2
);

  localparam int NUM_CH = 4 * NUM_TX;
  localparam int RAMPS_PER_HOP = 16 * NUM_TX;
  localparam int L_DEC = 6 * SAMPLES_PER_RAMP + 192 * NUM_SLOTS + 512;
  localparam int SPACING = (NUM_TX == 2) ? 3000 : 2000;
  localparam int TOLERANCE = 16;
  localparam int CYCLE_BUDGET = 800_000;
  localparam int SATURATED = 65535;
  localparam int K_CLUT = (NUM_TX == 2) ? 45 : 38;
  localparam int PASS_CYCLES = NUM_SLOTS * (8 * NUM_CH + 8) + 23;
  localparam int BUSY_WORST = L_DEC + 4 * NUM_SLOTS - 1;

  // Offsets and bits as the specification lists them
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CTRL = 12'h010;
  localparam logic [11:0] STATUS = 12'h014;
  localparam logic [11:0] HOP = 12'h018;
  localparam logic [11:0] LAST_HOP = 12'h01C;
  localparam logic [11:0] IRQ_STATUS = 12'h020;
  localparam logic [11:0] IRQ_ENABLE = 12'h024;
  localparam logic [11:0] ERR_STATUS = 12'h028;
  localparam logic [11:0] ERR_COUNT0 = 12'h040;
  localparam logic [11:0] RAMP_SPACING = 12'h100;
  localparam logic [11:0] RAMP_TOL = 12'h104;
  localparam logic [11:0] CLUTTER = 12'h10C;
  localparam logic [11:0] SLOT_CFG0 = 12'h200;
  localparam int RUNNING = 0;
  localparam int BUSY = 1;
  localparam int ANCHORED = 2;
  localparam int START_PENDING = 3;
  localparam int IRQ_HOP_DONE = 0;
  localparam int IRQ_ERROR = 3;
  localparam int ERR_MISSING = 0;
  localparam int ERR_EARLY = 1;
  localparam int ERR_WRONG_TX = 2;
  localparam int ERR_STRAY = 5;
  localparam int ERR_CLIP = 8;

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
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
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
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .adc_valid         (adc_valid),
      .adc_data          (adc_data),
      .adc_ramp_start    (adc_ramp_start),
      .adc_tx_index      (adc_tx_index),
      .s_apb_paddr       (paddr),
      .s_apb_psel        (psel),
      .s_apb_penable     (penable),
      .s_apb_pwrite      (pwrite),
      .s_apb_pwdata      (pwdata),
      .s_apb_pstrb       (pstrb),
      .s_apb_pprot       (pprot),
      .s_apb_prdata      (prdata),
      .s_apb_pready      (pready),
      .s_apb_pslverr     (pslverr),
      .m_axis_evt_tvalid (evt_tvalid),
      .m_axis_evt_tready (evt_tready),
      .m_axis_evt_tdata  (evt_tdata),
      .m_axis_evt_tlast  (evt_tlast),
      .m_axis_spec_tvalid(spec_tvalid),
      .m_axis_spec_tready(spec_tready),
      .m_axis_spec_tdata (spec_tdata),
      .m_axis_spec_tlast (spec_tlast),
      .irq               (irq)
  );

  // Cycle count and failures
  longint cycle = 0;
  longint cycle_budget = CYCLE_BUDGET;
  int     errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_budget) $fatal(1, "watchdog: cycle budget of %0d spent", cycle_budget);
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, message);
  endtask

  task automatic step(input int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_until(input longint when);
    while (cycle < when) @(posedge clk);
  endtask

  // ------------------------------------------------------------------
  // Register table of the specification

  typedef enum {
    READ_ONLY,
    READ_WRITE,
    WRITE_ONE_CLEAR
  } access_t;

  int unsigned        reg_offset[$];
  access_t            reg_access[$];
  logic        [31:0] reg_reset [$];
  string              reg_name  [$];

  function automatic void add(input string name, input int unsigned offset, input access_t access,
                              input logic [31:0] reset);
    reg_name.push_back(name);
    reg_offset.push_back(offset);
    reg_access.push_back(access);
    reg_reset.push_back(reset);
  endfunction

  function automatic void build_table();
    add("ID", 'h000, READ_ONLY, 32'h4252_4B52);
    add("BUILD", 'h004, READ_ONLY, {16'(SAMPLES_PER_RAMP), 8'(NUM_SLOTS), 8'(NUM_TX)});
    add("VERSION", 'h008, READ_ONLY, 32'h0001_0000);
    add("CTRL", 'h010, READ_WRITE, 0);
    add("STATUS", 'h014, READ_ONLY, 0);
    add("HOP", 'h018, READ_ONLY, 0);
    add("LAST_HOP", 'h01C, READ_ONLY, 0);
    add("IRQ_STATUS", 'h020, WRITE_ONE_CLEAR, 0);
    add("IRQ_ENABLE", 'h024, READ_WRITE, 0);
    add("ERR_STATUS", 'h028, WRITE_ONE_CLEAR, 0);
    add("ALARM_SLOTS", 'h02C, READ_ONLY, 0);
    for (int e = 0; e < 12; e++) add($sformatf("ERR_COUNT%0d", e), 'h040 + 4 * e, READ_ONLY, 0);
    add("RAMP_SPACING", 'h100, READ_WRITE, (NUM_TX == 2) ? 60000 : 120000);
    add("RAMP_TOL", 'h104, READ_WRITE, 64);
    add("REANCHOR", 'h108, READ_WRITE, 3);
    add("CLUTTER", 'h10C, READ_WRITE, 5);
    add("TRACK", 'h110, READ_WRITE, 32'h0008_8340);
    add("CFAR", 'h114, READ_WRITE, 32'h0000_6082);
    add("GATE", 'h118, READ_WRITE, 32'h0000_010C);
    add("BAND", 'h11C, READ_WRITE, 32'hF0C0_08F8);
    add("FLOOR", 'h120, READ_WRITE, 32'h0000_7000);
    add("MOTION", 'h124, READ_WRITE, 32'h6E00_7000);
    add("STILL", 'h128, READ_WRITE, 32'h7000_6C00);
    add("FALL", 'h12C, READ_WRITE, 32'h0096_000F);
    add("STILL_HOPS", 'h130, READ_WRITE, 3125);
    add("GAP_LIMIT", 'h134, READ_WRITE, 16);
    add("DETECT", 'h138, READ_WRITE, 32'h0000_4304);
    for (int s = 0; s < NUM_SLOTS; s++)
    add($sformatf("SLOT_CFG%0d", s), 'h200 + 4 * s, READ_WRITE, 32'h0004_0000);
    for (int s = 0; s < NUM_SLOTS; s++)
    add($sformatf("SLOT_STATE%0d", s), 'h300 + 4 * s, READ_ONLY, 0);
  endfunction

  function automatic int find(input int unsigned offset);
    foreach (reg_offset[index]) if (reg_offset[index] == offset) return index;
    return -1;
  endfunction

  function automatic int unsigned clamp(input int unsigned value, input int unsigned low,
                                        input int unsigned high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // Stored value of a RW register, with the field limits of the specification
  function automatic logic [31:0] legal(input int unsigned offset, input logic [31:0] data);
    int angle;
    case (offset)
      'h010: return data & 32'h1;
      'h024: return data & 32'hF;
      'h100: return data & 32'hF_FFFF;
      'h104: return data & 32'hFFFF;
      'h108: return clamp(data[3:0], 2, 15);
      'h10C: return clamp(data[3:0], 4, 10);
      'h110:
      return {
        12'd0,
        4'(clamp(data[19:16], 1, 8)),
        4'(clamp(data[15:12], 1, 15)),
        4'(clamp(data[11:8], 1, 15)),
        4'(clamp(data[7:4], 1, 8)),
        3'd0,
        data[0]
      };
      'h114: return {16'd0, data[15:8], 4'(clamp(data[7:4], 1, 15)), 4'(clamp(data[3:0], 0, 7))};
      'h118: return data & 32'hFFF;
      'h11C, 'h124, 'h128: return data;
      'h120: return data & 32'hFFFF;
      'h12C: return data & 32'h0FFF_007F;
      'h130: return data & 32'hFFF;
      'h134: return data & 32'hFF;
      'h138: return {16'd0, data[15:12], 4'(clamp(data[11:8], 1, 7)), data[7:0]};
      default: begin
        if (offset >= 'h200 && offset < 'h200 + 4 * NUM_SLOTS) begin
          angle = $signed(data[27:24]);
          if (angle < -NUM_CH / 2) angle = -NUM_CH / 2;
          if (angle > NUM_CH / 2 - 1) angle = NUM_CH / 2 - 1;
          return {4'd0, 4'(angle), 4'd0, 4'(clamp(data[19:16], 1, 8)), data[15:8], 7'd0, data[0]};
        end
        $fatal(1, "no field rule for %03h", offset);
      end
    endcase
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strobe);
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) old[8*lane+:8] = data[8*lane+:8];
    return old;
  endfunction

  // Values that software should read back from the RW registers
  logic [31:0] expected_rw[int unsigned];

  function automatic void reset_expectations();
    expected_rw.delete();
    foreach (reg_offset[index])
    if (reg_access[index] == READ_WRITE) expected_rw[reg_offset[index]] = reg_reset[index];
  endfunction

  // ------------------------------------------------------------------
  // APB master with random protection bits

  longint last_access = 0;

  // A read may drive other PWDATA in its access phase (change_data), which
  // APB4 allows because a read gives PWDATA no value
  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read, output bit error,
                     input bit change_data = 1'b0, input logic [31:0] access_data = '0);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= write ? strobe : 4'd0;
    pprot   <= 3'($urandom);
    step();
    penable <= 1'b1;
    if (change_data && !write) pwdata <= access_data;
    step();
    last_access = cycle;
    if (pready !== 1'b1) fail($sformatf("pready %b in the access phase at %03h", pready, address));
    read  = prdata;
    error = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] read;
    bit error;
    apb(1'b1, address, data, strobe, read, error);
    if (error !== 1'b0) fail($sformatf("pslverr on a write to %03h", address));
  endtask

  task automatic read_reg(input logic [11:0] address, output logic [31:0] value);
    bit error;
    apb(1'b0, address, '0, '0, value, error);
    if (error !== 1'b0) fail($sformatf("pslverr on a read of %03h", address));
  endtask

  // Write a RW register and follow it in the expectations
  task automatic write_rw(input logic [11:0] address, input logic [31:0] data,
                          input logic [3:0] strobe = 4'hF);
    write_reg(address, data, strobe);
    expected_rw[address] = legal(address, merge(expected_rw[address], data, strobe));
  endtask

  task automatic expect_reg(input logic [11:0] address, input logic [31:0] want, input string what);
    logic [31:0] value;
    read_reg(address, value);
    if (value !== want)
      fail($sformatf("%s: %03h reads %08h, expected %08h", what, address, value, want));
  endtask

  // Every register against its reset value, RW registers against the writes since
  task automatic check_all(input string what);
    logic [31:0] want;
    foreach (reg_offset[index]) begin
      want = (reg_access[index] == READ_WRITE) ? expected_rw[reg_offset[index]] : reg_reset[index];
      expect_reg(reg_offset[index], want, {what, " ", reg_name[index]});
    end
  endtask

  // ------------------------------------------------------------------
  // Outputs during reset and the stream items

  logic irq_history[256];
  int evt_beat = 0;
  int spec_beat = 0;
  int evt_items = 0;
  int spec_items = 0;
  longint first_record_cycle = -1;
  logic [63:0] first_record_beat;
  bit streams_after_reset = 1'b0;

  always @(posedge clk) begin
    irq_history[int'(cycle%256)] = irq;
    if (!rst_n) begin
      if (pready !== 1'b0 || irq !== 1'b0 || evt_tvalid !== 1'b0 || spec_tvalid !== 1'b0)
        fail($sformatf(
             "in reset: pready %b irq %b evt tvalid %b spec tvalid %b",
             pready,
             irq,
             evt_tvalid,
             spec_tvalid
             ));
      evt_beat  = 0;
      spec_beat = 0;
    end else begin
      if (streams_after_reset && (evt_tvalid !== 1'b0 || spec_tvalid !== 1'b0))
        fail("a stream presents a beat after the reset with no run");
      if (evt_tvalid && first_record_cycle < 0) begin
        first_record_cycle = cycle;
        first_record_beat  = evt_tdata;
      end
      if (evt_tvalid && evt_tready) begin
        if (evt_tlast !== (evt_beat == 3))
          fail($sformatf("record beat %0d has tlast %b", evt_beat, evt_tlast));
        evt_beat = (evt_beat == 3) ? 0 : evt_beat + 1;
        if (evt_beat == 0) evt_items++;
      end
      if (spec_tvalid && spec_tready) begin
        if (spec_tlast !== (spec_beat == 129))
          fail($sformatf("column beat %0d has tlast %b", spec_beat, spec_tlast));
        spec_beat = (spec_beat == 129) ? 0 : spec_beat + 1;
        if (spec_beat == 0) spec_items++;
      end
    end
  end

  // Sinks: 0 always ready, 1 random, 2 take one record beat and then stall,
  // 3 stalled
  int evt_sink = 0;
  int spec_sink = 0;

  always @(posedge clk) begin
    case (evt_sink)
      0: evt_tready <= 1'b1;
      1: evt_tready <= ($urandom_range(99) < 30);
      3: evt_tready <= 1'b0;
      default: evt_tready <= (evt_beat == 0) && !(evt_tvalid && evt_tready);
    endcase
    spec_tready <= (spec_sink == 0) ? 1'b1 : (spec_sink == 3) ? 1'b0 : ($urandom_range(99) < 30);
  end

  // ------------------------------------------------------------------
  // ADC lanes: ramps on a fixed spacing, or sample sets in every cycle

  bit stray_stream = 1'b0;

  function automatic logic [47:0] lanes(input bit clip);
    logic [47:0] word;
    for (int lane = 0; lane < 4; lane++) word[12*lane+:12] = 12'($urandom_range(1200)) - 12'd600;
    if (clip) word[11:0] = 12'h7FF;
    return word;
  endfunction

  // One ramp: strobe in the cycle after start, then sample sets in consecutive cycles
  task automatic ramp(input longint start, input bit tx, input bit clip,
                      input int samples = SAMPLES_PER_RAMP, input bit shared = 1'b0);
    wait_until(start);
    adc_ramp_start <= 1'b1;
    adc_tx_index   <= tx;

    // A sample set may share the strobe's cycle
    adc_valid      <= shared;
    adc_data       <= lanes(1'b0);
    step();
    adc_ramp_start <= 1'b0;
    for (int n = 0; n < samples; n++) begin
      adc_valid <= 1'b1;
      adc_data  <= lanes(clip && n == 17);
      step();
    end
    adc_valid <= stray_stream;
  endtask

  // Ramps first .. first + count - 1 of a timeline anchored in cycle anchor
  task automatic ramps(input longint anchor, input int first, input int count,
                       input bit clip_first);
    for (int k = first; k < first + count; k++)
      ramp(anchor + k * SPACING, k % NUM_TX, clip_first && k == first);
  endtask

  always @(posedge clk) begin
    if (stray_stream) begin
      adc_valid <= 1'b1;
      adc_data  <= lanes(1'b0);
    end
  end

  // Cycle in which the N-th sample set of ramp k arrives. The strobe of a
  // ramp started at cycle c is driven in cycle c + 1.
  function automatic longint last_sample(input longint anchor, input int k);
    return anchor + k * SPACING + SAMPLES_PER_RAMP + 1;
  endfunction

  // One sample set, strobe or both in cycle when, outside any ramp
  task automatic pulse_at(input longint when, input bit strobe, input bit sample,
                          input bit tx = 1'b0);
    if (cycle >= when) $fatal(1, "pulse for cycle %0d planned at cycle %0d", when, cycle);
    wait_until(when - 1);
    adc_ramp_start <= strobe;
    adc_tx_index   <= tx;
    adc_valid      <= sample;
    adc_data       <= lanes(1'b0);
    step();
    adc_ramp_start <= 1'b0;
    adc_valid      <= stray_stream;
  endtask

  // An access whose access phase is in cycle when
  task automatic access_at(input longint when, input bit write, input logic [11:0] address,
                           input logic [31:0] data, output logic [31:0] read);
    bit error;
    if (cycle > when - 2) $fatal(1, "access for cycle %0d planned at cycle %0d", when, cycle);
    wait_until(when - 2);
    apb(write, address, data, 4'hF, read, error);
    if (last_access != when) $fatal(1, "access phase in cycle %0d, planned %0d", last_access, when);
    if (error !== 1'b0) fail($sformatf("pslverr on the access to %03h", address));
  endtask

  // irq in cycle when, from the history
  function automatic logic irq_in(input longint when);
    if (cycle - when >= 250 || when >= cycle) $fatal(1, "irq of cycle %0d asked at %0d", when, cycle);
    return irq_history[int'(when%256)];
  endfunction

  // ------------------------------------------------------------------
  // Run control helpers

  task automatic start_run();
    logic [31:0] value;
    int polls = 0;
    write_reg(CTRL, 1, 4'b0001);
    do begin
      read_reg(STATUS, value);
      polls++;
    end while (!value[RUNNING] && polls < 2000);
    if (!value[RUNNING]) $fatal(1, "STATUS.RUNNING never rose");
  endtask

  task automatic stop_and_drain();
    logic [31:0] value;
    int polls = 0;
    write_reg(CTRL, 0, 4'b0001);
    do begin
      read_reg(STATUS, value);
      polls++;
    end while (value[BUSY] && polls < 20000);
    if (value[BUSY]) $fatal(1, "STATUS.BUSY stays high after the stop");
    if (value[RUNNING]) fail($sformatf("STATUS %h after the stop", value));
  endtask

  // Ramp timing and one manual slot, so every hop yields a column
  task automatic program_timeline();
    write_rw(RAMP_SPACING, SPACING);
    write_rw(RAMP_TOL, TOLERANCE);
    write_rw(SLOT_CFG0, 32'h0004_0A01);
  endtask

  // Reset for a number of cycles. With more than two, a write of CLUTTER is
  // held in its access phase through the release, as an APB4 master keeps a
  // transfer it has begun, and must complete with an error in the first
  // cycle after the reset. Then an access follows right after the reset or
  // the held transfer.
  task automatic reset_block(input int cycles, input bit first_write, input logic [11:0] address,
                             input logic [31:0] data, output logic [31:0] read);
    bit error;
    rst_n <= 1'b0;
    if (cycles > 2) begin
      psel    <= 1'b1;
      pwrite  <= 1'b1;
      paddr   <= CLUTTER;
      pwdata  <= 32'h9;
      pstrb   <= 4'hF;
      penable <= 1'b0;
      step();
      penable <= 1'b1;
      step(cycles - 1);

      // Release the reset under the held access phase
      rst_n <= 1'b1;
      step();
      if (pready !== 1'b1 || pslverr !== 1'b1)
        fail($sformatf("write held through the reset: pready %b pslverr %b", pready, pslverr));
      psel    <= 1'b0;
      penable <= 1'b0;
    end else begin
      step(cycles);
      rst_n <= 1'b1;
    end
    apb(first_write, address, data, 4'hF, read, error);
    if (error !== 1'b0) fail("pslverr on the first access after reset");
    $display("tb: reset held %0d cycles, access right after it done", cycles);
  endtask

  // One access held through a reset: setup phase in cycle c (in reset or
  // not), reset in c+1 to c+4 with the access phase held, completion in c+5
  task automatic access_held(input bit setup_in_reset, input bit write,
                             input logic [11:0] address, input logic [31:0] data,
                             input bit change_data = 1'b0);
    string what;
    what = $sformatf("%s %03h held through a reset%s%s", write ? "write of" : "read of", address,
                     setup_in_reset ? " from its setup phase" : "",
                     change_data ? " with changing PWDATA" : "");
    rst_n   <= !setup_in_reset;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= write ? 4'hF : 4'd0;
    pprot   <= 3'($urandom);
    step();
    rst_n   <= 1'b0;
    penable <= 1'b1;

    // Flip the data of a read in every held cycle and at the release
    for (int held = 0; held < 5; held++) begin
      if (change_data) pwdata <= ~pwdata;
      if (held == 4) rst_n <= 1'b1;
      step();
    end
    if (pready !== 1'b1 || pslverr !== 1'b1 || prdata !== 32'd0)
      fail($sformatf("%s: pready %b pslverr %b data %08h, expected an error with data 0", what,
                     pready, pslverr, prdata));
    else $display("tb: %s completed with an error", what);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // Held accesses complete with an error and no effect, and the next access works
  task automatic check_reset_held();
    logic [31:0] value;
    bit error;
    for (int round = 0; round < 2; round++) begin
      $display("tb: accesses held through a reset, setup phase %s", round ? "in reset" : "before it");

      access_held(round, 1'b0, ID, 0);
      expect_reg(ID, 32'h4252_4B52, "ID right after a held read");

      access_held(round, 1'b0, CLUTTER, 0);
      expect_reg(CLUTTER, 5, "CLUTTER right after a held read");

      access_held(round, 1'b0, 12'hFFC, 0);
      apb(1'b0, 12'hFFC, '0, '0, value, error);
      if (error !== 1'b1 || value !== 0)
        fail($sformatf("unmapped FFC right after a held read: data %08h pslverr %b", value, error));

      access_held(round, 1'b1, RAMP_SPACING, 77_777);
      reset_expectations();
      expect_reg(RAMP_SPACING, expected_rw[RAMP_SPACING], "RAMP_SPACING after a held write");
      write_reg(RAMP_SPACING, 77_777);
      expect_reg(RAMP_SPACING, 77_777, "RAMP_SPACING written right after a held write");

      access_held(round, 1'b1, CTRL, 1);
      expect_reg(CTRL, 0, "CTRL after a held write");
      step(20);
      expect_reg(STATUS, 0, "STATUS after a held write of CTRL");
      expect_reg(RAMP_SPACING, expected_rw[RAMP_SPACING], "RAMP_SPACING after a reset");
    end

    reset_expectations();
    check_all("after the held accesses");

    // A run still starts from a normal write
    start_run();
    stop_and_drain();
  endtask

  // ------------------------------------------------------------------
  // Test steps

  task automatic check_reset_values();
    logic [31:0] value;
    $display("tb: reset with an access held and the ADC lanes active");
    fork
      begin
        repeat (40) begin
          adc_valid      <= $urandom_range(1);
          adc_ramp_start <= ($urandom_range(7) == 0);
          adc_tx_index   <= 1'b0;
          adc_data       <= lanes(1'b0);
          step();
        end
        adc_valid      <= 1'b0;
        adc_ramp_start <= 1'b0;
      end
      reset_block(12, 1'b1, CLUTTER, 32'h7, value);
    join
    reset_expectations();
    expected_rw[CLUTTER] = 7;

    $display("tb: reset values of %0d registers", reg_offset.size());
    check_all("after reset");
    for (int offset = 1; offset < 4; offset++)
      expect_reg(ID + offset, 32'h4252_4B52, "address bits 1:0");
  endtask

  task automatic check_read_only();
    logic [31:0] value;
    bit error;
    $display("tb: writes to read-only registers");
    foreach (reg_offset[index]) begin
      if (reg_access[index] != READ_ONLY) continue;
      apb(1'b1, reg_offset[index], 32'hFFFF_FFFF, 4'hF, value, error);
      if (error !== 1'b0) fail($sformatf("pslverr on a write to read-only %s", reg_name[index]));
      apb(1'b1, reg_offset[index], 32'h0, 4'hF, value, error);
    end
    $display("tb: zero and masked writes to the W1C registers before any status is set");
    write_reg(IRQ_STATUS, 32'hFFFF_FFFF);
    write_reg(ERR_STATUS, 32'hFFFF_FFFF);
    check_all("after read-only writes");
  endtask

  task automatic check_read_write();
    logic [31:0] data;
    logic [3:0] strobe;
    int unsigned offset;
    $display("tb: RW registers with byte strobes and field limits");
    foreach (reg_offset[index]) begin
      offset = reg_offset[index];
      if (reg_access[index] != READ_WRITE || offset == CTRL) continue;
      for (int trial = 0; trial < 20; trial++) begin
        case (trial)
          0: data = 32'hFFFF_FFFF;
          1: data = 32'h0;
          2: data = 32'h5555_5555;
          3: data = 32'hAAAA_AAAA;
          default: data = $urandom;
        endcase
        strobe = (trial < 4) ? 4'hF : 4'($urandom);
        write_rw(offset, data, strobe);
        expect_reg(offset, expected_rw[offset], $sformatf(
                   "%s after %08h with strobes %b", reg_name[index], data, strobe));
      end
    end

    // Every clamped field at each of its 16 codes, the other fields legal
    $display("tb: every code of every clamped field");
    for (int code = 0; code < 16; code++) begin
      logic [31:0] word;
      write_rw('h108, code);
      expect_reg('h108, expected_rw['h108], $sformatf("REANCHOR code %0d", code));
      write_rw('h10C, code);
      expect_reg('h10C, expected_rw['h10C], $sformatf("CLUTTER code %0d", code));
      for (int field = 0; field < 4; field++) begin
        word = 32'h0001_1111;
        word[4+4*field+:4] = code;
        write_rw('h110, word);
        expect_reg('h110, expected_rw['h110], $sformatf("TRACK field %0d code %0d", field, code));
      end
      write_rw('h114, {16'h0, 8'h60, 4'(code), 4'(code)});
      expect_reg('h114, expected_rw['h114], $sformatf("CFAR code %0d", code));
      write_rw('h138, {16'h0, 4'h3, 4'(code), 8'h04});
      expect_reg('h138, expected_rw['h138], $sformatf("DETECT code %0d", code));
      for (int s = 0; s < NUM_SLOTS; s++) begin
        write_rw(SLOT_CFG0 + 4 * s, {4'h0, 4'(code), 4'h0, 4'(code), 8'h0A, 8'h01});
        expect_reg(SLOT_CFG0 + 4 * s, expected_rw[SLOT_CFG0+4*s], $sformatf(
                   "SLOT_CFG%0d code %0d", s, code));
      end
    end

    // A clamped field written by one byte lane keeps the others
    write_rw('h110, 32'h0008_8341);
    write_rw('h110, 32'hFFFF_0000, 4'b0010);
    expect_reg('h110, expected_rw['h110], "TRACK byte 1 alone");
    write_rw('h110, 32'h0000_00F0, 4'b0001);
    expect_reg('h110, expected_rw['h110], "TRACK byte 0 alone");

    // Address bits 1:0 are ignored on writes too
    write_reg(CLUTTER + 3, 32'h6);
    expected_rw[CLUTTER] = 6;
    expect_reg(CLUTTER, 6, "write with address bits 1:0 set");
  endtask

  task automatic check_unmapped();
    logic [31:0] value;
    bit error;
    int count = 0;
    $display("tb: every unmapped word address");
    for (int word = 0; word < 1024; word++) begin
      if (find(4 * word) >= 0) continue;
      count++;
      apb(1'b0, 12'(4 * word + (word % 4)), '0, '0, value, error);
      if (error !== 1'b1 || value !== 0)
        fail($sformatf("read of unmapped %03h: data %08h pslverr %b", 4 * word, value, error));
      apb(1'b1, 12'(4 * word), 32'hFFFF_FFFF, 4'($urandom), value, error);
      if (error !== 1'b1) fail($sformatf("write to unmapped %03h: pslverr %b", 4 * word, error));
    end
    $display("tb: %0d unmapped addresses, among them SLOT_CFG and SLOT_STATE of slots %0d to 63",
             count, NUM_SLOTS);
    check_all("after the unmapped writes");

    // Return to the reset set for the runs that follow
    foreach (reg_offset[index])
      if (reg_access[index] == READ_WRITE) write_rw(reg_offset[index], reg_reset[index]);
  endtask

  // Errors, W1C rules, interrupt enable and clear
  task automatic check_status_rules();
    longint anchor;
    int write_cycle;

    $display("tb: CTRL write with its byte strobe low does not start a run");
    program_timeline();
    write_rw(CTRL, 1, 4'b1110);
    step(20);
    expect_reg(STATUS, 0, "STATUS after a CTRL write without byte 0");
    expect_reg(CTRL, 0, "CTRL after a write without byte 0");

    $display("tb: four ramps, the first clipped, then one stray sample set");
    start_run();
    anchor = cycle + 40;
    ramps(anchor, 0, 4, 1'b1);
    wait_until(last_sample(anchor, 3) + 20);
    expect_reg(ERR_STATUS, 32'h1 << ERR_CLIP, "ERR_STATUS after a clipped chirp");
    expect_reg(IRQ_STATUS, 0, "IRQ_STATUS after a clipped chirp alone");
    expect_reg(ERR_COUNT0 + 4 * ERR_CLIP, 1, "CLIP count");
    adc_valid <= 1'b1;
    adc_data  <= lanes(1'b0);
    step();
    adc_valid <= 1'b0;
    step(200);
    expect_reg(ERR_STATUS, 32'h1 << ERR_CLIP | 32'h1 << ERR_STRAY,
               "ERR_STATUS after a stray sample set");
    expect_reg(ERR_COUNT0 + 4 * ERR_STRAY, 1, "STRAY count");
    expect_reg(IRQ_STATUS, 32'h1 << IRQ_ERROR, "IRQ_STATUS after a stray sample set");
    stop_and_drain();

    $display("tb: W1C with byte strobes");
    write_reg(ERR_STATUS, 32'hFFFF_FFFF, 4'b0000);
    expect_reg(ERR_STATUS, 32'h120, "ERR_STATUS after a W1C with no strobes");
    write_reg(ERR_STATUS, 32'h0000_0020, 4'b1110);
    expect_reg(ERR_STATUS, 32'h120, "ERR_STATUS after a W1C without byte 0");
    write_reg(ERR_STATUS, 32'h0);
    expect_reg(ERR_STATUS, 32'h120, "ERR_STATUS after writing zeros");
    expect_reg(ERR_COUNT0 + 4 * ERR_STRAY, 1, "STRAY count before its clear");
    write_reg(ERR_STATUS, 32'h0000_0FFF, 4'b0001);
    expect_reg(ERR_STATUS, 32'h100, "ERR_STATUS after clearing byte 0");
    expect_reg(ERR_COUNT0 + 4 * ERR_STRAY, 0, "STRAY count after its clear");
    expect_reg(ERR_COUNT0 + 4 * ERR_CLIP, 1, "CLIP count after clearing byte 0");
    write_reg(ERR_STATUS, 32'h0000_0FFF, 4'b0010);
    expect_reg(ERR_STATUS, 0, "ERR_STATUS after clearing byte 1");
    expect_reg(ERR_COUNT0 + 4 * ERR_CLIP, 0, "CLIP count after its clear");
    expect_reg(IRQ_STATUS, 32'h1 << IRQ_ERROR,
               "IRQ_STATUS.ERROR stays after ERR_STATUS is cleared");

    $display("tb: interrupt enable and clear, irq one cycle after the register");
    step(4);
    if (irq !== 1'b0) fail("irq high with IRQ_ENABLE clear");
    write_rw(IRQ_ENABLE, 32'hFFFF_FFF7);
    write_cycle = last_access;
    step(4);
    if (irq !== 1'b0) fail("irq high with only HOP_DONE, ALARM and CANDIDATE enabled");
    expect_reg(IRQ_ENABLE, 32'h7, "IRQ_ENABLE reserved bits");
    write_rw(IRQ_ENABLE, 32'h8);
    write_cycle = last_access;
    step(4);
    if (irq_history[(write_cycle+1)%256] !== 1'b0 || irq_history[(write_cycle+2)%256] !== 1'b1)
      fail($sformatf(
           "irq after the enable write: %b then %b, expected 0 then 1",
           irq_history[(write_cycle+1)%256],
           irq_history[(write_cycle+2)%256]
           ));
    write_rw(IRQ_ENABLE, 32'h0);
    write_cycle = last_access;
    step(4);
    if (irq_history[(write_cycle+1)%256] !== 1'b1 || irq_history[(write_cycle+2)%256] !== 1'b0)
      fail("irq does not fall one cycle after the enable is cleared");
    write_rw(IRQ_ENABLE, 32'h8);
    step(4);
    write_reg(IRQ_STATUS, 32'h8, 4'b1110);
    step(4);
    if (irq !== 1'b1) fail("irq cleared by a W1C without byte 0");
    write_reg(IRQ_STATUS, 32'h7);
    step(4);
    if (irq !== 1'b1) fail("irq cleared by a W1C of the other bits");
    write_reg(IRQ_STATUS, 32'h8);
    write_cycle = last_access;
    step(4);
    if (irq_history[(write_cycle+1)%256] !== 1'b1 || irq_history[(write_cycle+2)%256] !== 1'b0)
      fail("irq does not fall one cycle after IRQ_STATUS is cleared");
    expect_reg(IRQ_STATUS, 0, "IRQ_STATUS after its clear");
  endtask

  // A start waits while BUSY is high, and a cancel in the wait
  task automatic check_start_pending();
    longint anchor;
    logic [31:0] value;
    int polls;
    bit waited;
    program_timeline();
    // Poll STATUS at both parities of the two-cycle read, then cancel
    for (int round = 0; round < 3; round++) begin
      bit cancel;
      cancel = (round == 2);
      $display("tb: stop after a chirp, start again while busy%s", cancel ? ", then cancel" : "");
      start_run();
      expect_reg(HOP, 0, "HOP at the run start");
      read_reg(STATUS, value);
      if (value[ANCHORED]) fail("STATUS.ANCHORED at the run start");
      anchor = cycle + 40;
      ramp(anchor, 1'b0, 1'b0);
      write_reg(CTRL, 0);
      write_reg(CTRL, 1);
      read_reg(STATUS, value);
      if (value[RUNNING] || !value[BUSY] || !value[START_PENDING])
        fail($sformatf("STATUS %h right after the stop and the new start", value));
      if (cancel) begin
        write_reg(CTRL, 0);
        read_reg(STATUS, value);
        if (value[START_PENDING] || value[RUNNING])
          fail($sformatf("STATUS %h after the cancel", value));
        polls = 0;
        do begin
          read_reg(STATUS, value);
          polls++;
          if (value[RUNNING] || value[START_PENDING])
            fail($sformatf("STATUS %h after a cancel", value));
        end while (value[BUSY] && polls < 5000);
        step(500);
        read_reg(STATUS, value);
        if (value[RUNNING] || value[BUSY] || value[START_PENDING])
          fail($sformatf("STATUS %h long after the cancel", value));
        continue;
      end
      polls  = 0;
      waited = 1'b0;
      step(round);
      do begin
        read_reg(STATUS, value);
        polls++;
        if (value[START_PENDING] && !value[BUSY])
          fail($sformatf("STATUS %h: start pending while not busy", value));
        if (value[START_PENDING]) waited = 1'b1;
      end while (!value[RUNNING] && polls < 5000);
      if (!value[RUNNING] || value[START_PENDING] || value[ANCHORED])
        fail($sformatf("STATUS %h when the pending start took effect", value));
      if (!waited) fail("the start never waited");
      expect_reg(HOP, 0, "HOP after the restart");
      stop_and_drain();
    end
  endtask

  // CTRL.ENABLE cleared one cycle before, in or one cycle after the cycle of
  // a hop end (late 0, 1 or 2)
  task automatic check_hop_boundary_stop(input int late);
    longint anchor;
    longint hop_end;
    logic [31:0] value;
    bit error;
    program_timeline();
    $display("tb: ENABLE cleared in the cycle %s the hop end",
             (late == 0) ? "before" : (late == 1) ? "of" : "after");
    write_reg(IRQ_STATUS, 32'hF);
    write_reg(ERR_STATUS, 32'hFFF);
    start_run();
    evt_items = 0;
    first_record_cycle = -1;
    anchor = cycle + 40;
    hop_end = last_sample(anchor, RAMPS_PER_HOP - 1);
    fork
      ramps(anchor, 0, RAMPS_PER_HOP, 1'b0);
      begin
        wait_until(hop_end - 3 + late);
        apb(1'b1, CTRL, 32'h0, 4'h1, value, error);
        if (last_access != hop_end - 1 + late)
          fail($sformatf("stop write at cycle %0d, planned %0d", last_access, hop_end - 1 + late));
      end
    join
    wait_until(hop_end + L_DEC + 8 * NUM_SLOTS + 100);
    if (late > 0) begin
      if (first_record_cycle != hop_end + L_DEC)
        fail($sformatf(
             "first record of hop 0 presented at %0d, expected %0d",
             first_record_cycle,
             hop_end + L_DEC
             ));
      else if (first_record_beat[31:0] !== 0 || first_record_beat[35:32] !== 0)
        fail($sformatf("first record beat %h is not hop 0 slot 0", first_record_beat));
      if (evt_items != NUM_SLOTS)
        fail($sformatf("%0d records of hop 0, expected %0d", evt_items, NUM_SLOTS));
      expect_reg(IRQ_STATUS, 32'h1 << IRQ_HOP_DONE, "IRQ_STATUS after hop 0 was released");
      expect_reg(LAST_HOP, 0, "LAST_HOP after hop 0");
    end else begin
      if (evt_items != 0 || first_record_cycle >= 0)
        fail($sformatf("%0d records of a hop whose last ramp was dropped", evt_items));
      expect_reg(IRQ_STATUS, 0, "IRQ_STATUS after a stop before the hop end");
    end
    expect_reg(ERR_STATUS, 0, "ERR_STATUS after the stopped hop");
    stop_and_drain();
  endtask

  // Sample sets in every cycle saturate the STRAY count, then a reset in
  // mid-traffic with a record and a column partly taken
  task automatic check_saturation_and_reset(input int reset_cycles);
    longint anchor;
    logic [31:0] value;
    logic [31:0] count;
    int polls;
    program_timeline();
    $display("tb: one sample set every cycle until the STRAY count saturates");
    write_reg(ERR_STATUS, 32'hFFF);
    write_reg(IRQ_STATUS, 32'hF);
    write_rw(CLUTTER, 8);
    write_rw(IRQ_ENABLE, 32'hF);
    evt_sink  = 1;
    spec_sink = 1;
    start_run();
    anchor = cycle + 40;
    ramp(anchor, 1'b0, 1'b0);
    stray_stream = 1'b1;
    step(SATURATED + 100);
    read_reg(ERR_COUNT0 + 4 * ERR_STRAY, count);
    if (count !== SATURATED)
      fail($sformatf("STRAY count %0d after %0d stray cycles", count, SATURATED + 100));
    step(1000);
    read_reg(ERR_COUNT0 + 4 * ERR_STRAY, count);
    if (count !== SATURATED)
      fail($sformatf("STRAY count %0d, expected to stay at %0d", count, SATURATED));
    write_reg(ERR_STATUS, 32'h1 << ERR_STRAY);
    read_reg(ERR_COUNT0 + 4 * ERR_STRAY, count);
    if (count === 0 || count > 8)
      fail($sformatf("STRAY count %0d just after a clear under traffic", count));
    read_reg(ERR_STATUS, value);
    if (!value[ERR_STRAY] || !value[ERR_MISSING])
      fail($sformatf("ERR_STATUS %h under traffic", value));
    if (irq !== 1'b1) fail("irq low with ERROR set and enabled");

    $display("tb: wait for a record and a column partly taken");
    polls = 0;
    while (!(evt_tvalid && evt_beat > 0 && spec_tvalid && spec_beat > 8 && spec_beat < 120) && polls < 200_000) begin
      if (evt_items >= 1 && evt_sink == 1) evt_sink = 2;
      step();
      polls++;
    end
    if (polls >= 200_000) $fatal(1, "no partly taken record and column to reset in");
    $display(
        "tb: reset with record beat %0d and column beat %0d next, %0d records and %0d columns taken",
        evt_beat, spec_beat, evt_items, spec_items);
    reset_block(reset_cycles, 1'b0, ERR_COUNT0 + 4 * ERR_STRAY, 0, value);
    if (value !== 0) fail($sformatf("STRAY count %0d in the first access after reset", value));
    streams_after_reset = 1'b1;
    evt_sink = 0;
    spec_sink = 0;
    reset_expectations();
    step(3 * L_DEC);
    stray_stream = 1'b0;
    adc_valid <= 1'b0;
    check_all("after a reset in mid-traffic");
    streams_after_reset = 1'b0;
  endtask

  // SLOT_STATE after each run start: the table is built from the manual
  // settings and every generation advances
  task automatic check_slot_state();
    logic [31:0] want;
    logic [31:0] config_word;
    program_timeline();
    for (int run = 1; run <= 3; run++) begin
      $display("tb: SLOT_STATE after run start %0d", run);
      if (run == 2) write_rw(SLOT_CFG0, 32'h0F08_1E01);
      if (run == 3) write_rw(SLOT_CFG0 + 4 * (NUM_SLOTS - 1), 32'h0106_3201);
      start_run();
      for (int s = 0; s < NUM_SLOTS; s++) begin
        config_word = expected_rw[SLOT_CFG0+4*s];
        if (config_word[0])
          want = {config_word[19:16], config_word[27:24], config_word[15:8], 8'(run), 8'b0000_0011};
        else want = {4'd1, 4'd0, 8'd0, 8'(run), 8'd0};
        expect_reg('h300 + 4 * s, want, $sformatf("SLOT_STATE%0d after run start %0d", s, run));
      end

      // Set ENABLE again while running: no new start
      write_rw(CTRL, 1);
      step(20);
      expect_reg(STATUS, 32'h1 << RUNNING, "STATUS after ENABLE written again while running");
      read_reg('h300, want);
      if (want[15:8] !== 8'(run))
        fail($sformatf("generation %0d after ENABLE written again", want[15:8]));
      stop_and_drain();
    end
  endtask

  // Every error a port stimulus can raise, then each sticky bit cleared alone
  task automatic check_sticky_bits();
    localparam int EVT_DROP = 10;
    localparam int SPEC_DROP = 11;
    localparam int PAIR_GAP = 7;
    longint anchor;
    logic [31:0] status;
    logic [31:0] irq_bits;
    logic [31:0] want;
    logic [31:0] counts[12];
    int expected_counts[12];
    logic [31:0] released;
    int hops;
    program_timeline();
    write_rw('h108, 2);
    for (int s = 1; s < NUM_SLOTS; s++) write_rw(SLOT_CFG0 + 4 * s, 32'h0004_1001 + (s << 9));

    // Ramps 0 clipped, 2 missing, 5 with the wrong TX, 6 cut short by an
    // early strobe, a stray sample set, then two stray strobes that re-anchor
    $display("tb: faults on the ramps of hop 0 with both sinks stalled");
    evt_sink  = 3;
    spec_sink = 3;
    start_run();
    anchor = cycle + 40;
    ramp(anchor, 1'b0, 1'b1);
    ramp(anchor + SPACING, 1'b1 & (NUM_TX == 2), 1'b0);
    ramp(anchor + 3 * SPACING, 1'b1 & (NUM_TX == 2), 1'b0);
    ramp(anchor + 4 * SPACING, 1'b0, 1'b0);
    ramp(anchor + 5 * SPACING, 1'b1 & (NUM_TX == 1), 1'b0);
    ramp(anchor + 6 * SPACING, 1'b0, 1'b0, 100);
    ramp(anchor + 6 * SPACING + 500, 1'b1, 1'b0, 0);
    ramp(anchor + 7 * SPACING, 1'b1 & (NUM_TX == 2), 1'b0);
    adc_valid <= 1'b1;
    step();
    adc_valid <= 1'b0;
    ramp(anchor + 8 * SPACING + 700, 1'b0, 1'b0, 0);
    ramp(anchor + 9 * SPACING + 700, 1'b1 & (NUM_TX == 2), 1'b0, 0);

    // Fill both FIFOs with the records and columns of gap hops until they drop
    hops = (NUM_TX == 2) ? 4 : 10;
    $display("tb: %0d hops of missing ramps with the sinks stalled", hops);
    step(hops * RAMPS_PER_HOP * SPACING);
    stop_and_drain();

    read_reg(ERR_STATUS, status);
    for (int e = 0; e < 12; e++) read_reg(ERR_COUNT0 + 4 * e, counts[e]);
    want = 32'h0D6F | ((NUM_TX == 2) ? 32'h1 << PAIR_GAP : 0);
    $display("tb: ERR_STATUS %03h, counts %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", status,
             counts[0], counts[1], counts[2], counts[3], counts[4], counts[5], counts[6],
             counts[7], counts[8], counts[9], counts[10], counts[11]);
    if (status !== want) fail($sformatf("ERR_STATUS %03h, expected %03h", status, want));

    // Counts that follow from the stimulus and the FIFO sizes. MISSING
    // depends on where the stop falls and is only required to be nonzero.
    read_reg(LAST_HOP, released);
    released++;
    expected_counts = '{
        0,
        3,
        1,
        2,
        0,
        SAMPLES_PER_RAMP + 1,
        1,
        (NUM_TX == 2) ? 3 : 0,
        1,
        0,
        NUM_SLOTS * released - 16,
        NUM_SLOTS * released - ((NUM_TX == 2) ? 15 : 3)
    };
    $display("tb: %0d hops released", released);
    for (int e = 1; e < 12; e++)
      if (counts[e] !== expected_counts[e])
        fail($sformatf("ERR_COUNT%0d is %0d, expected %0d", e, counts[e], expected_counts[e]));
    for (int e = 0; e < 12; e++)
      if ((counts[e] == 0) == status[e])
        fail($sformatf("ERR_COUNT%0d is %0d with the bit %b", e, counts[e], status[e]));
    read_reg(IRQ_STATUS, irq_bits);
    if (irq_bits !== (32'h1 << IRQ_ERROR | 32'h1 << IRQ_HOP_DONE))
      fail($sformatf("IRQ_STATUS %h after the faults and the gap hops", irq_bits));

    // Each interrupt bit reaches irq through its own enable only
    write_rw(IRQ_ENABLE, 32'h6);
    step(4);
    if (irq !== 1'b0) fail("irq high with only ALARM and CANDIDATE enabled");
    write_rw(IRQ_ENABLE, 32'h1);
    step(4);
    if (irq !== 1'b1) fail("irq low with HOP_DONE set and enabled");
    write_rw(IRQ_ENABLE, 32'h0);

    $display("tb: each sticky bit cleared alone");
    for (int e = 0; e < 12; e++) begin
      write_reg(ERR_STATUS, 32'h1 << e);
      status[e] = 1'b0;
      counts[e] = 0;
      expect_reg(ERR_STATUS, status, $sformatf("ERR_STATUS after clearing bit %0d", e));
      for (int other = 0; other < 12; other++)
      expect_reg(ERR_COUNT0 + 4 * other, counts[other], $sformatf(
                 "ERR_COUNT%0d after clearing bit %0d", other, e));
    end
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      write_reg(IRQ_STATUS, 32'h1 << bit_index);
      irq_bits[bit_index] = 1'b0;
      expect_reg(IRQ_STATUS, irq_bits, $sformatf("IRQ_STATUS after clearing bit %0d", bit_index));
    end
    evt_sink  = 0;
    spec_sink = 0;
  endtask

  // A strobe and a sample set in one cycle: the sample set is taken first
  task automatic check_strobe_with_sample();
    longint anchor;
    program_timeline();
    write_reg(ERR_STATUS, 32'hFFF);
    write_reg(IRQ_STATUS, 32'hF);
    start_run();
    anchor = cycle + 40;

    // Ramp 1 gets its last sample set in the cycle of ramp 2's strobe, and
    // ramp 3's strobe shares its cycle with a stray sample set
    $display("tb: the last sample set of a ramp with the next strobe");
    ramp(anchor, 1'b0, 1'b0);
    ramp(anchor + SPACING, 1'b1 & (NUM_TX == 2), 1'b0, SAMPLES_PER_RAMP - 1);
    ramp(anchor + 2 * SPACING, 1'b0, 1'b0, SAMPLES_PER_RAMP, 1'b1);
    $display("tb: a stray sample set with a strobe");
    ramp(anchor + 3 * SPACING, 1'b1 & (NUM_TX == 2), 1'b0, SAMPLES_PER_RAMP, 1'b1);
    step(200);
    expect_reg(ERR_STATUS, 32'h1 << ERR_STRAY, "ERR_STATUS after the shared cycles");
    expect_reg(ERR_COUNT0 + 4 * ERR_STRAY, 1, "STRAY count after the shared cycles");
    expect_reg(IRQ_STATUS, 32'h1 << IRQ_ERROR, "IRQ_STATUS after the shared cycles");
    stop_and_drain();
    expect_reg(ERR_STATUS, 32'h1 << ERR_STRAY, "ERR_STATUS after the stop");
  endtask

  // Start after a chirp with the same stop and restart as check_start_pending,
  // and return the last sample's cycle
  task automatic restart_after_chirp(output longint chirp_end);
    longint anchor;
    start_run();
    anchor = cycle + 40;
    ramp(anchor, 1'b0, 1'b0);
    chirp_end = last_sample(anchor, 0);
    write_reg(CTRL, 0);
    write_reg(CTRL, 1);
  endtask

  // ENABLE cleared in the cycle in which a pending start takes effect
  task automatic check_cancel_edge();
    longint chirp_end;
    longint first_running[2];
    longint rise;
    int generation;
    logic [31:0] value;
    bit error;
    int polls;
    program_timeline();

    // Find the cycle of the pending start by polling at both parities
    for (int parity = 0; parity < 2; parity++) begin
      restart_after_chirp(chirp_end);
      step(parity);
      polls = 0;
      do begin
        read_reg(STATUS, value);
        polls++;
      end while (!value[RUNNING] && polls < 5000);
      if (!value[RUNNING]) $fatal(1, "the pending start never took effect");
      first_running[parity] = last_access - chirp_end;
      stop_and_drain();
    end
    rise = (first_running[0] < first_running[1]) ? first_running[0] : first_running[1];
    if (first_running[0] - first_running[1] != 1 && first_running[1] - first_running[0] != 1)
      $fatal(
          1,
          "pending start seen at %0d and %0d cycles after the chirp",
          first_running[0],
          first_running[1]
      );
    $display("tb: the pending start takes effect %0d cycles after the chirp's last sample", rise);

    // A start that took place would advance the generations
    $display("tb: ENABLE cleared in that cycle");
    read_reg('h300, value);
    generation = value[15:8];
    restart_after_chirp(chirp_end);
    wait_until(chirp_end + rise - 2);
    apb(1'b1, CTRL, 32'h0, 4'hF, value, error);
    if (last_access != chirp_end + rise)
      $fatal(1, "cancel at cycle %0d, planned %0d", last_access, chirp_end + rise);
    for (polls = 0; polls < 1000; polls++) begin
      read_reg(STATUS, value);
      if (value[RUNNING] || value[START_PENDING])
        fail($sformatf("STATUS %h after a cancel in the start cycle", value));
    end
    expect_reg(CTRL, 0, "CTRL after the cancel");
    read_reg('h300, value);
    if (value[15:8] !== 8'(generation + 1))
      fail($sformatf(
           "generation %0d after a cancelled start, %0d before the runs", value[15:8], generation));
  endtask

  // ------------------------------------------------------------------
  // Set cycles, W1C writes and irq next to them

  // Cause one error of a class after slot k of a timeline anchored in anchor,
  // one error of the same class before it, and return the set cycle U of the
  // second. The caller drives the second cause at U - 1 with pulse_error.
  task automatic prepare_error(input int error_bit, input int offset, input longint anchor,
                               inout int k, output longint set_cycle, output bit tx);
    longint base;
    ramp(anchor + k * SPACING, k % NUM_TX, 1'b0);
    k++;
    tx = 1'b0;
    case (error_bit)
      ERR_STRAY, ERR_EARLY: begin
        // Keep stray strobes of neighbouring slots off the ramp spacing
        base = anchor + (k - 1) * SPACING + SAMPLES_PER_RAMP + 100 + 40 * (offset + 1);
        pulse_at(base, error_bit == ERR_EARLY, error_bit == ERR_STRAY);
        set_cycle = base + 301;
      end
      ERR_CLIP: begin
        // A clipped ramp before the one the clear meets, set in t0 + 2
        ramp(anchor + k * SPACING, k % NUM_TX, 1'b1);
        k++;
        tx = k % NUM_TX;
        set_cycle = last_sample(anchor, k) + 2;
        k++;
      end
      ERR_WRONG_TX: begin
        pulse_at(anchor + k * SPACING + 1, 1'b1, 1'b0, !(k % NUM_TX));
        k++;
        tx = !(k % NUM_TX);
        set_cycle = anchor + k * SPACING + 2;
        k++;
      end
      default: begin
        // Leave two slots out; the second window closes in E + TOL + 1
        k++;
        set_cycle = anchor + k * SPACING + 1 + TOLERANCE + 2;
        k++;
      end
    endcase
  endtask

  task automatic pulse_error(input int error_bit, input longint set_cycle, input bit tx);
    if (error_bit == ERR_CLIP) ramp(set_cycle - SAMPLES_PER_RAMP - 3, tx, 1'b1);
    else if (error_bit != ERR_MISSING)
      pulse_at(set_cycle - 1, error_bit != ERR_STRAY, error_bit == ERR_STRAY, tx);
  endtask

  function automatic string near(input int offset);
    return (offset < 0) ? "U - 1" : (offset > 0) ? "U + 1" : "U";
  endfunction

  // W1C of ERR_STATUS in U - 1, U and U + 1 for five error classes
  task automatic check_clear_meets_set();
    int classes[5] = '{ERR_STRAY, ERR_EARLY, ERR_WRONG_TX, ERR_MISSING, ERR_CLIP};
    string names[5] = '{"STRAY", "EARLY", "WRONG_TX", "MISSING", "CLIP"};
    longint anchor;
    longint set_cycle;
    longint base;
    logic [31:0] status;
    logic [31:0] count;
    logic [31:0] unused;
    bit tx;
    int k = 0;
    program_timeline();
    write_reg(ERR_STATUS, 32'hFFF);
    write_reg(IRQ_STATUS, 32'hF);
    start_run();
    anchor = cycle + 40;
    foreach (classes[index]) begin
      for (int offset = -1; offset <= 1; offset++) begin
        $display("tb: %s set in cycle U, W1C with its access phase in %s", names[index],
                 near(offset));
        prepare_error(classes[index], offset, anchor, k, set_cycle, tx);
        fork
          pulse_error(classes[index], set_cycle, tx);
          access_at(set_cycle + offset, 1'b1, ERR_STATUS, 32'h1 << classes[index], unused);
        join
        step(4);
        read_reg(ERR_STATUS, status);
        read_reg(ERR_COUNT0 + 4 * classes[index], count);
        if (status[classes[index]] !== (offset <= 0) || count !== ((offset <= 0) ? 1 : 0))
          fail($sformatf(
               "%s with the W1C in %s: bit %b count %0d, expected %b and %0d",
               names[index],
               near(offset),
               status[classes[index]],
               count,
               offset <= 0,
               (offset <= 0) ? 1 : 0
               ));
      end
    end

    // Errors of one class in consecutive cycles
    ramp(anchor + k * SPACING, k % NUM_TX, 1'b0);
    k++;
    write_reg(ERR_STATUS, 32'hFFF);
    base = anchor + (k - 1) * SPACING + SAMPLES_PER_RAMP + 100;
    $display("tb: stray sample sets and stray strobes in two consecutive cycles");
    pulse_at(base, 1'b0, 1'b1);
    pulse_at(base + 1, 1'b0, 1'b1);
    pulse_at(base + 200, 1'b1, 1'b0);
    pulse_at(base + 201, 1'b1, 1'b0);
    step(4);
    expect_reg(ERR_COUNT0 + 4 * ERR_STRAY, 2, "STRAY count after two consecutive sample sets");
    expect_reg(ERR_COUNT0 + 4 * ERR_EARLY, 2, "EARLY count after two consecutive strobes");

    // A read with its setup phase in U returns the count before the error
    $display("tb: ERR_COUNT read with its setup phase in U and in U + 1");
    set_cycle = base + 401;
    fork
      pulse_at(set_cycle - 1, 1'b0, 1'b1);
      access_at(set_cycle + 1, 1'b0, ERR_COUNT0 + 4 * ERR_STRAY, 0, count);
    join
    if (count !== 2) fail($sformatf("STRAY count %0d read from its set cycle, expected 2", count));
    set_cycle = base + 501;
    fork
      pulse_at(set_cycle - 1, 1'b0, 1'b1);
      access_at(set_cycle + 2, 1'b0, ERR_COUNT0 + 4 * ERR_STRAY, 0, count);
    join
    if (count !== 4) fail($sformatf("STRAY count %0d read from U + 1, expected 4", count));
    write_reg(ERR_STATUS, 32'hFFF);
    fork
      pulse_at(set_cycle + 99, 1'b0, 1'b1);
      access_at(set_cycle + 101, 1'b0, ERR_STATUS, 0, status);
    join
    if (status !== 32'h0)
      fail($sformatf("ERR_STATUS %03h read from the set cycle after a clear", status));
    expect_reg(ERR_STATUS, 32'h1 << ERR_STRAY, "ERR_STATUS after the set cycle");
    stop_and_drain();
  endtask

  // irq against the registers one cycle before, for a set in U and a write in w
  task automatic expect_irq(input longint first, input longint last, input logic want[$],
                            input string what);
    for (longint c = first; c <= last; c++)
      if (irq_in(c) !== want[c-first])
        fail($sformatf("%s: irq %b in cycle %0d, expected %b", what, irq_in(c), c, want[c-first]));
  endtask

  task automatic check_irq_delay();
    longint anchor;
    longint set_cycle;
    logic [31:0] value;
    logic want[$];
    bit tx;
    bit status_before;
    bit enable_before;
    int k = 0;
    program_timeline();
    write_reg(ERR_STATUS, 32'hFFF);
    write_reg(IRQ_STATUS, 32'hF);
    write_rw(IRQ_ENABLE, 32'h1 << IRQ_ERROR);
    start_run();
    anchor = cycle + 40;

    // A set with ERROR enabled
    $display("tb: irq after a set in cycle U");
    write_reg(IRQ_STATUS, 32'hF);
    prepare_error(ERR_STRAY, 0, anchor, k, set_cycle, tx);
    write_reg(IRQ_STATUS, 32'hF);
    pulse_error(ERR_STRAY, set_cycle, tx);
    step(6);
    want = '{0, 0, 0, 1, 1};
    expect_irq(set_cycle - 1, set_cycle + 3, want, "set in U");

    // W1C of IRQ_STATUS.ERROR next to the set; the bit is set before it
    for (int offset = -1; offset <= 1; offset++) begin
      $display("tb: W1C of IRQ_STATUS.ERROR in %s", near(offset));
      prepare_error(ERR_STRAY, offset, anchor, k, set_cycle, tx);
      fork
        pulse_error(ERR_STRAY, set_cycle, tx);
        access_at(set_cycle + offset, 1'b1, IRQ_STATUS, 32'h1 << IRQ_ERROR, value);
      join
      step(6);
      want.delete();
      for (longint c = set_cycle - 1; c <= set_cycle + 4; c++)
        want.push_back((c - 1 <= set_cycle + offset) || (c - 1 >= set_cycle + 1 && offset <= 0));
      expect_irq(set_cycle - 1, set_cycle + 4, want, {"W1C in ", near(offset)});
      read_reg(IRQ_STATUS, value);
      if (value[IRQ_ERROR] !== (offset <= 0))
        fail($sformatf("IRQ_STATUS %h after the W1C in %s", value, near(offset)));
    end

    // IRQ_ENABLE written next to the set, with the bit clear before it
    for (int offset = -1; offset <= 1; offset++) begin
      $display("tb: IRQ_ENABLE written in %s", near(offset));
      write_rw(IRQ_ENABLE, 32'h0);
      prepare_error(ERR_STRAY, offset, anchor, k, set_cycle, tx);
      write_reg(IRQ_STATUS, 32'hF);
      fork
        pulse_error(ERR_STRAY, set_cycle, tx);
        access_at(set_cycle + offset, 1'b1, IRQ_ENABLE, 32'h1 << IRQ_ERROR, value);
      join
      expected_rw[IRQ_ENABLE] = 32'h1 << IRQ_ERROR;
      step(6);
      want.delete();
      for (longint c = set_cycle - 1; c <= set_cycle + 4; c++)
        want.push_back((c - 1 >= set_cycle + 1) && (c - 1 >= set_cycle + offset + 1));
      expect_irq(set_cycle - 1, set_cycle + 4, want, {"IRQ_ENABLE in ", near(offset)});
    end

    // HOP_DONE of hop 0, set in X + 1 = T_end + L_DEC - 2, meets a W1C in that cycle
    $display("tb: HOP_DONE of hop 0 with a W1C in its set cycle");
    write_rw(IRQ_ENABLE, 32'h1 << IRQ_HOP_DONE);
    write_reg(IRQ_STATUS, 32'hF);
    first_record_cycle = -1;
    set_cycle = last_sample(anchor, RAMPS_PER_HOP - 1) + L_DEC - 2;
    fork
      ramps(anchor, k, RAMPS_PER_HOP - k, 1'b0);
      access_at(set_cycle, 1'b1, IRQ_STATUS, 32'h1 << IRQ_HOP_DONE, value);
    join
    step(6);
    want = '{0, 0, 0, 1, 1};
    expect_irq(set_cycle - 1, set_cycle + 3, want, "HOP_DONE with a W1C in U");
    if (first_record_cycle != set_cycle + 2)
      fail($sformatf("first record beat in cycle %0d, irq rose in %0d", first_record_cycle,
                     set_cycle + 2));
    read_reg(IRQ_STATUS, value);
    if (value[IRQ_HOP_DONE] !== 1'b1) fail($sformatf("IRQ_STATUS %h after hop 0", value));
    stop_and_drain();
  endtask

  // ------------------------------------------------------------------
  // ANCHORED and HOP around stops and starts

  task automatic expect_stopped_status(input string what);
    logic [31:0] value;
    read_reg(STATUS, value);
    if (value[RUNNING] || value[ANCHORED])
      fail($sformatf("%s: STATUS %h, RUNNING and ANCHORED must be low", what, value));
    expect_reg(HOP, 0, {what, ": HOP"});
  endtask

  task automatic expect_stopped_status_running(input string what);
    logic [31:0] value;
    read_reg(STATUS, value);
    if (!value[RUNNING] || value[ANCHORED] || value[START_PENDING])
      fail($sformatf("%s: STATUS %h, expected running and not anchored", what, value));
    expect_reg(HOP, 0, {what, ": HOP"});
  endtask

  task automatic check_anchored();
    longint anchor;
    longint stop_cycle;
    logic [31:0] value;
    int polls;
    program_timeline();
    start_run();
    read_reg(STATUS, value);
    if (value[ANCHORED]) fail($sformatf("STATUS %h at the run start", value));
    expect_reg(HOP, 0, "HOP at the run start");

    // Anchor in cycle u: a read whose setup phase is in u sees it low
    $display("tb: STATUS read with its setup phase in the cycle of the anchoring strobe");
    anchor = cycle + 40;
    fork
      ramp(anchor, 1'b0, 1'b0);
      access_at(anchor + 2, 1'b0, STATUS, 0, value);
    join
    if (value[ANCHORED]) fail($sformatf("STATUS %h read from the anchoring cycle", value));
    read_reg(STATUS, value);
    if (!value[ANCHORED]) fail($sformatf("STATUS %h after the anchoring strobe", value));

    // Two hops and the release of hop 1
    $display("tb: two hops and the release of hop 1");
    for (int k = 1; k < 2 * RAMPS_PER_HOP + 3; k++) begin
      ramp(anchor + k * SPACING, k % NUM_TX, 1'b0);
      if (k == RAMPS_PER_HOP + 4) expect_reg(HOP, 1, "HOP in hop 1");
    end
    expect_reg(HOP, 2, "HOP in hop 2");
    expect_reg(LAST_HOP, 1, "LAST_HOP after the release of hop 1");

    // Stop: the first read after it
    $display("tb: STATUS, HOP and LAST_HOP right after a stop and while busy");
    write_reg(CTRL, 0);
    stop_cycle = last_access;
    read_reg(STATUS, value);
    if (value[RUNNING] || value[ANCHORED])
      fail($sformatf("STATUS %h in the first read after the stop", value));
    expect_reg(HOP, 0, "HOP in the second read after the stop");
    polls = 0;
    do begin
      read_reg(STATUS, value);
      if (value[ANCHORED]) fail($sformatf("STATUS %h while stopped", value));
      expect_reg(HOP, 0, "HOP while stopped");
      polls++;
    end while (value[BUSY] && polls < 3000);
    expect_reg(LAST_HOP, 1, "LAST_HOP after the stop");

    // Start again, then a stop and a start while busy
    $display("tb: a start, a stop and a start while busy");
    start_run();
    expect_stopped_status_running("after the restart");
    anchor = cycle + 40;
    for (int k = 0; k < 2; k++) ramp(anchor + k * SPACING, k % NUM_TX, 1'b0);
    write_reg(CTRL, 0);
    expect_reg(HOP, 0, "HOP in the first read after the second stop");
    write_reg(CTRL, 1);
    polls = 0;
    do begin
      read_reg(STATUS, value);
      if (value[ANCHORED]) fail($sformatf("STATUS %h with a start pending", value));
      expect_reg(HOP, 0, "HOP with a start pending");
      polls++;
    end while (!value[RUNNING] && polls < 3000);
    if (!value[RUNNING]) $fatal(1, "the pending start never took effect");
    expect_stopped_status_running("after the pending start");
    expect_reg(LAST_HOP, 1, "LAST_HOP after two starts");

    // Anchor the new run in cycle u: a read whose setup phase is in u + 1 sees it
    $display("tb: STATUS read with its setup phase in the cycle after the anchoring strobe");
    anchor = cycle + 40;
    fork
      ramp(anchor, 1'b0, 1'b0);
      access_at(anchor + 3, 1'b0, STATUS, 0, value);
    join
    if (!value[ANCHORED] || !value[RUNNING])
      fail($sformatf("STATUS %h read from the cycle after the anchoring strobe", value));
    expect_reg(HOP, 0, "HOP after the new anchor");
    stop_and_drain();
    expect_stopped_status("after the last stop");
  endtask


  // ------------------------------------------------------------------
  // BUSY after a stop against the cycle in which it falls

  // Read STATUS with its setup phase in cycle when and compare BUSY
  task automatic expect_busy(input longint when, input bit want, input string what);
    logic [31:0] value;
    access_at(when + 1, 1'b0, STATUS, 0, value);
    if (value[BUSY] !== want || value[RUNNING])
      fail($sformatf("%s: STATUS %h read from cycle %0d, BUSY expected %b", what, value, when, want));
  endtask

  // BUSY at its fall F: round 0 reads from F - 1 and F + 1, round 1 from F,
  // round 2 starts again and reads RUNNING in F - 1, round 3 in F
  task automatic busy_checks(input longint stop_cycle, input longint fall, input int round,
                             input string what);
    logic [31:0] value;
    $display("tb: %s in cycle %0d, BUSY to fall in cycle %0d, round %0d", what, stop_cycle, fall,
             round);
    case (round)
      0: begin
        expect_busy(fall - 1, 1'b1, what);
        expect_busy(fall + 1, 1'b0, what);
      end
      1: expect_busy(fall, 1'b0, what);
      default: begin
        access_at(stop_cycle + 2, 1'b1, CTRL, 1, value);
        access_at(fall + round - 3, 1'b0, STATUS, 0, value);
        if (value[RUNNING] !== (round == 3) || value[START_PENDING] !== (round == 2) || !value[BUSY])
          fail($sformatf(
               "%s: STATUS %h with the access phase in cycle %0d, the start is due in %0d",
               what,
               value,
               fall + round - 3,
               fall
               ));
        expect_reg(HOP, 0, "HOP after the start");
      end
    endcase
  endtask

  // Stop in an acquisition (scenario 0), after a complete slow-time sample
  // (scenario 1) or late cycles after a hop end (scenario 2)
  task automatic busy_round(input int scenario, input int late, input int round);
    longint anchor;
    longint stop_cycle;
    longint chirp_end;
    logic [31:0] value;
    start_run();
    anchor = cycle + 40;
    case (scenario)
      0: begin
        stop_cycle = anchor + 51;
        fork
          ramp(anchor, 1'b0, 1'b0);
          begin
            access_at(stop_cycle, 1'b1, CTRL, 0, value);
            busy_checks(stop_cycle, stop_cycle + 2, round, "stop in an acquisition");
          end
        join
      end
      1: begin
        for (int k = 0; k < NUM_TX; k++) ramp(anchor + k * SPACING, k % NUM_TX, 1'b0);
        chirp_end  = last_sample(anchor, NUM_TX - 1);
        stop_cycle = chirp_end + 200;
        access_at(stop_cycle, 1'b1, CTRL, 0, value);
        busy_checks(stop_cycle, chirp_end + 4 * SAMPLES_PER_RAMP + K_CLUT + PASS_CYCLES + 4, round,
                    "stop after slow-time sample 0");
      end
      default: begin
        chirp_end  = last_sample(anchor, RAMPS_PER_HOP - 1);
        stop_cycle = chirp_end + late;
        fork
          ramps(anchor, 0, RAMPS_PER_HOP, 1'b0);
          access_at(stop_cycle, 1'b1, CTRL, 0, value);
        join
        busy_checks(stop_cycle, chirp_end + BUSY_WORST, round,
                    $sformatf("stop in T_end + %0d", late));
      end
    endcase
    stop_and_drain();
  endtask

  task automatic check_busy_after_stop();
    cycle_budget = 2_000_000;
    program_timeline();
    for (int round = 0; round < 2; round++) busy_round(0, 0, round);
    for (int round = 0; round < 2; round++) busy_round(1, 0, round);
    for (int round = 0; round < 2; round++) busy_round(2, 0, round);
    busy_round(2, 1, 0);
  endtask

  // A start written while busy takes effect in the cycle in which BUSY falls
  task automatic check_start_at_fall();
    program_timeline();
    for (int round = 2; round < 4; round++) busy_round(2, 0, round);
  endtask

  // ------------------------------------------------------------------
  // Reads whose PWDATA changes between the setup and access phases

  // Read with random PWDATA in the setup phase and its inverse in the access phase
  task automatic read_flipped(input logic [11:0] address, output logic [31:0] value);
    logic [31:0] data;
    bit error;
    data = $urandom;
    apb(1'b0, address, data, 4'd0, value, error, 1'b1, ~data);
    if (error !== 1'b0) fail($sformatf("pslverr on a read of %03h with changing PWDATA", address));
  endtask

  task automatic expect_changing(input logic [11:0] address, input logic [31:0] setup_data,
                                 input logic [31:0] access_data, input logic [31:0] want,
                                 input string what);
    logic [31:0] value;
    bit error;
    apb(1'b0, address, setup_data, 4'd0, value, error, 1'b1, access_data);
    if (error !== 1'b0 || value !== want)
      fail($sformatf(
           "%s: %03h reads %08h with pslverr %b and PWDATA %08h then %08h, expected %08h",
           what,
           address,
           value,
           error,
           setup_data,
           access_data,
           want
           ));
  endtask

  // Every register twice, with PWDATA 0 then 1 and with random data then its inverse
  task automatic check_all_changing(input string what);
    logic [31:0] want;
    logic [31:0] data;
    foreach (reg_offset[index]) begin
      want = (reg_access[index] == READ_WRITE) ? expected_rw[reg_offset[index]] : reg_reset[index];
      data = $urandom;
      expect_changing(reg_offset[index], 32'h0, 32'h1, want, {what, " ", reg_name[index]});
      expect_changing(reg_offset[index], data, ~data, want, {what, " ", reg_name[index]});
    end
  endtask

  // Poll STATUS with changing reads until RUNNING rises
  task automatic poll_start_changing(input string what, output bit waited);
    logic [31:0] value;
    int polls = 0;
    waited = 1'b0;
    do begin
      read_flipped(STATUS, value);
      polls++;
      if (value[START_PENDING] && !value[BUSY])
        fail($sformatf("%s: STATUS %h, start pending while not busy", what, value));
      if (value[ANCHORED])
        fail($sformatf("%s: STATUS %h, anchored before any strobe", what, value));
      if (value[START_PENDING]) waited = 1'b1;
    end while (!value[RUNNING] && polls < 5000);
    if (!value[RUNNING]) $fatal(1, "%s: STATUS.RUNNING never rose", what);
    if (value[START_PENDING]) fail($sformatf("%s: STATUS %h when the run started", what, value));
    $display("tb: %s: RUNNING after %0d reads%s", what, polls,
             waited ? ", START_PENDING seen" : "");
  endtask

  task automatic check_read_data();
    logic [31:0] value;
    bit waited;
    int polls;
    longint anchor;

    // Read ID with PWDATA 0 in the setup phase and 1 in the access phase
    $display("tb: ID read with PWDATA 0 then 1");
    expect_changing(ID, 32'h0, 32'h1, 32'h4252_4B52, "ID with PWDATA 0 then 1");

    // Walk the table at reset and after random writes
    $display("tb: every register at its reset value read with changing PWDATA");
    check_all_changing("reset value");
    $display("tb: random writes to the RW registers but CTRL, then every register read again");
    foreach (reg_offset[index])
    if (reg_access[index] == READ_WRITE && reg_offset[index] != CTRL)
      write_rw(reg_offset[index], $urandom);
    for (int pass = 0; pass < 2; pass++)
      check_all_changing($sformatf("after the writes, pass %0d", pass));

    // Check that CTRL reads with ENABLE's data bit set start no run
    $display("tb: CTRL reads with PWDATA bit 0 set in one phase");
    expect_changing(CTRL, 32'h1, 32'h0, 32'h0, "CTRL with PWDATA 1 then 0");
    expect_changing(CTRL, 32'h0, 32'hFFFF_FFFF, 32'h0, "CTRL with PWDATA 0 then all ones");
    step(20);
    expect_changing(STATUS, 32'h0, 32'h1, 32'h0, "STATUS after CTRL reads");

    // Return to the reset set for the run
    foreach (reg_offset[index])
    if (reg_access[index] == READ_WRITE) write_rw(reg_offset[index], reg_reset[index]);
    program_timeline();

    // Start an idle block and anchor the run
    $display("tb: run start with STATUS read under changing PWDATA");
    write_rw(CTRL, 1, 4'b0001);
    poll_start_changing("start of an idle block", waited);
    anchor = cycle + 40;
    ramp(anchor, 1'b0, 1'b0);
    read_flipped(STATUS, value);
    if (!value[RUNNING] || !value[ANCHORED] || value[START_PENDING])
      fail($sformatf("STATUS %h after the anchoring strobe", value));
    expect_changing(CTRL, 32'h0, 32'h0, 32'h1, "CTRL while running");

    // Check that reads with all-ones PWDATA clear no W1C bit
    $display("tb: ERR_STATUS and IRQ_STATUS read with all-ones PWDATA after a stray sample set");
    wait_until(last_sample(anchor, 0) + 20);
    adc_valid <= 1'b1;
    adc_data  <= lanes(1'b0);
    step();
    adc_valid <= 1'b0;
    step(20);
    expect_changing(ERR_STATUS, 32'h0, 32'hFFFF_FFFF, 32'h1 << ERR_STRAY,
                    "ERR_STATUS after a stray");
    expect_changing(ERR_STATUS, 32'hFFFF_FFFF, 32'h0, 32'h1 << ERR_STRAY, "ERR_STATUS read again");
    expect_changing(ERR_COUNT0 + 4 * ERR_STRAY, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1, "STRAY count");
    expect_changing(IRQ_STATUS, 32'h0, 32'hF, 32'h1 << IRQ_ERROR, "IRQ_STATUS after a stray");
    expect_changing(IRQ_STATUS, 32'hF, 32'h0, 32'h1 << IRQ_ERROR, "IRQ_STATUS read again");

    // Stop after the chirp and start again while busy
    $display("tb: stop and a start that waits for the fall of BUSY");
    write_rw(CTRL, 0);
    write_rw(CTRL, 1);
    read_flipped(STATUS, value);
    if (value[RUNNING] || !value[BUSY] || !value[START_PENDING])
      fail($sformatf("STATUS %h right after the stop and the new start", value));
    poll_start_changing("start while busy", waited);
    if (!waited) fail("the start never waited");
    expect_changing(HOP, 32'h0, 32'h1, 0, "HOP after the waiting start");
    expect_changing(CTRL, 32'h1, 32'h0, 32'h1, "CTRL after the waiting start");

    // Stop and poll until BUSY falls
    $display("tb: stop with STATUS read under changing PWDATA until BUSY falls");
    write_rw(CTRL, 0);
    polls = 0;
    do begin
      read_flipped(STATUS, value);
      polls++;
      if (value[RUNNING] || value[ANCHORED] || value[START_PENDING])
        fail($sformatf("STATUS %h after the stop", value));
    end while (value[BUSY] && polls < 20000);
    if (value[BUSY]) $fatal(1, "STATUS.BUSY stays high after the stop");
    expect_changing(HOP, 32'hFFFF_FFFF, 32'h0, 0, "HOP after the stop");
    expect_changing(ERR_STATUS, 32'h0, 32'hFFF, 32'h1 << ERR_STRAY, "ERR_STATUS after the stop");

    // Hold reads through a reset, each followed at once by a changing read
    for (int round = 0; round < 2; round++) begin
      access_held(round, 1'b0, STATUS, $urandom, 1'b1);
      reset_expectations();
      expect_changing(ID, 32'h0, 32'h1, 32'h4252_4B52, "ID right after a held read");
      expect_changing(ERR_STATUS, 32'h0, 32'hFFF, 0, "ERR_STATUS right after a held read");
    end

    // Release a two-cycle reset into the setup phase of an ID read
    $display("tb: ID read with changing PWDATA in the first cycle after a reset");
    rst_n <= 1'b0;
    step(2);
    rst_n <= 1'b1;
    expect_changing(ID, 32'h0, 32'h1, 32'h4252_4B52, "ID in the first cycle after a reset");
    check_all_changing("after the last reset");

    // Check that a run still starts from a normal write
    start_run();
    stop_and_drain();
  endtask

  // Each part starts from its own reset, so one part's failure leaves the others to run
  initial begin
    string part;
    if (!$value$plusargs("part=%s", part)) $fatal(1, "no +part= given");
    $display("tb_regs_spec: part %s, %0d TX, %0d samples, %0d slots", part, NUM_TX,
             SAMPLES_PER_RAMP, NUM_SLOTS);
    build_table();
    check_reset_values();
    case (part)
      "map": begin
        check_read_only();
        check_read_write();
        check_unmapped();
      end
      "status": check_status_rules();
      "slots": check_slot_state();
      "sticky": check_sticky_bits();
      "meet": check_strobe_with_sample();
      "cancel": check_cancel_edge();
      "start": check_start_pending();
      "stop-before": check_hop_boundary_stop(0);
      "stop-at": check_hop_boundary_stop(1);
      "stop-after": check_hop_boundary_stop(2);
      "reset": check_saturation_and_reset(6);
      "reset-short": check_saturation_and_reset(1);
      "reset-held": check_reset_held();
      "w1c": check_clear_meets_set();
      "irq": check_irq_delay();
      "anchored": check_anchored();
      "busy": check_busy_after_stop();
      "busy-start": check_start_at_fall();
      "read-data": check_read_data();
      default: $fatal(1, "unknown part %s", part);
    endcase
    if (errors == 0) $display("PASS tb_regs_spec");
    else $fatal(1, "FAIL tb_regs_spec: %0d errors", errors);
    $finish;
  end

endmodule
