// RAM wrapper and FIFO testbench, behavioural or macro-mapped

`timescale 1ns / 1ps

module tb_mem_ram #(
    parameter DEPTH    = 256,
    parameter WIDTH    = 32,
    parameter ONE_PORT = 0
) (
    input  logic clk,
    input  logic run,
    output int   errors,
    output int   reads
);

  localparam AW = $clog2(DEPTH);

  logic             wr_en = 1'b0;
  logic [   AW-1:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic             rd_en = 1'b0;
  logic [   AW-1:0] rd_addr = '0;
  logic [WIDTH-1:0] rd_data;
  logic [WIDTH-1:0] model        [DEPTH];
  bit               written      [DEPTH];
  logic [WIDTH-1:0] pipe         [    2];
  bit               pending      [    2];

  generate
    if (ONE_PORT) begin : g_1p
      brk_ram_1p #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk    (clk),
          .en     (wr_en | rd_en),
          .we     (wr_en),
          .addr   (wr_en ? wr_addr : rd_addr),
          .wr_data(wr_data),
          .rd_data(rd_data)
      );
    end else begin : g_1r1w
      brk_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end
  endgenerate

  // Random traffic, never a read and a write of one word in one cycle
  always @(posedge clk) begin
    logic [AW-1:0] address;
    if (pending[1]) begin
      reads++;
      if (rd_data !== pipe[1]) begin
        errors++;
        $error("%0d x %0d RAM read %h, expected %h", DEPTH, WIDTH, rd_data, pipe[1]);
      end
    end
    pending[1] = pending[0];
    pipe[1]    = pipe[0];
    pending[0] = rd_en;
    if (rd_en) pipe[0] = model[rd_addr];
    if (wr_en) begin
      model[wr_addr]   = wr_data;
      written[wr_addr] = 1'b1;
    end

    wr_en <= 1'b0;
    rd_en <= 1'b0;
    if (run) begin
      bit write;
      logic [AW-1:0] write_address;
      write         = $urandom_range(0, 1);
      write_address = AW'($urandom_range(0, DEPTH - 1));
      address       = AW'($urandom_range(0, DEPTH - 1));
      if (written[address] && !(write && address == write_address) && (!ONE_PORT || !write)) begin
        rd_en   <= 1'b1;
        rd_addr <= address;
      end
      if (write) begin
        wr_en   <= 1'b1;
        wr_addr <= write_address;
        wr_data <= {(WIDTH + 31) / 32{$urandom}};
      end
    end
  end

endmodule

module tb_mem_fifo #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input  logic clk,
    input  logic rst_n,
    input  logic run,
    output int   errors,
    output int   reads
);

  logic                   clear = 1'b0;
  logic                   wr_en = 1'b0;
  logic [      WIDTH-1:0] wr_data = '0;
  logic                   rd_en;
  logic [      WIDTH-1:0] rd_data;
  logic                   empty;
  logic                   full;
  logic [$clog2(DEPTH):0] count;
  logic [      WIDTH-1:0] model          [$];
  int                     fill_bias = 50;

  brk_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .wr_en  (wr_en),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_data(rd_data),
      .empty  (empty),
      .full   (full),
      .count  (count)
  );

  logic rd_go = 1'b0;

  assign rd_en = !empty && run && rd_go;

  // Random pushes and pops against a queue, with a fill phase and a clear
  always @(posedge clk) begin
    if (rst_n) begin
      if (count !== model.size()) begin
        errors++;
        $error("FIFO %0d x %0d count %0d, expected %0d", DEPTH, WIDTH, count, model.size());
      end
      if (empty !== (model.size() == 0)) begin
        errors++;
        $error("FIFO %0d x %0d empty flag wrong", DEPTH, WIDTH);
      end
      if (full !== (model.size() == DEPTH)) begin
        errors++;
        $error("FIFO %0d x %0d full flag wrong", DEPTH, WIDTH);
      end
      if (rd_en) begin
        reads++;
        if (model.size() == 0 || rd_data !== model[0]) begin
          errors++;
          $error("FIFO %0d x %0d read %h", DEPTH, WIDTH, rd_data);
        end
        void'(model.pop_front());
      end
      if (clear) model.delete();
      else if (wr_en) model.push_back(wr_data);
    end
    if ($urandom_range(0, 999) == 0) fill_bias = fill_bias == 50 ? 95 : fill_bias == 95 ? 5 : 50;
    clear <= run && $urandom_range(0, 4999) == 0;
    rd_go <= $urandom_range(0, 99) >= fill_bias;
    wr_en <= 1'b0;
    if (run && !full && !(wr_en && count == DEPTH - 1) && $urandom_range(0, 99) < fill_bias) begin
      wr_en   <= 1'b1;
      wr_data <= {(WIDTH + 31) / 32{$urandom}};
    end
  end

endmodule

module tb_mem;

  localparam int CYCLES = 40_000;
  localparam int NUM_UNITS = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic run = 1'b0;
  int errors[NUM_UNITS];
  int reads[NUM_UNITS];
  int total_errors;

  always #1 clk = ~clk;

  // Arrays of the design, both builds
  tb_mem_ram #(512, 48, 1) u_chirp_large (
      .clk(clk),
      .run(run),
      .errors(errors[0]),
      .reads(reads[0])
  );
  tb_mem_ram #(256, 48, 1) u_chirp_small (
      .clk(clk),
      .run(run),
      .errors(errors[1]),
      .reads(reads[1])
  );
  tb_mem_ram #(512, 48, 0) u_sep_large (
      .clk(clk),
      .run(run),
      .errors(errors[2]),
      .reads(reads[2])
  );
  tb_mem_ram #(256, 48, 0) u_sep_small (
      .clk(clk),
      .run(run),
      .errors(errors[3]),
      .reads(reads[3])
  );
  tb_mem_ram #(2048, 68, 0) u_bg_large (
      .clk(clk),
      .run(run),
      .errors(errors[4]),
      .reads(reads[4])
  );
  tb_mem_ram #(512, 68, 0) u_bg_small (
      .clk(clk),
      .run(run),
      .errors(errors[5]),
      .reads(reads[5])
  );
  tb_mem_ram #(2048, 48, 0) u_cv_large (
      .clk(clk),
      .run(run),
      .errors(errors[6]),
      .reads(reads[6])
  );
  tb_mem_ram #(256, 56, 0) u_hp_large (
      .clk(clk),
      .run(run),
      .errors(errors[7]),
      .reads(reads[7])
  );
  tb_mem_ram #(128, 56, 0) u_hp_small (
      .clk(clk),
      .run(run),
      .errors(errors[8]),
      .reads(reads[8])
  );
  tb_mem_ram #(1024, 49, 0) u_ring_large (
      .clk(clk),
      .run(run),
      .errors(errors[9]),
      .reads(reads[9])
  );
  tb_mem_ram #(256, 49, 0) u_ring_small (
      .clk(clk),
      .run(run),
      .errors(errors[10]),
      .reads(reads[10])
  );
  tb_mem_ram #(384, 32, 0) u_column (
      .clk(clk),
      .run(run),
      .errors(errors[11]),
      .reads(reads[11])
  );
  tb_mem_ram #(128, 40, 0) u_delay_128 (
      .clk(clk),
      .run(run),
      .errors(errors[12]),
      .reads(reads[12])
  );
  tb_mem_ram #(256, 36, 0) u_delay_256 (
      .clk(clk),
      .run(run),
      .errors(errors[13]),
      .reads(reads[13])
  );
  tb_mem_ram #(64, 256, 1) u_wide_1p (
      .clk(clk),
      .run(run),
      .errors(errors[14]),
      .reads(reads[14])
  );
  tb_mem_ram #(2048, 32, 1) u_deep_1p (
      .clk(clk),
      .run(run),
      .errors(errors[15]),
      .reads(reads[15])
  );
  tb_mem_fifo #(2048, 32) u_spec_large (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .errors(errors[16]),
      .reads(reads[16])
  );
  tb_mem_fifo #(512, 32) u_spec_small (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .errors(errors[17]),
      .reads(reads[17])
  );
  tb_mem_fifo #(64, 64) u_record (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .errors(errors[18]),
      .reads(reads[18])
  );
  tb_mem_fifo #(16, 32) u_flops (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .errors(errors[19]),
      .reads(reads[19])
  );

  initial begin
`ifdef BRK_MACROS
    $display("tb_mem: arrays of 4,096 bits or more mapped to macros");
`else
    $display("tb_mem: behavioural arrays");
`endif
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    run   <= 1'b1;
    for (int block = 0; block < 4; block++) begin
      repeat (CYCLES / 4) @(posedge clk);
      $display("  %0d cycles", (block + 1) * CYCLES / 4);
    end
    run <= 1'b0;
    repeat (20) @(posedge clk);
    total_errors = 0;
    foreach (errors[unit]) begin
      total_errors += errors[unit];
      if (reads[unit] < 1000) begin
        total_errors++;
        $error("unit %0d made only %0d reads", unit, reads[unit]);
      end
    end
    if (total_errors == 0) $display("PASS tb_mem");
    else $fatal(1, "FAIL tb_mem: %0d errors", total_errors);
    $finish;
  end

  // Cycle budget
  initial begin
    repeat (CYCLES + 1000) @(posedge clk);
    $fatal(1, "cycle budget spent");
  end

endmodule
