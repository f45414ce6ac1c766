// Bracken-RSP range FFT testbench

`ifndef RFFT_CHIRPS
`define RFFT_CHIRPS 6
`endif

module tb_rfft;

  parameter NUM_TX = 2;
  parameter SAMPLES_PER_RAMP = 512;
  parameter NUM_SLOTS = 8;

  localparam N = SAMPLES_PER_RAMP;
  localparam LOG2_N = $clog2(N);
  localparam BINS = N / 2;
  localparam CHIRPS = `RFFT_CHIRPS;
  localparam SCALE = LOG2_N == 9 ? 1 : 0;
  localparam FFT_LATENCY = N + LOG2_N + SCALE + 5 * ((LOG2_N - 1) / 2);
  localparam LATENCY = FFT_LATENCY + N + 2;
  localparam MAX_GAP = 4 * N;
  localparam CYCLE_BUDGET = CHIRPS * (2 * N + MAX_GAP) + LATENCY + 2000;

  reg                     clk;
  reg                     rst_n;
  reg                     in_valid;
  reg     [         31:0] in_data;
  reg                     in_first;
  reg                     in_frame;
  reg                     in_last;
  wire                    prof_valid;
  wire    [         47:0] prof_data;
  wire    [$clog2(N)-2:0] prof_bin;
  wire                    prof_lane;
  wire                    prof_frame;
  wire                    prof_first;
  wire                    prof_last;
  wire                    busy;

  reg     [         31:0] stimulus   [0:CHIRPS*2*N-1];
  reg     [         47:0] expected   [0:CHIRPS*2*N-1];
  longint                 last_cycle [    0:CHIRPS-1];
  longint                 cycle;
  integer                 errors;
  integer                 out_chirp;
  integer                 out_word;
  integer                 sent;
  string                  vectors;

  brk_rfft #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .in_first  (in_first),
      .in_frame  (in_frame),
      .in_last   (in_last),
      .prof_valid(prof_valid),
      .prof_data (prof_data),
      .prof_bin  (prof_bin),
      .prof_lane (prof_lane),
      .prof_frame(prof_frame),
      .prof_first(prof_first),
      .prof_last (prof_last),
      .busy      (busy)
  );

  // Run the clock and the watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(CYCLE_BUDGET)) begin
      $display("FAIL: watchdog, %0d cycles without the last profile word", CYCLE_BUDGET);
      $fatal(1);
    end
  end

  // Pick the gap before a read-out
  function automatic integer gap_before(input integer chirp);
    case (chirp % 4)
      0: gap_before = (chirp == 0) ? 3 : $urandom_range(LATENCY + 1, MAX_GAP);
      1: gap_before = 0;
      2: gap_before = 1;
      default: gap_before = $urandom_range(2, 64);
    endcase
  endfunction

  // Drive the read-out stream
  initial begin
    integer gap;
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("FAIL: +vectors=DIR is missing");
      $fatal(1);
    end
    $readmemh({vectors, "/stimulus.hex"}, stimulus);
    $readmemh({vectors, "/expected.hex"}, expected);
    $display("range FFT of %0d points, %0d chirps, %0d cycles from the last input to prof_last", N,
             CHIRPS, LATENCY);

    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_data  = '0;
    in_first = 1'b0;
    in_frame = 1'b0;
    in_last  = 1'b0;
    sent     = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int chirp = 0; chirp < CHIRPS; chirp++) begin
      gap = gap_before(chirp);
      repeat (gap) begin
        @(posedge clk);
        in_valid <= 1'b0;
        in_first <= 1'b0;
        in_last  <= 1'b0;
        in_frame <= 1'($urandom);
        in_data  <= $urandom;
      end
      for (int point = 0; point < 2 * N; point++) begin
        @(posedge clk);
        in_valid <= 1'b1;
        in_first <= point % N == 0;
        in_frame <= point >= N;
        in_last  <= point == 2 * N - 1;
        in_data  <= stimulus[chirp*2*N+point];
        if (point == 2 * N - 1) last_cycle[chirp] = cycle + 1;
      end
      sent++;
      $display("chirp %0d sent after a gap of %0d cycles", chirp, gap);
    end
    @(posedge clk);
    in_valid <= 1'b0;
    in_first <= 1'b0;
    in_last  <= 1'b0;
  end

  // Check every profile word
  initial begin
    errors    = 0;
    out_chirp = 0;
    out_word  = 0;
  end

  always @(posedge clk) begin
    if (rst_n && prof_valid) begin
      logic [47:0] want;
      integer frame;
      integer bin;
      integer lane;
      frame = out_word / N;
      bin   = (out_word % N) / 2;
      lane  = out_word % 2;
      want  = expected[out_chirp*2*N+out_word];
      if (int'(prof_frame) != frame || int'(prof_bin) != bin || int'(prof_lane) != lane) begin
        $display("ERROR: chirp %0d word %0d: frame %0d bin %0d lane %0d", out_chirp, out_word,
                 prof_frame, prof_bin, prof_lane);
        errors++;
      end
      if (prof_first != (out_word == 0) || prof_last != (out_word == 2 * N - 1)) begin
        $display("ERROR: chirp %0d word %0d: first %0b last %0b", out_chirp, out_word, prof_first,
                 prof_last);
        errors++;
      end
      if (prof_data != want) begin
        if (errors < 20) begin
          $display("ERROR: chirp %0d frame %0d bin %0d lane %0d: got %h, expected %h", out_chirp,
                   frame, bin, lane, prof_data, want);
        end
        errors++;
      end
      if (!busy) begin
        $display("ERROR: busy low with a profile word");
        errors++;
      end
      if (prof_last && cycle - last_cycle[out_chirp] != longint'(LATENCY)) begin
        $display("ERROR: chirp %0d: prof_last %0d cycles after the last input, expected %0d",
                 out_chirp, cycle - last_cycle[out_chirp], LATENCY);
        errors++;
      end
      out_word = out_word + 1;
      if (out_word == 2 * N) begin
        $display("chirp %0d checked, %0d errors so far", out_chirp, errors);
        out_word  = 0;
        out_chirp = out_chirp + 1;
      end
    end
    if (rst_n && !prof_valid && out_word != 0) begin
      $display("ERROR: chirp %0d profile broken after %0d words", out_chirp, out_word);
      errors++;
    end
  end

  // Check busy against the chirps between their last point and prof_last
  integer chirps_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      chirps_open <= 0;
    end else begin
      if (busy !== (chirps_open != 0)) begin
        $display("ERROR: busy %b with %0d chirps past their last point", busy, chirps_open);
        errors++;
      end
      chirps_open <= chirps_open + (in_valid && in_last) - (prof_valid && prof_last);
    end
  end

  // Finish once busy falls after the last chirp
  initial begin
    wait (out_chirp == CHIRPS);
    @(posedge clk);
    if (busy) begin
      $display("ERROR: busy still high after the last profile word");
      errors++;
    end
    if (errors == 0) begin
      $display(
          "PASS: %0d chirps of %0d points bit-exact, prof_last %0d cycles after the last input",
          CHIRPS, N, LATENCY);
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
