// Column engine bank ownership formal harness

`include "brk_widths.vh"

module stft_formal #(
    parameter NUM_TX           = 1,
    parameter SAMPLES_PER_RAMP = 256,
    parameter NUM_SLOTS        = 2
) (
    input wire                                       clk,
    input wire                                       rst_n,
    input wire                                       hop_evt_valid,
    input wire                                       hop_evt_start,
    input wire [      `BRK_HOP_CFG_W(NUM_SLOTS)-1:0] hop_evt_cfg,
    input wire                                       bf_hop_valid,
    input wire [                     `BRK_HOP_W-1:0] bf_hop_hop,
    input wire [                                3:0] bf_hop_clip,
    input wire [`BRK_SLOT_INFO_BUS_W(NUM_SLOTS)-1:0] bf_slot_info,
    input wire [               `BRK_RING_DATA_W-1:0] ring_rd_data,
    input wire                                       col_rd_en,
    input wire [                                1:0] col_rd_bank,
    input wire [                 `BRK_STFT_LOG2-1:0] col_rd_addr,
    input wire                                       col_release
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  // A column is released at the latest in the 256th cycle after its col_done
  localparam [8:0] RELEASE_AGE = 9'd255;
  localparam [8:0] COLUMN_CYCLES = 9'd128;

  wire                  col_done_valid;
  wire [COL_INFO_W-1:0] col_info;

  brk_stft #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_stft (
      .clk           (clk),
      .rst_n         (rst_n),
      .hop_evt_valid (hop_evt_valid),
      .hop_evt_start (hop_evt_start),
      .hop_evt_cfg   (hop_evt_cfg),
      .bf_hop_valid  (bf_hop_valid),
      .bf_hop_hop    (bf_hop_hop),
      .bf_hop_clip   (bf_hop_clip),
      .bf_slot_info  (bf_slot_info),
      .ring_rd_en    (),
      .ring_rd_addr  (),
      .ring_rd_data  (ring_rd_data),
      .read_done     (),
      .col_bin_valid (),
      .col_bin_data  (),
      .col_bin_index (),
      .col_done_valid(col_done_valid),
      .col_info      (col_info),
      .col_rd_en     (col_rd_en),
      .col_rd_bank   (col_rd_bank),
      .col_rd_addr   (col_rd_addr),
      .col_rd_data   (),
      .col_release   (col_release),
      .busy          ()
  );

  // Start in reset
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // Control signals of the column writes, cut free in the sby script
  wire       bin_valid = u_stft.bin_valid;
  wire       column_open = u_stft.column_open;
  wire [6:0] bin_count = u_stft.bin_count_reg;
  wire [1:0] write_bank = u_stft.write_bank_reg;
  wire [1:0] banks_used = u_stft.banks_used_reg;
  wire       done_pending = u_stft.col_done_reg;
  wire [1:0] done_bank = col_info[CI_BANK_LSB+:2];

  // Bins arrive in frames of 128 that open with their first bin, as the
  // transform delivers them, with any gaps
  reg  [6:0] frame_pos_reg;

  always @(posedge clk) begin
    if (!rst_n) frame_pos_reg <= 7'd0;
    else if (bin_valid) frame_pos_reg <= frame_pos_reg + 1'b1;
  end

  always @(*) begin
    if (!init_reg && rst_n) assume (column_open == (bin_valid && frame_pos_reg == 7'd0));
  end

  reg last_bin_reg;

  always @(posedge clk) begin
    if (!rst_n) last_bin_reg <= 1'b0;
    else last_bin_reg <= bin_valid && frame_pos_reg == 7'd127;
  end

  // Finished columns not yet released, oldest first, with their age since col_done
  reg  [1:0] held_count_reg;
  reg  [1:0] held_bank_reg [0:2];
  reg  [8:0] held_age_reg  [0:2];
  reg  [1:0] push_slot;

  always @(*) begin
    push_slot = held_count_reg - {1'b0, col_release};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_count_reg <= 2'd0;
    end else begin
      held_count_reg <= held_count_reg + {1'b0, col_done_valid} - {1'b0, col_release};
      if (col_release) begin
        held_bank_reg[0] <= held_bank_reg[1];
        held_bank_reg[1] <= held_bank_reg[2];
        held_age_reg[0]  <= held_age_reg[1] + 1'b1;
        held_age_reg[1]  <= held_age_reg[2] + 1'b1;
      end else begin
        held_age_reg[0] <= held_age_reg[0] + 1'b1;
        held_age_reg[1] <= held_age_reg[1] + 1'b1;
      end
      held_age_reg[2] <= held_age_reg[2] + 1'b1;
      if (col_done_valid) begin
        held_bank_reg[push_slot] <= done_bank;
        held_age_reg[push_slot]  <= 9'd0;
      end
    end
  end

  // Reader contract: release only a finished column, the oldest first, at the
  // latest at RELEASE_AGE, and read only the oldest finished bank or, in the
  // cycle of a release, the next one
  always @(*) begin
    if (!init_reg && rst_n) begin
      if (col_release) assume (held_count_reg != 2'd0);
      if (held_count_reg != 2'd0 && held_age_reg[0] == RELEASE_AGE) assume (col_release);
      if (col_rd_en)
        assume ((!col_release && held_count_reg != 2'd0 && col_rd_bank == held_bank_reg[0]) ||
                (col_release && held_count_reg > 2'd1 && col_rd_bank == held_bank_reg[1]));
    end
  end

  function [1:0] previous_bank;
    input [1:0] bank;
    begin
      previous_bank = (bank == 2'd0) ? 2'd2 : bank - 2'd1;
    end
  endfunction

  wire       writing = (bin_count != 7'd0);
  wire [1:0] newest_bank = done_pending ? previous_bank(previous_bank(write_bank)) : previous_bank(write_bank);
  wire [8:0] newest_age = held_age_reg[held_count_reg-2'd1];

  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      // Bank accounting, and col_done in the cycle after a column's last bin
      a_frame : assert (frame_pos_reg == bin_count);
      a_done_after_last : assert (col_done_valid == last_bin_reg);
      a_write_bank : assert (write_bank <= 2'd2);
      a_used : assert ({1'b0, banks_used} == {1'b0, held_count_reg} + writing + done_pending);
      if (done_pending) a_done_bank : assert (done_bank == previous_bank(write_bank));
      if (held_count_reg != 2'd0) begin
        a_newest_bank : assert (held_bank_reg[held_count_reg-2'd1] == newest_bank);
        a_oldest_age : assert (held_age_reg[0] <= RELEASE_AGE);
        if (done_pending) a_pending_age : assert (newest_age >= COLUMN_CYCLES - 1'b1);
        if (!done_pending && writing) a_writing_age : assert (newest_age >= {2'b00, bin_count} - 1'b1);
      end
      if (held_count_reg > 2'd1) begin
        a_order_bank : assert (held_bank_reg[0] == previous_bank(held_bank_reg[1]));
        a_order_age : assert ({1'b0, held_age_reg[0]} >= {1'b0, held_age_reg[1]} + {1'b0, COLUMN_CYCLES});
      end
      if (held_count_reg > 2'd2) begin
        a_order_bank2 : assert (held_bank_reg[1] == previous_bank(held_bank_reg[2]));
        a_order_age2 : assert ({1'b0, held_age_reg[1]} >= {1'b0, held_age_reg[2]} + {1'b0, COLUMN_CYCLES});
      end

      // A column opens only with a bank to spare, and no bin is written into
      // a bank that holds a finished column or is read in the same cycle
      if (column_open) a_open_room : assert (banks_used < 2'd3 || col_release);
      if (bin_valid) begin
        if (held_count_reg > 2'd0 && !col_release) a_write_owned0 : assert (held_bank_reg[0] != write_bank);
        if (held_count_reg > 2'd1) a_write_owned1 : assert (held_bank_reg[1] != write_bank);
        if (held_count_reg > 2'd2) a_write_owned2 : assert (held_bank_reg[2] != write_bank);
        if (done_pending) a_write_pending : assert (done_bank != write_bank);
        if (col_rd_en) a_read_apart : assert (col_rd_bank != write_bank);
      end
    end
  end

endmodule
