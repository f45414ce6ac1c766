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
    input wire        tready,
    input wire        pick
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

  // Track one word the prover picks from its write to its two beats. The RAM
  // read data is cut in the sby script, and its contract is assumed: a read
  // returns the word last written at its address.
  localparam [2:0] T_IDLE = 3'd0;
  localparam [2:0] T_STORED = 3'd1;
  localparam [2:0] T_FLIGHT = 3'd2;
  localparam [2:0] T_QUEUED = 3'd3;
  localparam [2:0] T_DONE = 3'd4;

  reg  [     2:0] t_phase_reg;
  reg  [  AW-1:0] t_addr_reg;
  reg  [    63:0] t_data_reg;
  reg  [    AW:0] t_ahead_reg;
  reg  [    AW:0] t_stored_ahead_reg;
  reg  [     1:0] t_pipe_reg;
  reg  [     1:0] t_slot_reg;

  wire            rd_issue = u_stream.rd_issue;
  wire            word_arrive = u_stream.word_arrive;
  wire            word_take = u_stream.word_take;
  wire            beat_take = tvalid & tready;
  wire [    63:0] rd_data = u_stream.rd_data;
  wire            t_issue = (t_phase_reg == T_STORED) && rd_issue && t_stored_ahead_reg == '0;
  wire            t_arrive = word_arrive && t_pipe_reg[1];
  wire [    AW:0] take_count = {{AW{1'b0}}, word_take};

  always @(posedge clk) begin
    if (!rst_n) begin
      t_phase_reg <= T_IDLE;
      t_pipe_reg  <= 2'b00;
    end else begin
      t_pipe_reg <= {t_pipe_reg[0], t_issue};
      case (t_phase_reg)
        T_IDLE: begin
          if (u_stream.u_ram.wr_en && pick) begin
            t_phase_reg        <= T_STORED;
            t_addr_reg         <= u_stream.u_ram.wr_addr;
            t_data_reg         <= u_stream.u_ram.wr_data;
            t_ahead_reg        <= used - take_count;
            t_stored_ahead_reg <= stored - {{AW{1'b0}}, rd_issue};
          end
        end
        T_STORED: begin
          if (word_take) t_ahead_reg <= t_ahead_reg - 1'b1;
          if (rd_issue && t_stored_ahead_reg != '0) t_stored_ahead_reg <= t_stored_ahead_reg - 1'b1;
          if (t_issue) t_phase_reg <= T_FLIGHT;
        end
        T_FLIGHT: begin
          if (word_take) t_ahead_reg <= t_ahead_reg - 1'b1;
          if (t_arrive) begin
            t_phase_reg <= T_QUEUED;
            t_slot_reg  <= queue_wr;
          end
        end
        T_QUEUED: begin
          if (word_take) begin
            if (t_ahead_reg == '0) t_phase_reg <= T_DONE;
            else t_ahead_reg <= t_ahead_reg - 1'b1;
          end
        end
        default: t_phase_reg <= T_DONE;
      endcase
    end
  end

  // Assume the RAM contract for the picked word only
  always @(*) begin
    if (!init_reg && rst_n && t_arrive) assume (rd_data == t_data_reg);
  end

  // The picked word is never overwritten, leaves the RAM at its turn, and
  // its two beats are the next ones after every word written before it
  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      a_t_phase : assert (t_phase_reg <= T_DONE);
      a_t_pipe : assert (t_pipe_reg != 2'b11 && ((t_pipe_reg != 2'b00) == (t_phase_reg == T_FLIGHT)));
      if (t_phase_reg == T_STORED) begin
        a_t_no_overwrite : assert (!(u_stream.u_ram.wr_en && u_stream.u_ram.wr_addr == t_addr_reg));
        a_t_stored_place : assert (t_stored_ahead_reg < stored &&
                                   t_addr_reg == rd_ptr + t_stored_ahead_reg[AW-1:0]);
        a_t_stored_ahead : assert (t_ahead_reg == t_stored_ahead_reg + {{(AW - 1) {1'b0}}, inflight} +
                                   {{(AW - 2) {1'b0}}, queued});
        if (t_issue) a_t_issue_addr : assert (u_stream.u_ram.rd_en && u_stream.u_ram.rd_addr == t_addr_reg);
      end
      if (t_phase_reg == T_FLIGHT) begin
        if (t_pipe_reg[0]) a_t_flight_early : assert (pipe[0] && t_ahead_reg == {{(AW - 2) {1'b0}}, queued} + pipe[1]);
        if (t_pipe_reg[1]) a_t_flight_late : assert (pipe[1] && t_ahead_reg == {{(AW - 2) {1'b0}}, queued});
      end
      if (t_phase_reg == T_QUEUED) begin
        a_t_queued_place : assert (t_ahead_reg < {{(AW - 2) {1'b0}}, queued} &&
                                   t_slot_reg == queue_rd + t_ahead_reg[1:0]);
        a_t_queued_word : assert (u_stream.queue_reg[t_slot_reg] == t_data_reg);
        if (t_ahead_reg == '0 && beat_take)
          a_t_beat : assert (tdata == (out_half ? t_data_reg[63:32] : t_data_reg[31:0]));
      end
      if (t_phase_reg == T_STORED || t_phase_reg == T_FLIGHT)
        a_t_not_taken : assert (!(word_take && t_ahead_reg == '0));
    end
  end


endmodule
