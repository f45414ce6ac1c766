// Bracken-RSP spectrogram column engine

`include "brk_widths.vh"

module brk_stft #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       hop_evt_valid,
    input  wire                                       hop_evt_start,
    input  wire [      `BRK_HOP_CFG_W(NUM_SLOTS)-1:0] hop_evt_cfg,
    input  wire                                       bf_hop_valid,
    input  wire [                     `BRK_HOP_W-1:0] bf_hop_hop,
    input  wire [                                3:0] bf_hop_clip,
    input  wire [`BRK_SLOT_INFO_BUS_W(NUM_SLOTS)-1:0] bf_slot_info,
    output wire                                       ring_rd_en,
    output wire [        `BRK_RING_AW(NUM_SLOTS)-1:0] ring_rd_addr,
    input  wire [               `BRK_RING_DATA_W-1:0] ring_rd_data,
    output wire                                       read_done,
    output wire                                       col_bin_valid,
    output wire [               `BRK_BIN_POWER_W-1:0] col_bin_data,
    output wire [                 `BRK_STFT_LOG2-1:0] col_bin_index,
    output wire                                       col_done_valid,
    output wire [                `BRK_COL_INFO_W-1:0] col_info,
    input  wire                                       col_rd_en,
    input  wire [                                1:0] col_rd_bank,
    input  wire [                 `BRK_STFT_LOG2-1:0] col_rd_addr,
    output wire [               `BRK_BIN_POWER_W-1:0] col_rd_data,
    input  wire                                       col_release,
    output wire                                       busy
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_START = 2'd1;
  localparam [1:0] ST_READ = 2'd2;

  localparam [1:0] START_LAST = 2'd2;
  localparam [1:0] LAST_BANK = 2'd2;
  localparam SHIFT_W = 4;
  localparam EXPONENT_W = 6;
  localparam PRODUCT_W = 40;
  localparam WINDOW_W = 20;
  localparam DELAY_W = 2 * PRODUCT_W + 4;
  localparam PRODUCT_STAGES = 3;
  localparam HOLD_STAGES = 3;
  localparam GAPS_W = 8;
  localparam FILL_W = 8;
  localparam DESC_INFO_W = COL_INFO_W - 2;
  localparam DESC_DEPTH = 4;
  localparam DESC_AW = 2;
  localparam NUM_BANKS = 3;
  localparam [SLOT_W-1:0] LAST_SLOT = {SLOT_W{1'b1}};
  localparam SCALE_STAGES = 3;
  localparam [6:0] SCALE_OFFSET = 7'd52;
  localparam FFT_OUT_W = 23;
  localparam POWER_STAGES = 5;

  // Slot information words
  wire [SLOT_INFO_W-1:0] info_word[0:NUM_SLOTS-1];
  reg [SLOT_INFO_BUS_W-1:0] info_reg;

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < NUM_SLOTS; slot_index = slot_index + 1) begin : g_info
      assign info_word[slot_index] = info_reg[slot_index*SLOT_INFO_W+:SLOT_INFO_W];
    end
  endgenerate

  // Gap limit of the hop that ended last
  reg [7:0] cfg_gap_limit_reg;
  reg [7:0] gap_limit_reg;

  always @(posedge clk) begin
    if (!rst_n) cfg_gap_limit_reg <= 8'd0;
    else if (hop_evt_valid | hop_evt_start) cfg_gap_limit_reg <= hop_evt_cfg[HC_GAP_LIM_LSB+:8];
  end

  // Read sequencer
  reg  [          1:0] state_reg;
  reg  [          1:0] state_next;
  reg  [   SLOT_W-1:0] slot_reg;
  reg  [   SLOT_W-1:0] slot_next;
  reg  [STFT_LOG2-1:0] sample_reg;
  reg  [STFT_LOG2-1:0] sample_next;
  reg  [          1:0] start_count_reg;
  reg  [          1:0] start_count_next;
  reg  [    HOP_W-1:0] hop_reg;
  reg  [          3:0] clip_reg;
  reg                  read_done_reg;
  wire                 hop_accept;
  wire                 reading;
  wire                 last_sample;
  wire                 last_slot;
  wire                 slot_load;

  assign hop_accept = bf_hop_valid & (state_reg == ST_IDLE);
  assign reading = (state_reg == ST_READ);
  assign last_sample = (sample_reg == {STFT_LOG2{1'b1}});
  assign last_slot = (slot_reg == LAST_SLOT);
  assign slot_load   = ((state_reg == ST_START) && (start_count_reg == 2'd0)) ||
      (reading && last_sample && !last_slot);

  always @(*) begin
    state_next       = state_reg;
    slot_next        = slot_reg;
    sample_next      = sample_reg;
    start_count_next = start_count_reg;
    case (state_reg)
      ST_IDLE: begin
        if (bf_hop_valid) begin
          state_next       = ST_START;
          slot_next        = {SLOT_W{1'b0}};
          sample_next      = {STFT_LOG2{1'b0}};
          start_count_next = START_LAST;
        end
      end
      ST_START: begin
        start_count_next = start_count_reg - 1'b1;
        if (start_count_reg == 2'd0) state_next = ST_READ;
      end
      ST_READ: begin
        sample_next = sample_reg + 1'b1;
        if (last_sample) begin
          slot_next = slot_reg + 1'b1;
          if (last_slot) state_next = ST_IDLE;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_IDLE;
      slot_reg        <= {SLOT_W{1'b0}};
      sample_reg      <= {STFT_LOG2{1'b0}};
      start_count_reg <= 2'd0;
      read_done_reg   <= 1'b0;
    end else begin
      state_reg       <= state_next;
      slot_reg        <= slot_next;
      sample_reg      <= sample_next;
      start_count_reg <= start_count_next;
      read_done_reg   <= reading & last_sample & last_slot;
    end
  end

  // Capture the hop
  always @(posedge clk) begin
    if (hop_accept) begin
      info_reg      <= bf_slot_info;
      hop_reg       <= bf_hop_hop;
      clip_reg      <= bf_hop_clip;
      gap_limit_reg <= cfg_gap_limit_reg;
    end
  end

  // Fetch the next slot two cycles ahead
  wire [       SLOT_W:0] fetch_slot;
  reg  [SLOT_INFO_W-1:0] fetch_info_reg;
  reg  [SLOT_INFO_W-1:0] next_info_reg;

  assign fetch_slot = reading ? {1'b0, slot_reg} + 1'b1 : {(SLOT_W + 1) {1'b0}};

  always @(posedge clk) begin
    if (!fetch_slot[SLOT_W]) fetch_info_reg <= info_word[fetch_slot[SLOT_W-1:0]];
    else fetch_info_reg <= {SLOT_INFO_W{1'b0}};
    next_info_reg <= fetch_info_reg;
  end

  // Current slot
  reg  [SLOT_INFO_W-1:0] slot_info_reg;
  reg  [       FILL_W:0] zero_limit_reg;
  wire [     FILL_W-1:0] next_fill;

  assign next_fill = next_info_reg[SI_FILL_LSB+:FILL_W];

  always @(posedge clk) begin
    if (slot_load) begin
      slot_info_reg  <= next_info_reg;
      zero_limit_reg <= 9'd128 - {1'b0, next_fill};
    end
  end

  // Ring reads, oldest sample first
  wire read_zero;

  assign read_zero = ({2'b00, sample_reg} < zero_limit_reg);

  // Register the ring read port from the next state, because it drives the
  // address pins of every ring macro.
  reg                  ring_en_reg;
  reg  [   SLOT_W-1:0] ring_slot_reg;
  reg  [STFT_LOG2-1:0] ring_index_reg;
  wire [          2:0] ring_hop_next;

  assign ring_hop_next = hop_accept ? bf_hop_hop[2:0] : hop_reg[2:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_en_reg <= 1'b0;
    end else begin
      ring_en_reg <= (state_next == ST_READ);
    end
  end

  always @(posedge clk) begin
    ring_slot_reg  <= slot_next;
    ring_index_reg <= {ring_hop_next + 3'd1, 4'd0} + sample_next;
  end

  // Tags alongside the ring read latency
  reg [1:0] tag_valid_reg;
  reg [1:0] tag_first_reg;
  reg [1:0] tag_last_reg;
  reg [1:0] tag_zero_reg;
  reg [STFT_LOG2-1:0] tag_sample_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_reg <= 2'b00;
    end else begin
      tag_valid_reg <= {tag_valid_reg[0], reading};
    end
  end

  always @(posedge clk) begin
    tag_first_reg     <= {tag_first_reg[0], sample_reg == {STFT_LOG2{1'b0}}};
    tag_last_reg      <= {tag_last_reg[0], last_sample};
    tag_zero_reg      <= {tag_zero_reg[0], read_zero};
    tag_sample_reg[0] <= sample_reg;
    tag_sample_reg[1] <= tag_sample_reg[0];
  end

  // Descriptor fields of the slot being read
  reg [DESC_INFO_W-1:0] desc_stage_reg;
  reg                   desc_full_reg;
  reg                   desc_live_reg;

  always @(posedge clk) begin
    if (reading && last_sample) begin
      desc_stage_reg                    <= {DESC_INFO_W{1'b0}};
      desc_stage_reg[CI_HOP_LSB+:HOP_W] <= hop_reg;
      desc_stage_reg[CI_SLOT_LSB+:4]    <= {{(4 - SLOT_W) {1'b0}}, slot_reg};
      desc_stage_reg[CI_GEN_LSB+:GEN_W] <= slot_info_reg[SI_GEN_LSB+:GEN_W];
      desc_stage_reg[CI_LIVE]           <= slot_info_reg[SI_LIVE];
      desc_stage_reg[CI_MANUAL]         <= slot_info_reg[SI_MANUAL];
      desc_stage_reg[CI_RANGE_LSB+:8]   <= slot_info_reg[SI_RANGE_LSB+:8];
      desc_stage_reg[CI_ANGLE_LSB+:4]   <= slot_info_reg[SI_ANGLE_LSB+:4];
      desc_stage_reg[CI_SPAN_LSB+:4]    <= slot_info_reg[SI_SPAN_LSB+:4];
      desc_stage_reg[CI_CLIP_LSB+:4]    <= clip_reg;
      desc_full_reg                     <= (slot_info_reg[SI_FILL_LSB+:FILL_W] == 8'd128);
      desc_live_reg                     <= slot_info_reg[SI_LIVE];
    end
  end

  // Ring data: zero fill, count gaps
  reg                  data_valid_reg;
  reg                  data_first_reg;
  reg                  data_last_reg;
  reg  [   RING_W-1:0] data_re_reg;
  reg  [   RING_W-1:0] data_im_reg;
  reg  [STFT_LOG2-1:0] data_sample_reg;
  reg  [   GAPS_W-1:0] gap_count_reg;
  wire                 gap_taken;

  assign gap_taken = ring_rd_data[2*RING_W] & ~tag_zero_reg[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      data_valid_reg <= 1'b0;
    end else begin
      data_valid_reg <= tag_valid_reg[1];
    end
  end

  always @(posedge clk) begin
    data_first_reg  <= tag_first_reg[1];
    data_last_reg   <= tag_last_reg[1];
    data_sample_reg <= tag_sample_reg[1];
    if (tag_zero_reg[1]) begin
      data_re_reg <= {RING_W{1'b0}};
      data_im_reg <= {RING_W{1'b0}};
    end else begin
      data_re_reg <= ring_rd_data[RING_W-1:0];
      data_im_reg <= ring_rd_data[2*RING_W-1:RING_W];
    end
    if (tag_valid_reg[1]) begin
      if (tag_first_reg[1]) gap_count_reg <= {{(GAPS_W - 1) {1'b0}}, gap_taken};
      else gap_count_reg <= gap_count_reg + {{(GAPS_W - 1) {1'b0}}, gap_taken};
    end
  end

  // Window ROM, read alongside the ring data
  wire [WINDOW_W-1:0] window;

  brk_rom_hann u_rom_hann (
      .clk (clk),
      .addr(tag_sample_reg[1]),
      .data(window)
  );

  // Window products c G
  reg  [PRODUCT_STAGES-1:0] product_valid_reg;
  reg  [PRODUCT_STAGES-1:0] product_first_reg;
  reg  [PRODUCT_STAGES-1:0] product_last_reg;
  reg  [     STFT_LOG2-1:0] product_sample_reg[0:PRODUCT_STAGES-1];
  reg  [               3:0] product_shift_reg [0:PRODUCT_STAGES-1];
  wire [     PRODUCT_W-1:0] product_re;
  wire [     PRODUCT_W-1:0] product_im;
  wire                      product_valid;
  wire                      product_first;

  assign product_valid = product_valid_reg[PRODUCT_STAGES-1];
  assign product_first = product_valid & product_first_reg[PRODUCT_STAGES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      product_valid_reg <= {PRODUCT_STAGES{1'b0}};
    end else begin
      product_valid_reg <= {product_valid_reg[PRODUCT_STAGES-2:0], data_valid_reg};
    end
  end

  integer product_stage;
  always @(posedge clk) begin
    product_first_reg     <= {product_first_reg[PRODUCT_STAGES-2:0], data_first_reg};
    product_last_reg      <= {product_last_reg[PRODUCT_STAGES-2:0], data_last_reg};
    product_sample_reg[0] <= data_sample_reg;
    product_shift_reg[0]  <= window[WINDOW_W-1:WIN_W];
    for (product_stage = 1; product_stage < PRODUCT_STAGES; product_stage = product_stage + 1) begin
      product_sample_reg[product_stage] <= product_sample_reg[product_stage-1];
      product_shift_reg[product_stage]  <= product_shift_reg[product_stage-1];
    end
  end

  brk_stft_product u_product_re (
      .clk    (clk),
      .sample (data_re_reg),
      .window (window[WIN_W-1:0]),
      .product(product_re)
  );

  brk_stft_product u_product_im (
      .clk    (clk),
      .sample (data_im_reg),
      .window (window[WIN_W-1:0]),
      .product(product_im)
  );

  // Column exponent from the largest windowed part
  wire [EXPONENT_W-1:0] pending_exponent;
  wire                  exponent_found;

  brk_stft_peak u_peak (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (product_valid),
      .in_first      (product_first_reg[PRODUCT_STAGES-1]),
      .in_last       (product_last_reg[PRODUCT_STAGES-1]),
      .product_re    (product_re),
      .product_im    (product_im),
      .shift         (product_shift_reg[PRODUCT_STAGES-1]),
      .exponent      (pending_exponent),
      .exponent_valid(exponent_found)
  );

  // Hold the products of a column until its exponent is known
  // The read of sample j comes 127 cycles after its write, one cycle before
  // the next column can write the same address.
  wire                 delay_valid;
  wire                 delay_first;
  wire [STFT_LOG2-1:0] delay_index;
  wire [  DELAY_W-1:0] delay_word;

  brk_fft_tag #(
      .LOG2_SIZE(STFT_LOG2),
      .DELAY    (STFT_N - 1)
  ) u_delay_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_first (product_first),
      .out_valid(delay_valid),
      .out_first(delay_first),
      .out_index(delay_index)
  );

  brk_ram_1r1w #(
      .DEPTH(STFT_N),
      .WIDTH(DELAY_W)
  ) u_delay_ram (
      .clk    (clk),
      .wr_en  (product_valid),
      .wr_addr(product_sample_reg[PRODUCT_STAGES-1]),
      .wr_data({product_shift_reg[PRODUCT_STAGES-1], product_im, product_re}),
      .rd_en  (delay_valid),
      .rd_addr(delay_index),
      .rd_data(delay_word)
  );

  // Register the delayed word, so the exponent of its column is ready
  reg [HOLD_STAGES-1:0] hold_valid_reg;
  reg [HOLD_STAGES-1:0] hold_first_reg;
  reg [HOLD_STAGES-1:0] hold_last_reg;
  reg [DELAY_W-1:0] hold_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= {HOLD_STAGES{1'b0}};
      hold_first_reg <= {HOLD_STAGES{1'b0}};
      hold_last_reg  <= {HOLD_STAGES{1'b0}};
    end else begin
      hold_valid_reg <= {hold_valid_reg[HOLD_STAGES-2:0], delay_valid};
      hold_first_reg <= {hold_first_reg[HOLD_STAGES-2:0], delay_first};
      hold_last_reg <= {
        hold_last_reg[HOLD_STAGES-2:0], delay_valid & (delay_index == {STFT_LOG2{1'b1}})
      };
    end
  end

  always @(posedge clk) begin
    hold_word_reg <= delay_word;
  end

  // Take the pending exponent over at the first sample of each column
  reg  [EXPONENT_W-1:0] column_exponent_reg;
  wire [EXPONENT_W-1:0] sample_exponent;
  wire                  hold_valid;
  wire                  hold_first;

  assign hold_valid      = hold_valid_reg[HOLD_STAGES-1];
  assign hold_first      = hold_valid & hold_first_reg[HOLD_STAGES-1];
  assign sample_exponent = hold_first ? pending_exponent : column_exponent_reg;

  always @(posedge clk) begin
    if (hold_valid) column_exponent_reg <= sample_exponent;
  end

  // Scale to the transform input x
  reg  [SCALE_STAGES-1:0] scale_valid_reg;
  reg  [SCALE_STAGES-1:0] scale_first_reg;
  reg  [SCALE_STAGES-1:0] scale_last_reg;
  wire [       WIN_W-1:0] scaled_re;
  wire [       WIN_W-1:0] scaled_im;

  always @(posedge clk) begin
    if (!rst_n) begin
      scale_valid_reg <= {SCALE_STAGES{1'b0}};
      scale_first_reg <= {SCALE_STAGES{1'b0}};
      scale_last_reg  <= {SCALE_STAGES{1'b0}};
    end else begin
      scale_valid_reg <= {scale_valid_reg[SCALE_STAGES-2:0], hold_valid};
      scale_first_reg <= {scale_first_reg[SCALE_STAGES-2:0], hold_first};
      scale_last_reg <= {
        scale_last_reg[SCALE_STAGES-2:0], hold_valid & hold_last_reg[HOLD_STAGES-1]
      };
    end
  end

  brk_stft_scale u_scale_re (
      .clk     (clk),
      .product (hold_word_reg[PRODUCT_W-1:0]),
      .exponent(sample_exponent),
      .shift   (hold_word_reg[DELAY_W-1:2*PRODUCT_W]),
      .result  (scaled_re)
  );

  brk_stft_scale u_scale_im (
      .clk     (clk),
      .product (hold_word_reg[2*PRODUCT_W-1:PRODUCT_W]),
      .exponent(sample_exponent),
      .shift   (hold_word_reg[DELAY_W-1:2*PRODUCT_W]),
      .result  (scaled_im)
  );

  // Column descriptors, queued from the last ring sample to the last bin
  reg  [DESC_INFO_W-1:0] desc_mem_reg   [0:DESC_DEPTH-1];
  reg  [    DESC_AW-1:0] desc_wr_reg;
  reg  [    DESC_AW-1:0] desc_rd_reg;
  reg  [      DESC_AW:0] desc_count_reg;
  reg                    desc_push;
  reg  [DESC_INFO_W-1:0] desc_word;
  wire                   col_valid;
  wire                   desc_pop;

  assign col_valid = desc_live_reg & desc_full_reg & (gap_count_reg <= gap_limit_reg);

  always @(*) begin
    desc_push                      = data_valid_reg & data_last_reg;
    desc_word                      = desc_stage_reg;
    desc_word[CI_VALID]            = col_valid;
    desc_word[CI_GAPS_LSB+:GAPS_W] = gap_count_reg;
  end

  // Write 2e - 52 into the newest entry once the column exponent is found
  wire [DESC_AW-1:0] desc_newest;
  wire [SCALE_W-1:0] column_scale_base;

  assign desc_newest       = desc_wr_reg - 1'b1;
  assign column_scale_base = {pending_exponent, 1'b0} - SCALE_OFFSET;

  always @(posedge clk) begin
    if (desc_push) desc_mem_reg[desc_wr_reg] <= desc_word;
    if (exponent_found) desc_mem_reg[desc_newest][CI_SCALE_LSB+:SCALE_W] <= column_scale_base;
  end

  // Input energy and column shift
  wire [SHIFT_W-1:0] pending_shift;

  brk_stft_energy u_energy (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scale_valid_reg[SCALE_STAGES-1]),
      .in_first (scale_first_reg[SCALE_STAGES-1]),
      .in_last  (scale_last_reg[SCALE_STAGES-1]),
      .sample_re(scaled_re),
      .sample_im(scaled_im),
      .shift    (pending_shift)
  );

  // FFT
  wire                 fft_valid;
  wire                 fft_first;
  wire [STFT_LOG2-1:0] fft_index;
  wire [FFT_OUT_W-1:0] fft_re;
  wire [FFT_OUT_W-1:0] fft_im;

  brk_fft_sdf #(
      .LOG2_SIZE(STFT_LOG2),
      .IN_W     (WIN_W),
      .OUT_W    (FFT_OUT_W)
  ) u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scale_valid_reg[SCALE_STAGES-1]),
      .in_first (scale_first_reg[SCALE_STAGES-1]),
      .in_re    (scaled_re),
      .in_im    (scaled_im),
      .out_valid(fft_valid),
      .out_first(fft_first),
      .out_index(fft_index),
      .out_re   (fft_re),
      .out_im   (fft_im)
  );

  // Bin power, with the shift taken over at the first output of each column
  reg  [   POWER_STAGES-1:0] power_valid_reg;
  reg  [   POWER_STAGES-1:0] power_first_reg;
  reg  [STFT_LOG2-1:0] power_index_reg[0:POWER_STAGES-1];
  reg  [SHIFT_W-1:0] power_shift_reg[0:POWER_STAGES-1];
  reg  [SHIFT_W-1:0] column_shift_reg;
  wire [SHIFT_W-1:0] bin_shift;
  wire [BIN_POWER_W-1:0] power;

  assign bin_shift = fft_first ? pending_shift : column_shift_reg;

  always @(posedge clk) begin
    if (fft_valid) column_shift_reg <= bin_shift;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      power_valid_reg <= {POWER_STAGES{1'b0}};
    end else begin
      power_valid_reg <= {power_valid_reg[POWER_STAGES-2:0], fft_valid};
    end
  end

  integer power_stage;
  always @(posedge clk) begin
    power_first_reg    <= {power_first_reg[POWER_STAGES-2:0], fft_first};
    power_index_reg[0] <= fft_index;
    power_shift_reg[0] <= bin_shift;
    for (power_stage = 1; power_stage < POWER_STAGES; power_stage = power_stage + 1) begin
      power_index_reg[power_stage] <= power_index_reg[power_stage-1];
      power_shift_reg[power_stage] <= power_shift_reg[power_stage-1];
    end
  end

  brk_stft_power u_power (
      .clk      (clk),
      .real_part(fft_re),
      .imag_part(fft_im),
      .shift    (bin_shift),
      .power    (power)
  );

  // Column writes and bank ownership
  wire                   bin_valid;
  wire [  STFT_LOG2-1:0] bin_index;
  reg  [  STFT_LOG2-1:0] bin_count_reg;
  reg  [            1:0] write_bank_reg;
  reg  [            1:0] banks_used_reg;
  reg  [            1:0] banks_used_next;
  reg                    col_done_reg;
  reg  [ COL_INFO_W-1:0] col_info_reg;
  reg  [DESC_INFO_W-1:0] close_info;
  wire                   column_open;
  wire                   column_close;

  assign bin_valid    = power_valid_reg[POWER_STAGES-1];
  assign bin_index    = power_index_reg[POWER_STAGES-1];
  assign column_open  = bin_valid & power_first_reg[POWER_STAGES-1];
  assign column_close = bin_valid & (bin_count_reg == {STFT_LOG2{1'b1}});
  assign desc_pop     = column_close;

  always @(*) begin
    banks_used_next = banks_used_reg;
    if (column_open && !col_release) banks_used_next = banks_used_reg + 1'b1;
    if (!column_open && col_release) banks_used_next = banks_used_reg - 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bin_count_reg  <= {STFT_LOG2{1'b0}};
      write_bank_reg <= 2'd0;
      banks_used_reg <= 2'd0;
      col_done_reg   <= 1'b0;
    end else begin
      if (column_open) bin_count_reg <= {{(STFT_LOG2 - 1) {1'b0}}, 1'b1};
      else if (bin_valid) bin_count_reg <= bin_count_reg + 1'b1;
      if (column_close) begin
        write_bank_reg <= (write_bank_reg == LAST_BANK) ? 2'd0 : write_bank_reg + 1'b1;
      end
      banks_used_reg <= banks_used_next;
      col_done_reg   <= column_close;
    end
  end

  // Add the column shift to 2e - 52
  always @(*) begin
    close_info = desc_mem_reg[desc_rd_reg];
    close_info[CI_SCALE_LSB+:SCALE_W] = close_info[CI_SCALE_LSB+:SCALE_W] +
        {{(SCALE_W - SHIFT_W) {1'b0}}, power_shift_reg[POWER_STAGES-1]};
  end

  always @(posedge clk) begin
    if (column_close) col_info_reg <= {write_bank_reg, close_info};
  end

  // Descriptor queue pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_wr_reg    <= {DESC_AW{1'b0}};
      desc_rd_reg    <= {DESC_AW{1'b0}};
      desc_count_reg <= {(DESC_AW + 1) {1'b0}};
    end else begin
      if (desc_push) desc_wr_reg <= desc_wr_reg + 1'b1;
      if (desc_pop) desc_rd_reg <= desc_rd_reg + 1'b1;
      if (desc_push && !desc_pop) desc_count_reg <= desc_count_reg + 1'b1;
      if (!desc_push && desc_pop) desc_count_reg <= desc_count_reg - 1'b1;
    end
  end

  // Column buffer, three banks of 128 bins
  brk_ram_1r1w #(
      .DEPTH(NUM_BANKS * STFT_N),
      .WIDTH(BIN_POWER_W)
  ) u_column_ram (
      .clk    (clk),
      .wr_en  (bin_valid),
      .wr_addr({write_bank_reg, bin_index}),
      .wr_data(power),
      .rd_en  (col_rd_en),
      .rd_addr({col_rd_bank, col_rd_addr}),
      .rd_data(col_rd_data)
  );

  assign ring_rd_en = ring_en_reg;
  assign ring_rd_addr = {ring_slot_reg, ring_index_reg};
  assign read_done = read_done_reg;
  assign col_bin_valid = bin_valid;
  assign col_bin_data = power;
  assign col_bin_index = bin_index;
  assign col_done_valid = col_done_reg;
  assign col_info = col_info_reg;
  assign busy           = (state_reg != ST_IDLE) | (|tag_valid_reg) | data_valid_reg |
      (|scale_valid_reg) | (desc_count_reg != {(DESC_AW + 1) {1'b0}}) | (|power_valid_reg) |
      col_done_reg;

endmodule
