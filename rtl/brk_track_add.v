// Bracken-RSP pipelined wide adder

module brk_track_add #(
    parameter WIDTH = 56,
    parameter CHUNK = 24
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire             carry_in,
    output wire [  WIDTH:0] sum
);

  localparam STAGES = (WIDTH + CHUNK - 1) / CHUNK;

  // Stage k adds chunk k and passes the operands' upper chunks on
  wire [STAGES*(WIDTH+1)-1:0] sum_bus;
  wire [STAGES*WIDTH-1:0] a_bus;
  wire [STAGES*WIDTH-1:0] b_bus;

  assign a_bus[(STAGES-1)*WIDTH+:WIDTH] = {WIDTH{1'b0}};
  assign b_bus[(STAGES-1)*WIDTH+:WIDTH] = {WIDTH{1'b0}};

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam LSB = stage * CHUNK;
      localparam PART_W = (WIDTH - LSB < CHUNK) ? WIDTH - LSB : CHUNK;

      wire [WIDTH-1:0] a_in;
      wire [WIDTH-1:0] b_in;
      wire [  WIDTH:0] sum_in;
      wire             carry;
      wire [ PART_W:0] part;
      reg  [  WIDTH:0] sum_reg;

      if (stage == 0) begin : g_first
        assign a_in   = a;
        assign b_in   = b;
        assign sum_in = {(WIDTH + 1) {1'b0}};
        assign carry  = carry_in;
      end else begin : g_next
        assign a_in   = a_bus[(stage-1)*WIDTH+:WIDTH];
        assign b_in   = b_bus[(stage-1)*WIDTH+:WIDTH];
        assign sum_in = sum_bus[(stage-1)*(WIDTH+1)+:WIDTH+1];
        assign carry  = sum_in[LSB];
      end

      assign part = {1'b0, a_in[LSB+:PART_W]} + {1'b0, b_in[LSB+:PART_W]} + {{PART_W{1'b0}}, carry};

      always @(posedge clk) begin
        sum_reg <= sum_in;
        sum_reg[LSB+:PART_W+1] <= part;
      end

      // Operands move on to the stages that still need them
      if (stage < STAGES - 1) begin : g_pass
        reg [WIDTH-1:0] a_reg;
        reg [WIDTH-1:0] b_reg;

        always @(posedge clk) begin
          a_reg <= a_in;
          b_reg <= b_in;
        end

        assign a_bus[stage*WIDTH+:WIDTH] = a_reg;
        assign b_bus[stage*WIDTH+:WIDTH] = b_reg;
      end

      assign sum_bus[stage*(WIDTH+1)+:WIDTH+1] = sum_reg;
    end
  endgenerate

  assign sum = sum_bus[(STAGES-1)*(WIDTH+1)+:WIDTH+1];

endmodule
