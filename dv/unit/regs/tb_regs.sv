// Register file testbench

`timescale 1ns / 1ps

module tb_regs #(
    parameter NUM_TX           = 1,
    parameter SAMPLES_PER_RAMP = 256,
    parameter NUM_SLOTS        = 2
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam int CYCLE_BUDGET = 200_000;
  localparam int MAX_REGS = 64;
  localparam int MAX_FIELDS = 64;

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
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        evt_tvalid;
  logic [63:0] evt_tdata;
  logic        evt_tlast;
  logic        spec_tvalid;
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
      .s_apb_pprot       (3'd0),
      .s_apb_prdata      (prdata),
      .s_apb_pready      (pready),
      .s_apb_pslverr     (pslverr),
      .m_axis_evt_tvalid (evt_tvalid),
      .m_axis_evt_tready (1'b1),
      .m_axis_evt_tdata  (evt_tdata),
      .m_axis_evt_tlast  (evt_tlast),
      .m_axis_spec_tvalid(spec_tvalid),
      .m_axis_spec_tready(1'b1),
      .m_axis_spec_tdata (spec_tdata),
      .m_axis_spec_tlast (spec_tlast),
      .irq               (irq)
  );

  // Register table from the C header
  string       reg_kind       [  MAX_REGS];
  int unsigned reg_offset     [  MAX_REGS];
  int unsigned reg_reset      [  MAX_REGS];
  int          num_regs = 0;
  int unsigned fld_offset     [MAX_FIELDS];
  int          fld_shift      [MAX_FIELDS];
  int          fld_bits       [MAX_FIELDS];
  int          fld_low        [MAX_FIELDS];
  int          fld_high       [MAX_FIELDS];
  int          fld_signed     [MAX_FIELDS];
  int          num_fields = 0;
  int          errors = 0;
  longint      cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_BUDGET) $fatal(1, "cycle budget of %0d spent", CYCLE_BUDGET);
  end

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic step(input int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic load_table();
    int    file;
    string word;
    string kind;
    int unsigned offset, value;
    int shift, bits, low, high, sgn;
    if (!$value$plusargs("table=%s", word)) $fatal(1, "no +table= given");
    file = $fopen(word, "r");
    if (file == 0) $fatal(1, "cannot open %s", word);
    forever begin
      if ($fscanf(file, "%s", word) != 1) $fatal(1, "register table ends without its end line");
      if (word == "end") break;
      if (word == "reg") begin
        if ($fscanf(file, "%s %h %h", kind, offset, value) != 3) $fatal(1, "unparsed reg line");
        reg_kind[num_regs]   = kind;
        reg_offset[num_regs] = offset;
        reg_reset[num_regs]  = value;
        num_regs++;
      end else if (word == "field") begin
        if ($fscanf(file, "%h %d %d %d %d %d", offset, shift, bits, low, high, sgn) != 6)
          $fatal(1, "unparsed field line");
        fld_offset[num_fields] = offset;
        fld_shift[num_fields]  = shift;
        fld_bits[num_fields]   = bits;
        fld_low[num_fields]    = low;
        fld_high[num_fields]   = high;
        fld_signed[num_fields] = sgn;
        num_fields++;
      end else begin
        $fatal(1, "unknown table line %s", word);
      end
    end
    $fclose(file);
    $display("register table: %0d registers, %0d fields", num_regs, num_fields);
  endtask

  // APB transfers, setup then access phase
  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read, output bit error);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= write ? strobe : 4'd0;
    step();
    penable <= 1'b1;
    step();
    if (!pready) fail($sformatf("pready low in the access phase at %03h", address));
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
    if (error) fail($sformatf("pslverr on a write to %03h", address));
  endtask

  task automatic read_reg(input logic [11:0] address, output logic [31:0] value);
    bit error;
    apb(1'b0, address, '0, '0, value, error);
    if (error) fail($sformatf("pslverr on a read of %03h", address));
  endtask

  function automatic int find_reg(input int unsigned offset);
    for (int index = 0; index < num_regs; index++) if (reg_offset[index] == offset) return index;
    return -1;
  endfunction

  // Stored value of a RW register after a write, from the field table
  function automatic logic [31:0] stored(input int unsigned offset, input logic [31:0] old,
                                         input logic [31:0] data, input logic [3:0] strobe);
    logic [31:0] merged;
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++)
    merged[8*lane+:8] = strobe[lane] ? data[8*lane+:8] : old[8*lane+:8];
    result = '0;
    for (int index = 0; index < num_fields; index++) begin
      if (fld_offset[index] == offset) begin
        longint value;
        longint mask;
        mask  = (64'd1 << fld_bits[index]) - 1;
        value = (merged >> fld_shift[index]) & mask;
        if (fld_signed[index]) begin
          if (value >= (mask + 1) / 2) value -= mask + 1;
          if (value < fld_low[index]) value = fld_low[index];
          if (value > fld_high[index]) value = fld_high[index];
        end else begin
          if (value < longint'(unsigned'(fld_low[index]))) value = unsigned'(fld_low[index]);
          if (value > longint'(unsigned'(fld_high[index]))) value = unsigned'(fld_high[index]);
        end
        result |= 32'((value & mask) << fld_shift[index]);
      end
    end
    return result;
  endfunction

  // Start a read of ID in reset and leave it open after three cycles of access phase
  task automatic read_id_in_reset();
    psel  <= 1'b1;
    paddr <= REG_ID;
    step();
    penable <= 1'b1;
    step(3);
    if (pready) fail("pready high during reset");
  endtask

  // Watch pready, irq and the streams during reset
  always @(posedge clk) begin
    if (!rst_n && (pready || irq || evt_tvalid || spec_tvalid)) fail("output active during reset");
  end

  initial begin
    logic [31:0] value;
    logic [31:0] shadow[int unsigned];
    bit error;
    int index;
    int latency;
    int unmapped[$];

    $display("tb_regs: %0d slots", NUM_SLOTS);
    load_table();

    // Reset, with a read of ID held in its access phase through the release
    read_id_in_reset();
    rst_n <= 1'b1;
    step();
    if (pready !== 1'b1 || pslverr !== 1'b1 || prdata !== 32'd0)
      fail($sformatf("read held through the reset: pready %b pslverr %b data %h", pready, pslverr,
                     prdata));
    else $display("read held through the reset completed with an error");
    psel    <= 1'b0;
    penable <= 1'b0;
    step();

    // Reset again with the transfer given up before the release
    rst_n <= 1'b0;
    read_id_in_reset();
    psel    <= 1'b0;
    penable <= 1'b0;
    step();

    // Setup phase in the first cycle after reset
    rst_n <= 1'b1;
    apb(1'b0, REG_ID, '0, '0, value, error);
    if (value !== BRK_ID_VALUE || error) fail($sformatf("first access after reset read %h", value));

    $display("reset values");
    for (index = 0; index < num_regs; index++) begin
      read_reg(reg_offset[index], value);
      if (value !== reg_reset[index])
        fail($sformatf(
             "%03h resets to %h, header gives %h", reg_offset[index], value, reg_reset[index]));
      shadow[reg_offset[index]] = value;
    end

    $display("write and read back with clamping and byte strobes");
    for (index = 0; index < num_regs; index++) begin
      int unsigned offset;
      offset = reg_offset[index];
      if (reg_kind[index] != "RW" || offset == REG_CTRL) continue;
      for (int trial = 0; trial < 24; trial++) begin
        logic [31:0] data;
        logic [ 3:0] strobe;
        logic [31:0] expect_value;
        case (trial)
          0: data = 32'hFFFF_FFFF;
          1: data = 32'h0000_0000;
          2: data = 32'h5555_5555;
          3: data = 32'hAAAA_AAAA;
          default: data = $urandom;
        endcase
        strobe = trial < 4 ? 4'hF : 4'($urandom);
        expect_value = stored(offset, shadow[offset], data, strobe);
        write_reg(offset, data, strobe);
        read_reg(offset, value);
        if (value !== expect_value)
          fail($sformatf(
               "%03h: wrote %h strobes %b, read %h, expected %h",
               offset,
               data,
               strobe,
               value,
               expect_value
               ));
        shadow[offset] = value;
      end
    end

    $display("read-only writes and unmapped addresses");
    for (index = 0; index < num_regs; index++) begin
      if (reg_kind[index] != "RO") continue;
      apb(1'b1, reg_offset[index], 32'hFFFF_FFFF, 4'hF, value, error);
      if (error) fail($sformatf("pslverr on a read-only write to %03h", reg_offset[index]));
      read_reg(reg_offset[index], value);
      if (value !== reg_reset[index])
        fail($sformatf("read-only %03h changed to %h", reg_offset[index], value));
    end
    unmapped = '{
        'h00C,
        'h030,
        'h03C,
        'h070,
        'h0FC,
        'h13C,
        'h1FC,
        'h200 + 4 * NUM_SLOTS,
        'h2FC,
        'h300 + 4 * NUM_SLOTS,
        'h400,
        'hFFC
    };
    foreach (unmapped[slot]) begin
      apb(1'b0, unmapped[slot], '0, '0, value, error);
      if (!error || value !== 0)
        fail($sformatf("read of unmapped %03h gave %h, pslverr %0d", unmapped[slot], value, error));
      apb(1'b1, unmapped[slot], 32'hFFFF_FFFF, 4'hF, value, error);
      if (!error) fail($sformatf("no pslverr on a write to unmapped %03h", unmapped[slot]));
    end
    for (index = 0; index < num_regs; index++) begin
      if (reg_kind[index] != "RW") continue;
      read_reg(reg_offset[index], value);
      if (value !== shadow[reg_offset[index]])
        fail($sformatf("%03h changed by an unmapped write", reg_offset[index]));
    end

    // Restore the reset set and program short ramps for the run
    for (index = 0; index < num_regs; index++) begin
      if (reg_kind[index] == "RW" && reg_offset[index] != REG_CTRL)
        write_reg(reg_offset[index], reg_reset[index]);
    end
    write_reg(REG_RAMP_SPACING, 2000);
    write_reg(REG_SLOT_CFG0, 32'h0F03_0A01);

    $display("start held while busy, and cancelled");
    force dut.u_regs.pipeline_busy = 1'b1;
    write_reg(REG_CTRL, 1);
    step(5);
    read_reg(REG_STATUS, value);
    if (value[3:0] !== 4'b1010) fail($sformatf("STATUS %h while a start waits", value));
    if (dut.run) fail("run started while busy");
    write_reg(REG_CTRL, 0);
    read_reg(REG_STATUS, value);
    if (value[3] || value[0]) fail($sformatf("STATUS %h after the start was cancelled", value));
    release dut.u_regs.pipeline_busy;
    step(4);
    if (dut.run) fail("run started after a cancel");

    // A SLOT_CFG write in the run-start cycle joins the next load. Hold the
    // start with pipeline_busy until that write's access phase, because an
    // idle start takes effect before the next access phase.
    $display("shadow and active sets at the run start");
    force dut.u_regs.pipeline_busy = 1'b1;
    write_reg(REG_CTRL, 1);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= REG_SLOT_CFG0;
    pwdata  <= 32'h0104_2001;
    pstrb   <= 4'hF;
    step();
    penable <= 1'b1;
    #0.1;
    release dut.u_regs.pipeline_busy;
    #0.1;
    if (!dut.run_start) fail("run_start not in the cycle expected by the test");
    step();
    psel    <= 1'b0;
    penable <= 1'b0;
    step();
    if (dut.active_hop_cfg[HC_SLOT_LSB+:SLOT_CFG_W] !== {4'hF, 4'h3, 8'h0A, 1'b1})
      fail($sformatf(
           "active slot 0 set %h after the run start", dut.active_hop_cfg[HC_SLOT_LSB+:SLOT_CFG_W]
           ));
    read_reg(REG_SLOT_CFG0, value);
    if (value !== 32'h0104_2001) fail($sformatf("shadow SLOT_CFG0 %h", value));
    read_reg(REG_STATUS, value);
    if (value[0] !== 1'b1 || value[3]) fail($sformatf("STATUS %h after the run start", value));
    step(20);
    read_reg(REG_SLOT_STATE0, value);
    if (value[1:0] !== 2'b11 || value[23:16] !== 8'h0A || value[27:24] !== 4'hF || value[31:28] !== 4'h3)
      fail($sformatf("SLOT_STATE0 %h does not show the run-start set", value));
    write_reg(REG_CLUTTER, 7);
    step(2);
    if (dut.chirp_cfg[CC_ALPHA_LSB+:4] !== 4'd5 || dut.active_hop_cfg[HC_SLOT_LSB+:SLOT_CFG_W] !== {4'hF, 4'h3, 8'h0A, 1'b1})
      fail("active set changed without a load");

    // Anchor the timeline, then send a stray sample set and time its error
    $display("sticky errors, W1C against a same-cycle set, interrupt");
    write_reg(REG_IRQ_ENABLE, 32'h8);
    adc_ramp_start <= 1'b1;
    step();
    adc_ramp_start <= 1'b0;
    step(2200);
    read_reg(REG_STATUS, value);
    if (!value[2]) fail("timeline did not anchor");
    write_reg(REG_ERR_STATUS, 32'hFFF);
    write_reg(REG_IRQ_STATUS, 32'hF);
    for (int e = 0; e < NUM_ERR; e++) begin
      read_reg(REG_ERR_COUNT0 + 4 * e, value);
      if (value !== 0) fail($sformatf("ERR_COUNT%0d %0d after its clear", e, value));
    end
    adc_valid <= 1'b1;
    step();
    adc_valid <= 1'b0;
    #0.1;
    latency = 1;
    while (!dut.err_event[ERR_STRAY] && latency < 100) begin
      step();
      #0.1;
      latency++;
    end
    if (latency >= 100) fail("no STRAY error from a stray sample set");
    step();
    #0.1;
    if (!dut.u_regs.irq_status_reg[IRQ_ERROR]) fail("IRQ_STATUS.ERROR not set");
    if (irq) fail("irq rose with the status bit instead of one cycle later");
    step();
    #0.1;
    if (!irq) fail("irq did not follow IRQ_STATUS");
    read_reg(REG_ERR_STATUS, value);
    if (!value[ERR_STRAY]) fail("STRAY not sticky");
    read_reg(REG_ERR_COUNT0 + 4 * ERR_STRAY, value);
    if (value !== 1) fail($sformatf("STRAY count %0d after one error", value));

    // The clear's access phase lands in the cycle of the next error
    @(posedge clk);
    fork
      begin
        adc_valid <= 1'b1;
        step();
        adc_valid <= 1'b0;
      end
      begin
        step(latency - 1);
        psel    <= 1'b1;
        penable <= 1'b0;
        pwrite  <= 1'b1;
        paddr   <= REG_ERR_STATUS;
        pwdata  <= 32'h1 << ERR_STRAY;
        pstrb   <= 4'hF;
        step();
        penable <= 1'b1;
        #0.1;
        if (!dut.err_event[ERR_STRAY]) fail("clear not aligned with the error");
        step();
        psel    <= 1'b0;
        penable <= 1'b0;
      end
    join
    #0.1;
    read_reg(REG_ERR_STATUS, value);
    if (!value[ERR_STRAY]) fail("a same-cycle error lost to the W1C write");
    read_reg(REG_ERR_COUNT0 + 4 * ERR_STRAY, value);
    if (value !== 1)
      fail($sformatf("STRAY count %0d after a clear with a same-cycle error", value));
    write_reg(REG_ERR_STATUS, 32'hFFF);
    write_reg(REG_IRQ_STATUS, 32'hF);
    step(2);
    read_reg(REG_IRQ_STATUS, value);
    if (value[IRQ_ERROR]) fail("IRQ_STATUS.ERROR not cleared");
    if (irq) fail("irq still high after the clear");

    $display("stop");
    write_reg(REG_CTRL, 0);
    step();
    if (dut.run) fail("run still high after ENABLE was cleared");

    if (errors == 0) $display("PASS tb_regs");
    else $fatal(1, "FAIL tb_regs: %0d errors", errors);
    $finish;
  end

endmodule
