// Bracken-RSP spectrogram column FIFO

`include "brk_widths.vh"

module brk_feat_stream #(
    parameter DEPTH_BEATS = 2048
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        open_valid,
    input  wire [`BRK_SPEC_WORD_W-1:0] open_word,
    input  wire                        bin_valid,
    input  wire [`BRK_BIN_POWER_W-1:0] bin_data,
    output wire                        drop,
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire [`BRK_SPEC_DATA_W-1:0] m_axis_tdata,
    output wire                        m_axis_tlast
);

  // Two beats a word, so a column of 130 beats is 65 words and is written at
  // half rate while its bins arrive one a cycle
  localparam DEPTH = DEPTH_BEATS / 2;
  localparam AW = $clog2(DEPTH);
  localparam WORD_W = `BRK_SPEC_WORD_W;
  localparam BEAT_W = `BRK_SPEC_DATA_W;
  localparam [AW:0] COLUMN_WORDS = 65;
  localparam [7:0] LAST_BEAT = 8'd129;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_AW = 2;

  // Write side: whole columns or nothing
  reg  [    AW-1:0] wr_ptr_reg;
  reg  [      AW:0] used_reg;
  reg  [      AW:0] stored_reg;
  reg               keep_reg;
  reg               half_reg;
  reg  [BEAT_W-1:0] even_reg;
  reg               drop_reg;
  reg               wr_en;
  reg  [WORD_W-1:0] wr_data;
  wire [      AW:0] free_words;
  wire              room;
  wire              rd_issue;

  assign free_words = DEPTH[AW:0] - used_reg;
  assign room       = (free_words >= COLUMN_WORDS);

  always @(*) begin
    wr_en   = 1'b0;
    wr_data = {bin_data, even_reg};
    if (open_valid) begin
      wr_en   = room;
      wr_data = open_word;
    end else if (bin_valid && keep_reg && half_reg) begin
      wr_en = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {AW{1'b0}};
      keep_reg   <= 1'b0;
      half_reg   <= 1'b0;
      drop_reg   <= 1'b0;
    end else begin
      drop_reg <= open_valid & ~room;
      if (open_valid) begin
        keep_reg <= room;
        half_reg <= 1'b1;
      end else if (bin_valid) begin
        half_reg <= ~half_reg;
      end
      if (wr_en) wr_ptr_reg <= wr_ptr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (open_valid || (bin_valid && !half_reg)) even_reg <= bin_data;
  end

  // Read side
  reg  [      AW-1:0] rd_ptr_reg;
  reg  [         1:0] inflight_reg;
  reg  [  QUEUE_AW:0] queue_count_reg;
  reg  [  WORD_W-1:0] queue_reg       [0:QUEUE_DEPTH-1];
  reg  [QUEUE_AW-1:0] queue_wr_reg;
  reg  [QUEUE_AW-1:0] queue_rd_reg;
  reg                 out_half_reg;
  reg  [         7:0] beat_reg;
  reg  [         1:0] rd_pipe_reg;
  wire [  WORD_W-1:0] rd_data;
  wire                word_arrive;
  wire                beat_take;
  wire                word_take;
  wire [  QUEUE_AW:0] committed;

  assign committed   = queue_count_reg + {{(QUEUE_AW - 1) {1'b0}}, inflight_reg};
  assign rd_issue    = (stored_reg != {(AW + 1) {1'b0}}) && (committed < QUEUE_DEPTH[QUEUE_AW:0]);
  assign word_arrive = rd_pipe_reg[1];
  assign beat_take   = m_axis_tvalid & m_axis_tready;
  assign word_take   = beat_take & out_half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg      <= {AW{1'b0}};
      rd_pipe_reg     <= 2'b00;
      inflight_reg    <= 2'd0;
      queue_count_reg <= {(QUEUE_AW + 1) {1'b0}};
      queue_wr_reg    <= {QUEUE_AW{1'b0}};
      queue_rd_reg    <= {QUEUE_AW{1'b0}};
      out_half_reg    <= 1'b0;
      beat_reg        <= 8'd0;
    end else begin
      if (rd_issue) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      rd_pipe_reg <= {rd_pipe_reg[0], rd_issue};
      inflight_reg <= inflight_reg + {1'b0, rd_issue} - {1'b0, word_arrive};
      queue_count_reg <= queue_count_reg + {{QUEUE_AW{1'b0}}, word_arrive} -
          {{QUEUE_AW{1'b0}}, word_take};
      if (word_arrive) queue_wr_reg <= queue_wr_reg + 1'b1;
      if (word_take) queue_rd_reg <= queue_rd_reg + 1'b1;
      if (beat_take) begin
        out_half_reg <= ~out_half_reg;
        beat_reg     <= (beat_reg == LAST_BEAT) ? 8'd0 : beat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (word_arrive) queue_reg[queue_wr_reg] <= rd_data;
  end

  // Occupancy in words until the sink takes them, so the FIFO holds exactly
  // DEPTH_BEATS beats with the output queue counted
  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg   <= {(AW + 1) {1'b0}};
      stored_reg <= {(AW + 1) {1'b0}};
    end else begin
      used_reg   <= used_reg + {{AW{1'b0}}, wr_en} - {{AW{1'b0}}, word_take};
      stored_reg <= stored_reg + {{AW{1'b0}}, wr_en} - {{AW{1'b0}}, rd_issue};
    end
  end

  brk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_ptr_reg),
      .wr_data(wr_data),
      .rd_en  (rd_issue),
      .rd_addr(rd_ptr_reg),
      .rd_data(rd_data)
  );

  assign drop = drop_reg;
  assign m_axis_tvalid = rst_n & (queue_count_reg != {(QUEUE_AW + 1) {1'b0}});
  assign m_axis_tdata  = out_half_reg ? queue_reg[queue_rd_reg][WORD_W-1:BEAT_W] :
      queue_reg[queue_rd_reg][BEAT_W-1:0];
  assign m_axis_tlast = (beat_reg == LAST_BEAT);

endmodule
