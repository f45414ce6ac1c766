// Bracken-RSP feature checker

`include "brk_widths.vh"

module brk_feat_checker #(
    parameter DEPTH_BEATS = 2048
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        col_bin_valid,
    input logic [                 6:0] bin_count,
    input logic                        col_done_valid,
    input logic                        ctx_push,
    input logic                        ctx_issue,
    input logic                        ctx_retire,
    input logic [                 2:0] ctx_count,
    input logic [                 2:0] ctx_waiting,
    input logic                        col_rd_en,
    input logic [ `BRK_COL_BANK_W-1:0] col_rd_bank,
    input logic                        col_release,
    input logic                        divide_start,
    input logic [`BRK_MOMENT_S0_W-1:0] divisor,
    input logic [                27:0] centroid_dividend,
    input logic [                33:0] spread_dividend,
    input logic                        open_valid,
    input logic                        open_room,
    input logic                        word_write,
    input logic [`BRK_SPEC_WORD_W-1:0] word_data,
    input logic                        out_half,
    input logic [                11:0] words_used,
    input logic                        spec_drop,
    input logic                        tvalid,
    input logic                        tready,
    input logic [`BRK_SPEC_DATA_W-1:0] tdata,
    input logic                        tlast
);

  // Sample the reset for the disable conditions. They read rst_n after the
  // clock edge, so without this an attempt that starts in a one-cycle reset
  // would run on.
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam DEPTH_WORDS = DEPTH_BEATS / 2;
  localparam COLUMN_WORDS = 65;
  localparam COLUMN_BEATS = 130;
  localparam WORD_AW = $clog2(DEPTH_WORDS);
  localparam [8:0] RELEASE_AGE = 9'd255;

  // Columns arrive whole
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) col_done_valid |-> bin_count == 7'd0)
  else $error("brk_feat: column done after a partial column");

  // Context queue
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) ctx_push |-> ctx_count < 3'd4)
  else $error("brk_feat: column context overflow");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset) ctx_retire |-> ctx_count != 3'd0)
  else $error("brk_feat: retire without a column");

  // Keeping pace: a column never waits behind more than the one being read
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) ctx_waiting <= 3'd1)
  else $error("brk_feat: read pass falls behind the column engine");

  // Each column is read once, 128 consecutive addresses of one bank, then released
  logic [7:0] read_run;
  logic [1:0] read_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) read_run <= '0;
    else if (col_rd_en) begin
      read_run  <= (read_run == 8'd127) ? 8'd0 : read_run + 8'd1;
      read_bank <= col_rd_bank;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      col_rd_en && read_run != 8'd0 |-> col_rd_bank == read_bank)
  else $error("brk_feat: column read changes bank");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      col_rd_en && read_run != 8'd127 |=> col_rd_en)
  else $error("brk_feat: column read pass stops early");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      col_rd_en && read_run == 8'd127 |=> col_release)
  else $error("brk_feat: column not released after its read pass");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset) col_release |-> $past(
      col_rd_en
  ) && read_run == 8'd0)
  else $error("brk_feat: release outside the end of a read pass");

  // Every column is released at the latest in the 256th cycle after its
  // col_done, the pace the column engine's banks rely on
  logic [1:0] held_count;
  logic [8:0] held_age[3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
    end else begin
      held_count <= held_count + col_done_valid - col_release;
      if (col_release) begin
        held_age[0] <= held_age[1] + 1'b1;
        held_age[1] <= held_age[2] + 1'b1;
      end else begin
        held_age[0] <= held_age[0] + 1'b1;
        held_age[1] <= held_age[1] + 1'b1;
      end
      held_age[2] <= held_age[2] + 1'b1;
      if (col_done_valid) held_age[held_count-col_release] <= '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || in_reset) col_release |-> held_count != 2'd0)
  else $error("brk_feat: release without a finished column");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      held_count != 2'd0 && held_age[0] == RELEASE_AGE |-> col_release)
  else $error("brk_feat: column held past 256 cycles after its col_done");

  // Divider range: the quotient fits its width
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      divide_start && divisor != 18'd0 |->
      {11'd0, centroid_dividend} < ({21'd0, divisor} << 11) &&
      {17'd0, spread_dividend} < ({33'd0, divisor} << 17))
  else $error("brk_feat: divider quotient out of range");

  // Whole columns into the FIFO or none
  logic [7:0] column_words;
  logic       column_kept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column_words <= '0;
      column_kept  <= 1'b0;
    end else if (open_valid) begin
      column_words <= {7'd0, word_write};
      column_kept  <= open_room;
    end else if (word_write) begin
      column_words <= column_words + 8'd1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      open_valid |-> column_words == (column_kept ? 8'd65 : 8'd0))
  else $error("brk_feat: a column entered the FIFO in part");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset) word_write && !open_valid |-> column_kept)
  else $error("brk_feat: write into a dropped column");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset) words_used <= DEPTH_WORDS)
  else $error("brk_feat: spectrogram FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset) spec_drop |-> $past(
      open_valid && !open_room
  ))
  else $error("brk_feat: drop pulse without a dropped column");

  // Words leave the FIFO in the order written, none lost or repeated
  logic [       63:0] sent_words                        [DEPTH_WORDS];
  logic [  WORD_AW:0] sent_count;
  logic [WORD_AW-1:0] sent_wr;
  logic [WORD_AW-1:0] sent_rd;
  wire                beat_take = tvalid && tready;
  wire  [       63:0] oldest_word = sent_words[sent_rd];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_count <= '0;
      sent_wr    <= '0;
      sent_rd    <= '0;
    end else begin
      if (word_write) begin
        sent_words[sent_wr] <= word_data;
        sent_wr             <= sent_wr + 1'b1;
      end
      if (beat_take && out_half) sent_rd <= sent_rd + 1'b1;
      sent_count <= sent_count + word_write - (beat_take && out_half);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      beat_take |-> sent_count != '0 &&
      tdata == (out_half ? oldest_word[63:32] : oldest_word[31:0]))
  else $error("brk_feat: stream beat is not the next half of the oldest word written");

  // AXI4-Stream rules
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else $error("brk_feat: tvalid high in reset");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ))
  else $error("brk_feat: stream beat changed before it was taken");

  logic [7:0] beat_count;

  always_ff @(posedge clk) begin
    if (!rst_n) beat_count <= '0;
    else if (tvalid && tready) beat_count <= tlast ? 8'd0 : beat_count + 8'd1;
  end

  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      tvalid |-> tlast == (beat_count == COLUMN_BEATS - 1))
  else $error("brk_feat: tlast not on beat 130 of a column");

endmodule

bind brk_feat brk_feat_checker #(
    .DEPTH_BEATS(SPEC_FIFO_BEATS)
) u_feat_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .col_bin_valid    (col_bin_valid),
    .bin_count        (bin_count_reg),
    .col_done_valid   (col_done_valid),
    .ctx_push         (ctx_push),
    .ctx_issue        (ctx_issue),
    .ctx_retire       (ctx_retire),
    .ctx_count        (ctx_count_reg),
    .ctx_waiting      (ctx_waiting_reg),
    .col_rd_en        (col_rd_en),
    .col_rd_bank      (col_rd_bank),
    .col_release      (col_release),
    .divide_start     (divide_start_reg),
    .divisor          (moments_sum0),
    .centroid_dividend({abs_sum1_reg, 4'd0}),
    .spread_dividend  ({moments_sum2, 4'd0}),
    .open_valid       (u_stream.open_valid),
    .open_room        (u_stream.room),
    .word_write       (u_stream.wr_en),
    .word_data        (u_stream.wr_data),
    .out_half         (u_stream.out_half_reg),
    .words_used       (12'(u_stream.used_reg)),
    .spec_drop        (spec_drop),
    .tvalid           (m_axis_spec_tvalid),
    .tready           (m_axis_spec_tready),
    .tdata            (m_axis_spec_tdata),
    .tlast            (m_axis_spec_tlast)
);
