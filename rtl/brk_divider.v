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
    input  wire [DIVISOR_W-1:0]  divisor,
    output wire                  done,
    output wire [QUOTIENT_W-1:0] quotient
);

  assign done     = 1'b0;
  assign quotient = {QUOTIENT_W{1'b0}};

endmodule
