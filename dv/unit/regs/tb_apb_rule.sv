// APB hold rule on faulty transfers

`timescale 1ns / 1ps

module tb_apb_rule #(
    parameter NUM_TX           = 1,
    parameter SAMPLES_PER_RAMP = 256,
    parameter NUM_SLOTS        = 2
);

  localparam int CYCLE_BUDGET = 1000;
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] BUILD = 12'h004;
  localparam logic [11:0] IRQ_ENABLE = 12'h024;
  localparam logic [31:0] ID_VALUE = 32'h42524B52;

  typedef struct packed {
    logic        write;
    logic [11:0] address;
    logic [31:0] data;
    logic [3:0]  strobe;
  } phase_t;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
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
      .adc_valid         (1'b0),
      .adc_data          (48'd0),
      .adc_ramp_start    (1'b0),
      .adc_tx_index      (1'b0),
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

  // Count cycles and stop a run that hangs
  longint cycle = 0;
  int     errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_BUDGET) $fatal(1, "watchdog: cycle budget of %0d spent", CYCLE_BUDGET);
  end

  task automatic step(input int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  // Drive one transfer whose access phase may differ from its setup phase
  task automatic transfer(input phase_t setup, input phase_t access, output logic [31:0] read);
    psel    <= 1'b1;
    penable <= 1'b0;
    {pwrite, paddr, pwdata, pstrb} <= setup;
    step();

    penable <= 1'b1;
    {pwrite, paddr, pwdata, pstrb} <= access;
    step();

    if (pready !== 1'b1 || pslverr !== 1'b0) begin
      errors++;
      $display("ERROR: cycle %0d: pready %b pslverr %b at %03h", cycle, pready, pslverr, access.address);
    end
    read = prdata;
    psel    <= 1'b0;
    penable <= 1'b0;
    step();
  endtask

  task automatic expect_read(input string what, input logic [31:0] read, input logic [31:0] want);
    $display("tb_apb_rule: %s reads %08h", what, read);
    if (read !== want) begin
      errors++;
      $display("ERROR: cycle %0d: %s reads %08h, expected %08h", cycle, what, read, want);
    end
  endtask

  initial begin
    string  fault;
    phase_t setup;
    phase_t access;
    logic [31:0] read;

    if (!$value$plusargs("fault=%s", fault)) $fatal(1, "no +fault= given");
    $display("tb_apb_rule: fault %s, %0d TX, %0d samples, %0d slots", fault, NUM_TX,
             SAMPLES_PER_RAMP, NUM_SLOTS);

    // Reset the block
    step(4);
    rst_n <= 1'b1;

    // Read ID first with write data that changes, as a read leaves it free
    if (fault == "none") begin
      setup  = '{write: 1'b0, address: ID, data: 32'h0, strobe: 4'h0};
      access = setup;
      access.data = 32'h1;
      transfer(setup, access, read);
      expect_read("ID with changing write data", read, ID_VALUE);
    end

    // Write IRQ_ENABLE legally
    setup = '{write: 1'b1, address: IRQ_ENABLE, data: 32'h5, strobe: 4'hF};
    transfer(setup, setup, read);

    // Read it back, or drive the faulty transfer
    setup  = '{write: 1'b1, address: IRQ_ENABLE, data: 32'hA, strobe: 4'hF};
    access = setup;
    case (fault)
      "none": begin
        setup  = '{write: 1'b0, address: IRQ_ENABLE, data: 32'hFFFF_FFFF, strobe: 4'h0};
        access = setup;
        access.data = 32'h0;
      end
      "write-data": access.data = 32'h3;
      "write-strobe": access.strobe = 4'h1;
      "read-address": begin
        setup  = '{write: 1'b0, address: ID, data: 32'h0, strobe: 4'h0};
        access = setup;
        access.address = BUILD;
      end
      "direction": begin
        setup.write = 1'b0;
        setup.strobe = 4'h0;
        access = setup;
        access.write = 1'b1;
      end
      default: $fatal(1, "unknown fault %s", fault);
    endcase
    if (fault != "none") $display("tb_apb_rule: cycle %0d: faulty transfer %s", cycle, fault);
    transfer(setup, access, read);
    if (fault == "none") expect_read("IRQ_ENABLE with changing write data", read, 32'h5);
    step(4);

    // Leave the verdict of a fault run to the checkers
    if (errors != 0) $fatal(1, "FAIL tb_apb_rule: %0d errors", errors);
    if (fault == "none") $display("PASS tb_apb_rule");
    else $display("tb_apb_rule: fault %s driven", fault);
    $finish;
  end

endmodule
