// Bracken-RSP column engine checker

`include "brk_widths.vh"

module brk_stft_checker #(
    parameter NUM_SLOTS = 8
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      bf_hop_valid,
    input logic        [                        1:0] state,
    input logic                                      ring_rd_en,
    input logic        [`BRK_RING_AW(NUM_SLOTS)-1:0] ring_rd_addr,
    input logic                                      read_done,
    input logic                                      desc_push,
    input logic                                      desc_pop,
    input logic        [                        2:0] desc_count,
    input logic                                      product_valid,
    input logic        [         `BRK_STFT_LOG2-1:0] product_sample,
    input logic                                      delay_valid,
    input logic        [         `BRK_STFT_LOG2-1:0] delay_index,
    input logic                                      exponent_found,
    input logic                                      hold_first,
    input logic                                      scaled_valid,
    input logic signed [                       15:0] scaled_re,
    input logic signed [                       15:0] scaled_im,
    input logic                                      fft_valid,
    input logic                                      fft_first,
    input logic                                      shift_load,
    input logic        [                        1:0] energy_top,
    input logic                                      power_check,
    input logic        [                       46:0] power_wide,
    input logic        [                        3:0] power_shift,
    input logic                                      column_open,
    input logic                                      bin_valid,
    input logic        [                        1:0] write_bank,
    input logic        [                        6:0] bin_index,
    input logic        [                        1:0] banks_used,
    input logic                                      col_done_valid,
    input logic        [                        1:0] col_info_bank,
    input logic                                      col_rd_en,
    input logic        [                        1:0] col_rd_bank,
    input logic        [         `BRK_STFT_LOG2-1:0] col_rd_addr,
    input logic                                      col_release
);

  // Sample the reset for the disable conditions. They read rst_n after the
  // clock edge, so without this an attempt that starts in a one-cycle reset
  // would run on.
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam SLOT_W = $clog2(NUM_SLOTS);

  // Track the banks that hold finished columns
  logic [1:0] ready_count;
  logic [1:0] oldest_bank;
  logic [7:0] ring_run;
  logic [6:0] ring_first;
  logic [SLOT_W-1:0] ring_slot;
  logic [7:0] fft_count;
  logic [1:0] next_bank;
  logic shift_pending;
  logic exponent_pending;
  logic [127:0] delay_held;

  assign next_bank = (oldest_bank == 2'd2) ? 2'd0 : oldest_bank + 2'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_count <= '0;
      oldest_bank <= '0;
      ring_run    <= '0;
      fft_count   <= '0;
      shift_pending <= 1'b0;
      exponent_pending <= 1'b0;
      delay_held <= '0;
    end else begin
      if (exponent_found) exponent_pending <= !hold_first;
      else if (hold_first) exponent_pending <= 1'b0;
      if (product_valid) delay_held[product_sample] <= 1'b1;
      if (delay_valid) delay_held[delay_index] <= 1'b0;
      if (shift_load) shift_pending <= 1'b1;
      else if (fft_valid && fft_first) shift_pending <= 1'b0;
      ready_count <= ready_count + col_done_valid - col_release;
      if (col_release) oldest_bank <= next_bank;
      if (ring_rd_en) begin
        if (ring_run == 8'd0) begin
          ring_first <= ring_rd_addr[6:0];
          ring_slot  <= ring_rd_addr[SLOT_W+6:7];
        end
        ring_run <= (ring_run == 8'd127) ? 8'd0 : ring_run + 8'd1;
      end
      if (fft_valid) fft_count <= (fft_count == 8'd127) ? 8'd0 : fft_count + 8'd1;
    end
  end

  // A hop arrives only when the previous hop's rings are read
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) bf_hop_valid |-> state == 2'd0)
  else $error("brk_stft: hop hand-off while the rings are being read");

  // Each column reads exactly 128 ring samples of one slot, oldest first
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      ring_rd_en && ring_run != 8'd0 |->
      ring_rd_addr[SLOT_W+6:7] == ring_slot && ring_rd_addr[6:0] == ring_first + ring_run[6:0])
  else $error("brk_stft: ring reads of a column are not 128 consecutive samples of one slot");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      ring_rd_en && ring_run != 8'd127 |=> ring_rd_en)
  else $error("brk_stft: ring reads of a column stop before 128 samples");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      read_done |-> !ring_rd_en && ring_run == 8'd0)
  else $error("brk_stft: read_done with a column partly read");

  // Descriptor queue
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) desc_push && !desc_pop |-> desc_count < 3'd4)
  else $error("brk_stft: descriptor queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset) desc_pop |-> desc_count != 3'd0)
  else $error("brk_stft: column ends without a descriptor");

  // Each column exponent is found by the time its first delayed sample is scaled
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) exponent_found |-> !exponent_pending)
  else $error("brk_stft: column exponent found before the previous one was taken");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      hold_first |-> exponent_pending || exponent_found)
  else $error("brk_stft: column scaled before its exponent is found");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      exponent_found |-> desc_count != 3'd0 && !desc_push)
  else $error("brk_stft: column exponent found with no descriptor to take it");

  // The delay RAM reads every product once, before it is written again
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      product_valid |-> !delay_held[product_sample])
  else $error("brk_stft: window product overwritten before it was read");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset) delay_valid |-> delay_held[delay_index])
  else $error("brk_stft: window product read before it was written");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      product_valid && delay_valid |-> product_sample != delay_index)
  else $error("brk_stft: delay RAM read and write of one address in one cycle");

  // Transform input parts lie within 2^14
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      scaled_valid |-> scaled_re >= -16'sd16384 && scaled_re <= 16'sd16384 &&
      scaled_im >= -16'sd16384 && scaled_im <= 16'sd16384)
  else $error("brk_stft: transform input beyond 2^14");

  // Transform frames are whole
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fft_valid |-> fft_first == (fft_count == 8'd0))
  else $error("brk_stft: transform output frame boundary out of step");

  // Each column's shift is found before its first transform output
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) shift_load |-> !shift_pending)
  else $error("brk_stft: column shift found before the previous one was taken");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset) fft_valid && fft_first |-> shift_pending)
  else $error("brk_stft: transform output starts before its column shift is found");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset) shift_load |-> energy_top == 2'd0)
  else $error("brk_stft: input energy reaches 2^38");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      power_check |-> (power_wide >> power_shift) < 47'h1_0000_0000)
  else $error("brk_stft: column bin reaches 2^32");

  // A bank is never written before it is released
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) column_open |-> banks_used < 2'd3 || col_release)
  else $error("brk_stft: column written into a bank that is not released");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset) col_release |-> ready_count != 2'd0)
  else $error("brk_stft: release without a finished column");

  // Reads go to the oldest finished bank and never meet a write
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      col_rd_en && !col_release |-> ready_count != 2'd0 && col_rd_bank == oldest_bank)
  else $error("brk_stft: column read outside the oldest finished bank");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      col_rd_en && col_release |-> ready_count > 2'd1 && col_rd_bank == next_bank)
  else $error("brk_stft: column read beside a release outside the next finished bank");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      col_rd_en && bin_valid |-> {col_rd_bank, col_rd_addr} != {write_bank, bin_index})
  else $error("brk_stft: column read and write of one address in one cycle");

  // No bin goes to a bank that holds a finished column, or that is read
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      bin_valid |->
      !(ready_count > 2'd0 && !col_release && write_bank == oldest_bank) &&
      !(ready_count > 2'd1 && write_bank == next_bank) &&
      !(ready_count > 2'd2 && write_bank == ((next_bank == 2'd2) ? 2'd0 : next_bank + 2'd1)))
  else $error("brk_stft: bin written into bank %0d that holds a finished column", write_bank);

  assert property (@(posedge clk) disable iff (!rst_n || in_reset) col_rd_en && bin_valid |-> col_rd_bank != write_bank)
  else $error("brk_stft: one bank read and written in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n || in_reset) col_done_valid |-> col_info_bank != 2'd3)
  else $error("brk_stft: column in bank 3");

endmodule

bind brk_stft brk_stft_checker #(
    .NUM_SLOTS(NUM_SLOTS)
) u_stft_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .bf_hop_valid  (bf_hop_valid),
    .state         (state_reg),
    .ring_rd_en    (ring_rd_en),
    .ring_rd_addr  (ring_rd_addr),
    .read_done     (read_done),
    .desc_push     (desc_push),
    .desc_pop      (desc_pop),
    .desc_count    (desc_count_reg),
    .product_valid (product_valid),
    .product_sample(product_sample_reg[2]),
    .delay_valid   (delay_valid),
    .delay_index   (delay_index),
    .exponent_found(exponent_found),
    .hold_first    (hold_first),
    .scaled_valid  (scale_valid_reg[2]),
    .scaled_re     (scaled_re),
    .scaled_im     (scaled_im),
    .fft_valid     (fft_valid),
    .fft_first     (fft_first),
    .shift_load    (u_energy.energy_last_reg[4]),
    .energy_top    (u_energy.energy_top_reg[23:22]),
    .power_check   (power_valid_reg[3]),
    .power_wide    (u_power.wide),
    .power_shift   (u_power.shift_4_reg),
    .column_open   (column_open),
    .bin_valid     (bin_valid),
    .write_bank    (write_bank_reg),
    .bin_index     (bin_index),
    .banks_used    (banks_used_reg),
    .col_done_valid(col_done_valid),
    .col_info_bank (col_info[83:82]),
    .col_rd_en     (col_rd_en),
    .col_rd_bank   (col_rd_bank),
    .col_rd_addr   (col_rd_addr),
    .col_release   (col_release)
);
