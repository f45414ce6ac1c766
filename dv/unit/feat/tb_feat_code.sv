// Energy code unit testbench

module tb_feat_code;

  localparam VALUE_W = 39;
  localparam SCALE_W = 7;
  localparam CODE_W = 16;
  localparam LATENCY = 1;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  reg  [VALUE_W-1:0] value = '0;
  reg  [SCALE_W-1:0] scale = '0;
  wire [ CODE_W-1:0] code;

  brk_feat_code dut (
      .clk  (clk),
      .value(value),
      .scale(scale),
      .code (code)
  );

  // Drive one vector a cycle and compare each code after its second register
  initial begin
    string vector_dir;
    int in_fd;
    int out_fd;
    int count;
    int code_read;
    int errors;
    reg [63:0] next_value;
    reg [31:0] next_scale;
    reg [31:0] next_code;
    reg [CODE_W-1:0] expected[$];
    reg [VALUE_W-1:0] shown_value[$];
    reg [SCALE_W-1:0] shown_scale[$];
    if (!$value$plusargs("vectors=%s", vector_dir)) $fatal(1, "give +vectors=DIR");
    in_fd = $fopen({vector_dir, "/code_in.txt"}, "r");
    if (in_fd == 0) $fatal(1, "cannot open %s/code_in.txt", vector_dir);
    out_fd = $fopen({vector_dir, "/code_actual.txt"}, "w");
    if (out_fd == 0) $fatal(1, "cannot write %s/code_actual.txt", vector_dir);
    code_read = $fscanf(in_fd, "%d", count);
    $display("tb_feat_code: %0d vectors", count);
    errors = 0;
    for (int n = 0; n < count + LATENCY; n++) begin
      if (n < count) begin
        code_read = $fscanf(in_fd, "%h %h %h", next_value, next_scale, next_code);
        if (code_read != 3) $fatal(1, "vector %0d cannot be read", n);
        value <= next_value[VALUE_W-1:0];
        scale <= next_scale[SCALE_W-1:0];
        expected.push_back(next_code[CODE_W-1:0]);
        shown_value.push_back(next_value[VALUE_W-1:0]);
        shown_scale.push_back(next_scale[SCALE_W-1:0]);
      end
      @(posedge clk);
      @(negedge clk);
      if (n >= LATENCY) begin
        reg [ CODE_W-1:0] wanted;
        reg [VALUE_W-1:0] driven_value;
        reg [SCALE_W-1:0] driven_scale;
        wanted = expected.pop_front();
        driven_value = shown_value.pop_front();
        driven_scale = shown_scale.pop_front();
        $fwrite(out_fd, "%h\n", code);
        if (code !== wanted) begin
          errors++;
          if (errors <= 10)
            $error(
                "tb_feat_code: Q %h g %0d gives code %h, expected %h",
                driven_value,
                $signed(
                    driven_scale
                ),
                code,
                wanted
            );
        end
      end
      if (n % 5000 == 0) $display("tb_feat_code: %0d vectors driven", n);
    end
    $fclose(in_fd);
    $fclose(out_fd);
    if (errors == 0) $display("tb_feat_code: PASS (%0d codes)", count);
    else begin
      $error("tb_feat_code: %0d of %0d codes differ", errors, count);
      $display("tb_feat_code: FAIL");
    end
    $finish;
  end

endmodule
