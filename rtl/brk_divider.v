// Bracken-RSP fixed-latency divider

module brk_divider #(
    parameter DIVIDEND_W = 32,
    parameter DIVISOR_W  = 24,
    parameter QUOTIENT_W = 16
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [DIVIDEND_W-1:0] dividend,
    input  wire [ DIVISOR_W-1:0] divisor,
    output wire                  done,
    output wire [QUOTIENT_W-1:0] quotient
);

  localparam COUNT_W = $clog2(QUOTIENT_W + 1);
  localparam HIGH_W = DIVIDEND_W - QUOTIENT_W;

  // The caller keeps dividend below divisor x 2^QUOTIENT_W, so the bits above
  // the quotient start as a partial remainder already below the divisor.
  reg  [ DIVISOR_W-1:0] remainder_reg;
  reg  [ DIVISOR_W-1:0] remainder_next;
  reg  [QUOTIENT_W-1:0] shift_reg;
  reg  [QUOTIENT_W-1:0] shift_next;
  reg  [ DIVISOR_W-1:0] divisor_reg;
  reg  [   COUNT_W-1:0] count_reg;
  reg  [   COUNT_W-1:0] count_next;
  reg                   done_reg;
  reg                   done_next;

  wire [   DIVISOR_W:0] trial_dividend;
  wire [   DIVISOR_W:0] trial_difference;
  wire [ DIVISOR_W-1:0] start_high;

  generate
    if (HIGH_W < DIVISOR_W) begin : g_pad
      assign start_high = {{(DIVISOR_W - HIGH_W) {1'b0}}, dividend[DIVIDEND_W-1:QUOTIENT_W]};
    end else begin : g_fit
      assign start_high = dividend[QUOTIENT_W+:DIVISOR_W];
    end
  endgenerate
  assign trial_dividend   = {remainder_reg, shift_reg[QUOTIENT_W-1]};
  assign trial_difference = trial_dividend - {1'b0, divisor_reg};

  // One quotient bit a step
  always @(*) begin
    remainder_next = remainder_reg;
    shift_next     = shift_reg;
    count_next     = count_reg;
    done_next      = 1'b0;
    if (start) begin
      remainder_next = start_high;
      shift_next     = dividend[QUOTIENT_W-1:0];
      count_next     = QUOTIENT_W[COUNT_W-1:0];
    end else if (count_reg != {COUNT_W{1'b0}}) begin
      if (trial_difference[DIVISOR_W]) begin
        remainder_next = trial_dividend[DIVISOR_W-1:0];
        shift_next     = {shift_reg[QUOTIENT_W-2:0], 1'b0};
      end else begin
        remainder_next = trial_difference[DIVISOR_W-1:0];
        shift_next     = {shift_reg[QUOTIENT_W-2:0], 1'b1};
      end
      count_next = count_reg - 1'b1;
      done_next  = (count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1});
    end
  end

  // Step registers
  always @(posedge clk) begin
    remainder_reg <= remainder_next;
    shift_reg     <= shift_next;
    if (start) divisor_reg <= divisor;
  end

  // Control
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      done_reg  <= 1'b0;
    end else begin
      count_reg <= count_next;
      done_reg  <= done_next;
    end
  end

  assign done     = done_reg;
  assign quotient = shift_reg;

endmodule
