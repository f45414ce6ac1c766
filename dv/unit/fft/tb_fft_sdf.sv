// Bracken-RSP FFT core testbench

`ifndef FFT_LOG2_SIZE
`define FFT_LOG2_SIZE 9
`endif
`ifndef FFT_FRAMES
`define FFT_FRAMES 12
`endif

module tb_fft_sdf;

  localparam LOG2_SIZE = `FFT_LOG2_SIZE;
  localparam OUT_W = LOG2_SIZE == 7 ? 23 : 24;
  localparam FRAMES = `FFT_FRAMES;

  localparam SIZE = 1 << LOG2_SIZE;
  localparam IN_W = 16;
  localparam SCALE = IN_W + LOG2_SIZE - OUT_W;
  localparam LATENCY = SIZE + LOG2_SIZE + SCALE + 5 * ((LOG2_SIZE - 1) / 2);
  localparam MAX_GAP = 2 * SIZE;
  localparam CYCLE_BUDGET = FRAMES * (SIZE + MAX_GAP) + LATENCY + 2000;

  reg                     clk;
  reg                     rst_n;
  reg                     in_valid;
  reg                     in_first;
  reg     [     IN_W-1:0] in_re;
  reg     [     IN_W-1:0] in_im;
  wire                    out_valid;
  wire                    out_first;
  wire    [LOG2_SIZE-1:0] out_index;
  wire    [    OUT_W-1:0] out_re;
  wire    [    OUT_W-1:0] out_im;

  reg     [         31:0] stimulus   [0:FRAMES*SIZE-1];
  reg     [         47:0] expected   [0:FRAMES*SIZE-1];
  longint                 first_cycle[     0:FRAMES-1];
  longint                 cycle;
  integer                 errors;
  integer                 out_frame;
  integer                 out_point;
  string                  vectors;

  brk_fft_sdf #(
      .LOG2_SIZE(LOG2_SIZE),
      .IN_W     (IN_W),
      .OUT_W    (OUT_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_first (in_first),
      .in_re    (in_re),
      .in_im    (in_im),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_index(out_index),
      .out_re   (out_re),
      .out_im   (out_im)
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
      $display("FAIL: watchdog, %0d cycles without the last output", CYCLE_BUDGET);
      $fatal(1);
    end
  end

  function automatic [LOG2_SIZE-1:0] reverse(input [LOG2_SIZE-1:0] value);
    for (int bit_index = 0; bit_index < LOG2_SIZE; bit_index++) begin
      reverse[bit_index] = value[LOG2_SIZE-1-bit_index];
    end
  endfunction

  // Pick the gap before a frame
  function automatic integer gap_before(input integer frame);
    case (frame % 5)
      0: gap_before = (frame == 0) ? 5 : $urandom_range(MAX_GAP, LATENCY + 1);
      1: gap_before = 0;
      2: gap_before = 1;
      3: gap_before = $urandom_range(2, 7);
      default: gap_before = 0;
    endcase
  endfunction

  // Drive the frames
  initial begin
    integer gap;
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("FAIL: +vectors=DIR is missing");
      $fatal(1);
    end
    $readmemh({vectors, "/stimulus.hex"}, stimulus);
    $readmemh({vectors, "/expected.hex"}, expected);
    $display("FFT core of %0d points, %0d frames, latency %0d cycles expected", SIZE, FRAMES,
             LATENCY);

    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_first = 1'b0;
    in_re    = '0;
    in_im    = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int frame = 0; frame < FRAMES; frame++) begin
      gap = gap_before(frame);
      repeat (gap) begin
        @(posedge clk);
        in_valid <= 1'b0;
        in_first <= 1'b0;
        in_re    <= IN_W'($urandom);
        in_im    <= IN_W'($urandom);
      end
      for (int point = 0; point < SIZE; point++) begin
        @(posedge clk);
        in_valid <= 1'b1;
        in_first <= point == 0;
        {in_im, in_re} <= stimulus[frame*SIZE+point];
        if (point == 0) first_cycle[frame] = cycle + 1;
      end
      $display("frame %0d sent after a gap of %0d cycles", frame, gap);
    end
    @(posedge clk);
    in_valid <= 1'b0;
    in_first <= 1'b0;
  end

  // Check every output point
  initial begin
    errors    = 0;
    out_frame = 0;
    out_point = 0;
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      logic [47:0] word;
      logic signed [23:0] want_re;
      logic signed [23:0] want_im;
      if (out_first != (out_point == 0)) begin
        $display("ERROR: frame %0d point %0d: out_first is %0b", out_frame, out_point, out_first);
        errors++;
      end
      if (out_first && cycle - first_cycle[out_frame] != longint'(LATENCY)) begin
        $display("ERROR: frame %0d: latency %0d, expected %0d", out_frame,
                 cycle - first_cycle[out_frame], LATENCY);
        errors++;
      end
      if (out_index != reverse(out_point[LOG2_SIZE-1:0])) begin
        $display("ERROR: frame %0d point %0d: index %0d", out_frame, out_point, out_index);
        errors++;
      end
      word    = expected[out_frame*SIZE+int'(out_index)];
      want_re = word[23:0];
      want_im = word[47:24];
      if (int'($signed(out_re)) != int'(want_re) || int'($signed(out_im)) != int'(want_im)) begin
        if (errors < 20) begin
          $display("ERROR: frame %0d bin %0d: got %0d %0d, expected %0d %0d", out_frame, out_index,
                   $signed(out_re), $signed(out_im), want_re, want_im);
        end
        errors++;
      end
      out_point = out_point + 1;
      if (out_point == SIZE) begin
        $display("frame %0d checked, %0d errors so far", out_frame, errors);
        out_point = 0;
        out_frame = out_frame + 1;
        if (out_frame == FRAMES) begin
          if (errors == 0) begin
            $display("PASS: %0d frames of %0d points bit-exact", FRAMES, SIZE);
            $finish;
          end else begin
            $display("FAIL: %0d mismatches", errors);
            $fatal(1);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !out_valid && out_point != 0) begin
      $display("ERROR: frame %0d broken after %0d points", out_frame, out_point);
      errors++;
    end
  end

endmodule
