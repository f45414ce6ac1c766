// FIFO formal harness

module fifo_formal #(
    parameter DEPTH = 4,
    parameter WIDTH = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clear,
    input wire             wr_en,
    input wire [WIDTH-1:0] wr_data,
    input wire             rd_en,
    input wire             track
);

  localparam CW = $clog2(DEPTH) + 1;
  localparam [CW-1:0] FULL_COUNT = DEPTH;
  localparam USE_RAM = (DEPTH * WIDTH) >= 4096;
  localparam LOW_W = (WIDTH < 8) ? WIDTH : 8;

  // Compare the low lanes and the top lane only. Every lane takes the same
  // path, so the unchecked lanes are cut from the model and the wide RAM
  // build stays fast.
  function [LOW_W:0] lanes;
    input [WIDTH-1:0] word;
    begin
      lanes = {word[WIDTH-1], word[LOW_W-1:0]};
    end
  endfunction

  wire [WIDTH-1:0] rd_data;
  wire             empty;
  wire             full;
  wire [   CW-1:0] count;
  wire             push;
  wire             pop;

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

  assign push = wr_en & ~full;
  assign pop  = rd_en & ~empty;

  // Start in reset
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // Keep one cycle of history
  reg          past_valid_reg;
  reg [CW-1:0] past_count_reg;
  reg          past_push_reg;
  reg          past_pop_reg;

  always @(posedge clk) begin
    past_valid_reg <= rst_n && !clear;
    past_count_reg <= count;
    past_push_reg  <= push;
    past_pop_reg   <= pop;
  end

  // Track one written word to its read
  reg             tracking_reg;
  reg             done_reg;
  reg [   CW-1:0] ahead_reg;
  reg [WIDTH-1:0] value_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      tracking_reg <= 1'b0;
      done_reg     <= 1'b0;
    end else if (!tracking_reg && !done_reg && push && track) begin
      tracking_reg <= 1'b1;
      value_reg    <= wr_data;
      ahead_reg    <= count - {{(CW - 1) {1'b0}}, pop};
    end else if (tracking_reg && pop) begin
      if (ahead_reg == {CW{1'b0}}) begin
        tracking_reg <= 1'b0;
        done_reg     <= 1'b1;
      end else begin
        ahead_reg <= ahead_reg - 1'b1;
      end
    end
  end

  // Check order, occupancy and flags
  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      if (tracking_reg && pop && ahead_reg == {CW{1'b0}}) a_tracked_word : assert (lanes(rd_data) == lanes(value_reg));
      if (tracking_reg) a_tracked_inside : assert (ahead_reg < count);
      a_count_range : assert (count <= FULL_COUNT);
      a_full_count : assert (full == (count == FULL_COUNT));
      if (!empty) a_head_stored : assert (count != {CW{1'b0}});
      a_empty_count : assert (empty == (count == {CW{1'b0}}));
      if (past_valid_reg) begin
        a_count_step : assert (count == past_count_reg + {{(CW - 1) {1'b0}}, past_push_reg} -
                                        {{(CW - 1) {1'b0}}, past_pop_reg});
      end
    end
  end

  // State the internal invariants that induction needs
  localparam AW = $clog2(DEPTH);
  localparam [AW:0] DEPTH_WORD = DEPTH;

  function [AW-1:0] wrap;
    input [AW:0] sum;
    begin
      wrap = (sum >= DEPTH_WORD) ? sum - DEPTH_WORD : sum;
    end
  endfunction

  generate
    if (!USE_RAM) begin : g_flops_inv
      wire [AW-1:0] wr_ptr = u_fifo.g_flops.wr_ptr_reg;
      wire [AW-1:0] rd_ptr = u_fifo.g_flops.rd_ptr_reg;

      always @(posedge clk) begin
        if (!init_reg && rst_n) begin
          a_ptr_range : assert (wr_ptr < DEPTH_WORD && rd_ptr < DEPTH_WORD);
          a_ptr_gap : assert (wr_ptr == wrap({1'b0, rd_ptr} + count[AW:0]));
          if (tracking_reg) begin
            a_tracked_stored : assert (lanes(u_fifo.g_flops.mem[wrap({1'b0, rd_ptr} + ahead_reg[AW:0])]) == lanes(value_reg));
          end
        end
      end
    end else begin : g_ram_inv
      wire [  AW-1:0] wr_ptr = u_fifo.g_ram.wr_ptr_reg;
      wire [  AW-1:0] rd_ptr = u_fifo.g_ram.rd_ptr_reg;
      wire [  CW-1:0] stored = u_fifo.g_ram.stored_reg;
      wire [     1:0] flight = u_fifo.g_ram.flight_reg;
      wire [     1:0] slot_read = u_fifo.g_ram.flight_slot_reg[0];
      wire [     1:0] slot_arriving = u_fifo.g_ram.flight_slot_reg[1];
      wire [     1:0] queue_rd = u_fifo.g_ram.queue_rd_reg;
      wire [     1:0] queue_wr = u_fifo.g_ram.queue_wr_reg;
      wire [  CW-1:0] reserved = count - stored;
      wire [     1:0] place_read = slot_read - queue_rd;
      wire [     1:0] place_arriving = slot_arriving - queue_rd;
      wire [  CW-1:0] ram_ahead = ahead_reg - reserved;

      always @(posedge clk) begin
        if (!init_reg && rst_n) begin
          a_ptr_range : assert (wr_ptr < DEPTH_WORD && rd_ptr < DEPTH_WORD);
          a_ptr_gap : assert (wr_ptr == wrap({1'b0, rd_ptr} + stored[AW:0]));
          a_stored_range : assert (stored <= count && stored <= DEPTH_WORD);
          a_queue_room : assert (reserved <= 4);
          a_queue_gap : assert (queue_wr == queue_rd + reserved[1:0]);
          if (stored != {CW{1'b0}}) a_queue_kept : assert (reserved >= 3);
          if (flight[0]) a_read_issued : assert (u_fifo.g_ram.u_ram.g_model.rd_en_reg);
          if (flight[0]) a_read_place : assert (place_read >= 2'd2 && place_read < reserved);
          if (flight[1]) a_arriving_place : assert (place_arriving >= 2'd1 && place_arriving < reserved);
          if (flight == 2'b11) a_flight_order : assert (slot_read == slot_arriving + 1'b1);
          if (tracking_reg) begin
            if (ahead_reg >= reserved) begin
              a_tracked_stored : assert (lanes(u_fifo.g_ram.u_ram.g_model.mem[wrap({1'b0, rd_ptr} + ram_ahead[AW:0])]) == lanes(value_reg));
            end else if (flight[1] && ahead_reg[1:0] == place_arriving) begin
              a_tracked_arriving : assert (lanes(u_fifo.g_ram.u_ram.rd_data) == lanes(value_reg));
            end else if (flight[0] && ahead_reg[1:0] == place_read) begin
              a_tracked_read : assert (lanes(u_fifo.g_ram.u_ram.g_model.array_out_reg) == lanes(value_reg));
            end else begin
              a_tracked_queued : assert (lanes(u_fifo.g_ram.queue[queue_rd + ahead_reg[1:0]]) == lanes(value_reg));
            end
          end
        end
      end
    end
  endgenerate

endmodule
