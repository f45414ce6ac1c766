// Clutter one-port store schedule formal harness

`include "brk_widths.vh"

module clutter_formal #(
    parameter NUM_TX           = 1,
    parameter SAMPLES_PER_RAMP = 256,
    parameter NUM_SLOTS        = 2
) (
    input wire                                            clk,
    input wire                                            rst_n,
    input wire                                            run_start,
    input wire                                            chirp_go,
    input wire [                    `BRK_PROF_DATA_W-1:0] prof_data,
    input wire [`BRK_CV_AW(NUM_TX, SAMPLES_PER_RAMP)-2:0] watch_word,
    input wire [        `BRK_BIN_W(SAMPLES_PER_RAMP)-1:0] watch_bin,
    input wire                                            watch_bank
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam POINT_W = LOG2_N + 1;
  localparam WORD_AW = CV_AW - 1;
  localparam [POINT_W-1:0] LAST_POINT = {POINT_W{1'b1}};
  localparam [3:0] WRITE_AGE_MAX = 4'd8;
  localparam [4:0] POWER_READ_AGE = 5'd9;
  localparam [4:0] POWER_WRITE_AGE_MAX = 5'd15;
  localparam HP_AW = (BIN_W < 8) ? 8 : BIN_W;

  // Start in reset
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // Chirps of 2N points in the order of the range transform: lane a and b of
  // each bin, bins in order, frame 0 then frame 1, with any gap between chirps
  reg               active_reg;
  reg [POINT_W-1:0] point_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      point_reg  <= {POINT_W{1'b0}};
    end else if (active_reg) begin
      point_reg <= point_reg + 1'b1;
      if (point_reg == LAST_POINT) active_reg <= chirp_go;
    end else begin
      active_reg <= chirp_go;
    end
  end

  wire             prof_valid = active_reg;
  wire             prof_lane = point_reg[0];
  wire [BIN_W-1:0] prof_bin = point_reg[BIN_W:1];
  wire             prof_frame = point_reg[POINT_W-1];
  wire             prof_first = point_reg[POINT_W-2:0] == {(POINT_W - 1) {1'b0}};
  wire             prof_last = point_reg[POINT_W-2:0] == {(POINT_W - 1) {1'b1}};

  brk_clutter #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_clutter (
      .clk             (clk),
      .rst_n           (rst_n),
      .run_start       (run_start),
      .desc_valid      (1'b0),
      .desc_data       ({DESC_W{1'b0}}),
      .prof_valid      (prof_valid),
      .prof_data       (prof_data),
      .prof_bin        (prof_bin),
      .prof_lane       (prof_lane),
      .prof_frame      (prof_frame),
      .prof_first      (prof_first),
      .prof_last       (prof_last),
      .chirp_done_valid(),
      .chirp_done_desc (),
      .bf_cv_rd_en     (1'b0),
      .bf_cv_rd_addr   ({CV_AW{1'b0}}),
      .trk_cv_rd_en    (1'b0),
      .trk_cv_rd_addr  ({CV_AW{1'b0}}),
      .cv_rd_data      (),
      .hp_rd_en        (1'b0),
      .hp_rd_bank      (1'b0),
      .hp_rd_addr      ({BIN_W{1'b0}}),
      .hp_rd_data      (),
      .hp_done_valid   (),
      .hp_done_hop     (),
      .hp_done_last_gap(),
      .busy            ()
  );

  // The chirp's TX, hop parity, seed and hop-start flags come from the
  // parameter FIFO, cut free in the sby script, so every chirp may take any
  // TX and bank and be a seed chirp or start its hop
  wire               chirp_tx = u_clutter.point_param[u_clutter.PF_TX];
  wire [WORD_AW-1:0] pair_word;

  generate
    if (NUM_TX == 2) begin : g_two_tx
      assign pair_word = {chirp_tx, prof_frame, prof_bin};
    end else begin : g_one_tx
      assign pair_word = {prof_frame, prof_bin};
    end
  endgenerate

  // One watched word, any value held for the whole run
  reg [WORD_AW-1:0] watch_prev_reg;
  reg [  BIN_W-1:0] watch_bin_prev_reg;
  reg               watch_bank_prev_reg;

  always @(posedge clk) begin
    watch_prev_reg      <= watch_word;
    watch_bin_prev_reg  <= watch_bin;
    watch_bank_prev_reg <= watch_bank;
  end

  always @(*) begin
    if (!init_reg) begin
      assume (watch_word == watch_prev_reg);
      assume (watch_bin == watch_bin_prev_reg);
      assume (watch_bank == watch_bank_prev_reg);
    end
  end

  // Port accesses of the watched word
  wire               port_en = u_clutter.u_background.port_en;
  wire               port_we = u_clutter.u_background.port_we;
  wire [WORD_AW-1:0] port_addr = u_clutter.u_background.port_addr;
  wire               port_read = port_en && !port_we && port_addr == watch_word;
  wire               port_write = port_en && port_we && port_addr == watch_word;
  wire               taken = prof_valid && !prof_lane && pair_word == watch_word;

  // Update owed to the watched word since its pair was taken, and its age
  reg                pending_reg;
  reg  [        3:0] age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      age_reg     <= 4'd0;
    end else if (taken) begin
      pending_reg <= 1'b1;
      age_reg     <= 4'd0;
    end else begin
      if (port_write) pending_reg <= 1'b0;
      if (age_reg != 4'hf) age_reg <= age_reg + 1'b1;
    end
  end

  // Schedule: the word is read only in the cycle after its pair is taken, so
  // after the previous update landed; each update is written once, within
  // nine cycles of the take, and before the word is taken again
  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      a_chirp_whole : assert (active_reg || point_reg == {POINT_W{1'b0}});
      if (port_read) a_read_after_take : assert (pending_reg && age_reg == 4'd0);
      if (port_write) a_write_owed : assert (pending_reg);
      if (taken) a_update_not_lost : assert (!pending_reg || port_write);
      if (pending_reg) a_write_in_time : assert (age_reg <= WRITE_AGE_MAX);
    end
  end

  // Hop-power word of the watched bin and bank, taken at lane b of each frame
  wire chirp_bank = u_clutter.point_param[u_clutter.PF_BANK];
  wire power_fresh = u_clutter.point_param[u_clutter.PF_HOP_START] & ~prof_frame;
  wire power_taken = prof_valid && prof_lane && prof_bin == watch_bin && chirp_bank == watch_bank;

  wire bank_en = watch_bank ? u_clutter.g_bank[1].u_hop_power.port_en :
      u_clutter.g_bank[0].u_hop_power.port_en;
  wire bank_we = watch_bank ? u_clutter.g_bank[1].u_hop_power.port_we :
      u_clutter.g_bank[0].u_hop_power.port_we;
  wire [HP_AW-1:0] bank_addr = watch_bank ? u_clutter.g_bank[1].u_hop_power.port_addr :
      u_clutter.g_bank[0].u_hop_power.port_addr;
  wire bank_hit = bank_addr == HP_AW'(watch_bin);
  wire power_read = bank_en && !bank_we && bank_hit;
  wire power_write = bank_en && bank_we && bank_hit;

  reg power_pending_reg;
  reg power_fresh_reg;
  reg [4:0] power_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      power_pending_reg <= 1'b0;
      power_fresh_reg   <= 1'b0;
      power_age_reg     <= 5'd0;
    end else if (power_taken) begin
      power_pending_reg <= 1'b1;
      power_fresh_reg   <= power_fresh;
      power_age_reg     <= 5'd0;
    end else begin
      if (power_write) power_pending_reg <= 1'b0;
      if (power_age_reg != 5'h1f) power_age_reg <= power_age_reg + 1'b1;
    end
  end

  // The old sum is read a fixed time after lane b unless the chirp starts its
  // hop, and the new sum is written once, before the bin comes back
  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      if (power_read)
        a_power_read_in_turn :
        assert (power_pending_reg && !power_fresh_reg && power_age_reg == POWER_READ_AGE);
      if (power_write) a_power_write_owed : assert (power_pending_reg);
      if (power_taken) a_power_not_lost : assert (!power_pending_reg || power_write);
      if (power_pending_reg) a_power_in_time : assert (power_age_reg <= POWER_WRITE_AGE_MAX);
    end
  end

  // A held write goes out in the next cycle: no read of its store and no new
  // write of that store come while the holding register is full
  wire [2:0] hold_valid = {
    u_clutter.g_bank[1].u_hop_power.hold_valid_reg,
    u_clutter.g_bank[0].u_hop_power.hold_valid_reg,
    u_clutter.u_background.hold_valid_reg
  };
  wire [2:0] store_rd_en = {
    u_clutter.g_bank[1].u_hop_power.rd_en,
    u_clutter.g_bank[0].u_hop_power.rd_en,
    u_clutter.u_background.rd_en
  };
  wire [2:0] store_wr_en = {
    u_clutter.g_bank[1].u_hop_power.wr_en,
    u_clutter.g_bank[0].u_hop_power.wr_en,
    u_clutter.u_background.wr_en
  };

  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      a_hold_drains : assert ((hold_valid & (store_rd_en | store_wr_en)) == 3'b000);
    end
  end

endmodule
