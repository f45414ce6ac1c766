// Bracken-RSP synchronous FIFO

module brk_fifo #(
    parameter DEPTH = 16,
    parameter WIDTH = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clear,
    input  wire                   wr_en,
    input  wire [      WIDTH-1:0] wr_data,
    input  wire                   rd_en,
    output wire [      WIDTH-1:0] rd_data,
    output wire                   empty,
    output wire                   full,
    output wire [$clog2(DEPTH):0] count
);

  localparam AW = $clog2(DEPTH);
  localparam CW = AW + 1;
  localparam FLOP_LIMIT = 4096;
  localparam USE_RAM = (DEPTH * WIDTH) >= FLOP_LIMIT;
  localparam [31:0] LAST_WORD = DEPTH - 1;
  localparam [31:0] FULL_WORD = DEPTH;
  localparam [AW-1:0] LAST_ADDR = LAST_WORD[AW-1:0];
  localparam [CW-1:0] FULL_COUNT = FULL_WORD[CW-1:0];

  reg  [CW-1:0] count_reg;
  wire          push;
  wire          pop;

  assign full  = (count_reg == FULL_COUNT);
  assign count = count_reg;

  // Overflow and underflow are dropped here and flagged by the checker
  assign push  = wr_en & ~full;
  assign pop   = rd_en & ~empty;

  // Occupancy
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count_reg <= {CW{1'b0}};
    end else if (push & ~pop) begin
      count_reg <= count_reg + 1'b1;
    end else if (pop & ~push) begin
      count_reg <= count_reg - 1'b1;
    end
  end

  generate
    if (!USE_RAM) begin : g_flops

      reg [WIDTH-1:0] mem        [0:DEPTH-1];
      reg [   AW-1:0] wr_ptr_reg;
      reg [   AW-1:0] rd_ptr_reg;

      assign empty   = (count_reg == {CW{1'b0}});
      assign rd_data = mem[rd_ptr_reg];

      // Pointers
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          wr_ptr_reg <= {AW{1'b0}};
          rd_ptr_reg <= {AW{1'b0}};
        end else begin
          if (push) wr_ptr_reg <= (wr_ptr_reg == LAST_ADDR) ? {AW{1'b0}} : wr_ptr_reg + 1'b1;
          if (pop) rd_ptr_reg <= (rd_ptr_reg == LAST_ADDR) ? {AW{1'b0}} : rd_ptr_reg + 1'b1;
        end
      end

      // Storage
      always @(posedge clk) begin
        if (push) mem[wr_ptr_reg] <= wr_data;
      end

    end else begin : g_ram

      // The RAM answers two cycles after a read, so a queue of four words in
      // flops holds the head. A word skips the RAM while the RAM is empty and
      // the queue has room, and a RAM that holds words keeps three or more
      // queued, so the head shows as soon as the count is above zero.
      localparam QW = 2;
      localparam [CW-1:0] QDEPTH = 4;

      reg  [   AW-1:0] wr_ptr_reg;
      reg  [   AW-1:0] rd_ptr_reg;
      reg  [   CW-1:0] stored_reg;
      reg  [      1:0] flight_reg;
      reg  [   QW-1:0] flight_slot_reg[       0:1];
      reg  [WIDTH-1:0] queue          [0:QDEPTH-1];
      reg  [   QW-1:0] queue_wr_reg;
      reg  [   QW-1:0] queue_rd_reg;
      wire [WIDTH-1:0] ram_rd_data;
      wire [   CW-1:0] reserved;
      wire             queue_room;
      wire             bypass;
      wire             to_ram;
      wire             fetch;
      wire             arrive;

      assign reserved   = count_reg - stored_reg;
      assign queue_room = (reserved < QDEPTH);
      assign bypass     = push & queue_room & (stored_reg == {CW{1'b0}});
      assign to_ram     = push & ~bypass;
      assign fetch      = (stored_reg != {CW{1'b0}}) & queue_room;
      assign arrive     = flight_reg[1];
      assign empty      = (count_reg == {CW{1'b0}});
      assign rd_data    = queue[queue_rd_reg];

      brk_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk    (clk),
          .wr_en  (to_ram),
          .wr_addr(wr_ptr_reg),
          .wr_data(wr_data),
          .rd_en  (fetch),
          .rd_addr(rd_ptr_reg),
          .rd_data(ram_rd_data)
      );

      // RAM pointers and reads in flight
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          wr_ptr_reg <= {AW{1'b0}};
          rd_ptr_reg <= {AW{1'b0}};
          stored_reg <= {CW{1'b0}};
          flight_reg <= 2'b00;
        end else begin
          if (to_ram) wr_ptr_reg <= (wr_ptr_reg == LAST_ADDR) ? {AW{1'b0}} : wr_ptr_reg + 1'b1;
          if (fetch) rd_ptr_reg <= (rd_ptr_reg == LAST_ADDR) ? {AW{1'b0}} : rd_ptr_reg + 1'b1;
          if (to_ram & ~fetch) stored_reg <= stored_reg + 1'b1;
          else if (fetch & ~to_ram) stored_reg <= stored_reg - 1'b1;
          flight_reg <= {flight_reg[0], fetch};
        end
      end

      // Queue places, taken in order by a fetch or a bypass
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          queue_wr_reg <= {QW{1'b0}};
          queue_rd_reg <= {QW{1'b0}};
        end else begin
          if (fetch | bypass) queue_wr_reg <= queue_wr_reg + 1'b1;
          if (pop) queue_rd_reg <= queue_rd_reg + 1'b1;
        end
      end

      always @(posedge clk) begin
        flight_slot_reg[0] <= queue_wr_reg;
        flight_slot_reg[1] <= flight_slot_reg[0];
        if (arrive) queue[flight_slot_reg[1]] <= ram_rd_data;
        if (bypass) queue[queue_wr_reg] <= wr_data;
      end

    end
  endgenerate

endmodule
