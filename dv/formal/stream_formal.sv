// Spectrogram stream formal harness

module stream_formal #(
    parameter DEPTH_BEATS = 512
) (
    input wire        clk,
    input wire        rst_n,
    input wire        open_valid,
    input wire [63:0] open_word,
    input wire        bin_valid,
    input wire [31:0] bin_data,
    input wire        tready
);

  localparam DEPTH = DEPTH_BEATS / 2;
  localparam AW = $clog2(DEPTH);
  localparam [AW:0] DEPTH_WORDS = DEPTH;
  localparam [7:0] LAST_POS = 8'd129;

  wire        drop;
  wire        tvalid;
  wire [31:0] tdata;
  wire        tlast;

  reg  [ 6:0] col_bins_reg;

  brk_feat_stream #(
      .DEPTH_BEATS(DEPTH_BEATS)
  ) u_stream (
      .clk          (clk),
      .rst_n        (rst_n),
      .open_valid   (open_valid),
      .open_word    (open_word),
      .bin_valid    (bin_valid),
      .bin_data     (bin_data),
      .drop         (drop),
      .m_axis_tvalid(tvalid),
      .m_axis_tready(tready),
      .m_axis_tdata (tdata),
      .m_axis_tlast (tlast)
  );

  // Start in reset
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // Deliver columns as the feature pass does: the first bin with the open, then 127 more
  always @(*) begin
    if (open_valid) assume (bin_valid && col_bins_reg == 7'd0);
    if (bin_valid && !open_valid) assume (col_bins_reg != 7'd0);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      col_bins_reg <= 7'd0;
    end else begin
      if (bin_valid) col_bins_reg <= col_bins_reg + 1'b1;
    end
  end

  // Count the beats written of the column being kept
  reg  [7:0] written_reg;
  wire       wr_en = u_stream.wr_en;

  always @(posedge clk) begin
    if (!rst_n) written_reg <= 8'd0;
    else if (open_valid) written_reg <= wr_en ? 8'd2 : 8'd0;
    else if (wr_en) written_reg <= (written_reg == 8'd128) ? 8'd0 : written_reg + 8'd2;
  end

  // Keep one cycle of history
  reg        past_run_reg;
  reg        past_stall_reg;
  reg [31:0] past_tdata_reg;
  reg        past_tlast_reg;
  reg        past_open_reg;
  reg        past_room_reg;

  always @(posedge clk) begin
    past_run_reg   <= rst_n;
    past_stall_reg <= tvalid & ~tready;
    past_tdata_reg <= tdata;
    past_tlast_reg <= tlast;
    past_open_reg  <= open_valid;
    past_room_reg  <= u_stream.room;
  end

  // Watch the FIFO state for the occupancy invariants
  wire [AW:0] used = u_stream.used_reg;
  wire [AW:0] stored = u_stream.stored_reg;
  wire [1:0] inflight = u_stream.inflight_reg;
  wire [1:0] pipe = u_stream.rd_pipe_reg;
  wire [2:0] queued = u_stream.queue_count_reg;
  wire [AW-1:0] wr_ptr = u_stream.wr_ptr_reg;
  wire [AW-1:0] rd_ptr = u_stream.rd_ptr_reg;
  wire [1:0] queue_wr = u_stream.queue_wr_reg;
  wire [1:0] queue_rd = u_stream.queue_rd_reg;
  wire [7:0] out_beat = u_stream.beat_reg;
  wire       out_half = u_stream.out_half_reg;
  wire [AW+1:0] beats_held = {used, 1'b0} - out_half;
  wire [  15:0] beat_end = ({{(14 - AW) {1'b0}}, beats_held} + {8'd0, out_beat}) % 16'd130;

  // Check occupancy, column accounting and the stream rules
  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      a_used_range : assert (used <= DEPTH_WORDS && stored <= used && queued <= 3'd4);
      a_used_parts : assert (used == stored + inflight + queued);
      a_inflight : assert (inflight == pipe[0] + pipe[1]);
      a_queue_room : assert ({1'b0, queued} + {2'b00, inflight} <= 4'd4);
      a_ptr_gap : assert (wr_ptr == rd_ptr + stored[AW-1:0]);
      a_queue_gap : assert (queue_wr == queue_rd + queued[1:0]);
      if (queued == 3'd0) a_half_start : assert (!out_half);
      a_out_range : assert (out_beat <= LAST_POS && out_beat[0] == out_half);
      if (pipe[0]) a_read_issued : assert (u_stream.u_ram.g_model.rd_en_reg);

      if (col_bins_reg != 7'd0) a_half_parity : assert (u_stream.half_reg == col_bins_reg[0]);
      if (col_bins_reg != 7'd0 && u_stream.keep_reg) begin
        a_written_kept : assert (written_reg == {1'b0, col_bins_reg} + (col_bins_reg[0] ? 8'd1 : 8'd2));
        a_column_room : assert ({1'b0, used} + ((9'd130 - written_reg) >> 1) <= {1'b0, DEPTH_WORDS});
      end else begin
        a_written_none : assert (written_reg == 8'd0);
      end
      a_whole_columns : assert (beat_end == {8'd0, written_reg});
      if (tvalid && tlast) a_tlast_position : assert (out_beat == LAST_POS);

      if (past_run_reg) a_drop_pulse : assert (drop == (past_open_reg && !past_room_reg));
      if (past_run_reg && past_stall_reg) begin
        a_hold_valid : assert (tvalid);
        a_hold_data : assert (tdata == past_tdata_reg);
        a_hold_last : assert (tlast == past_tlast_reg);
      end
    end
    if (!init_reg && !rst_n) a_reset_quiet : assert (!tvalid);
  end


endmodule
