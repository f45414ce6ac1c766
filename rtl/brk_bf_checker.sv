// Bracken-RSP beamformer checker

`include "brk_widths.vh"

module brk_bf_checker #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    run_start,
    input logic                                    chirp_done_valid,
    input logic                                    busy,
    input logic                                    swap_req,
    input logic                                    swap_ack,
    input logic                                    stft_read_done,
    input logic                                    cen_done,
    input logic                                    cen_valid,
    input logic                                    sample_valid,
    input logic                                    sample_last,
    input logic                                    hop_valid,
    input logic                                    cv_rd_en,
    input logic                                    obs_ring_valid,
    input logic [     `BRK_RING_AW(NUM_SLOTS)-1:0] obs_ring_addr,
    input logic [            `BRK_RING_DATA_W-1:0] obs_ring_data,
    input logic                                    ring_rd_en,
    input logic [     `BRK_RING_AW(NUM_SLOTS)-1:0] ring_rd_addr,
    input logic                                    sample_start,
    input logic                                    sample_ready,
    input logic                                    ready_now,
    input logic                                    swapping,
    input logic                                    sample_running,
    input logic                                    cur_gap,
    input logic                                    queue_push,
    input logic                                    queue_full,
    input logic                                    queue_pop,
    input logic                                    queue_empty,
    input logic [`BRK_SLOT_FILLS_W(NUM_SLOTS)-1:0] slot_fill
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  // Sample the reset for the disable conditions. They read rst_n after the
  // clock edge, so without this an attempt that starts in a one-cycle reset
  // would run on.
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam SAMPLE_CYCLES = NUM_SLOTS * BF_SLOT_CYCLES + 23;

  // Track the protocol and the rings
  logic              read_seen;
  logic              cen_seen;
  logic              hop_seen;
  logic [  SLOT_W:0] write_count;
  logic [       6:0] sample_index;
  logic              index_known;
  logic [       6:0] last_index;
  logic              last_known;

  wire  [SLOT_W-1:0] write_slot = obs_ring_addr[RING_AW-1:7];
  wire  [       6:0] write_index = obs_ring_addr[6:0];

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      read_seen <= 1'b0;
      cen_seen  <= 1'b0;
      hop_seen  <= 1'b0;
    end else begin
      if (hop_valid) begin
        read_seen <= 1'b0;
        cen_seen  <= 1'b0;
        hop_seen  <= 1'b1;
      end else begin
        if (stft_read_done) read_seen <= 1'b1;
        if (cen_done) cen_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      write_count  <= '0;
      index_known  <= 1'b0;
      last_known   <= 1'b0;
      sample_index <= '0;
      last_index   <= '0;
    end else begin
      if (sample_valid) begin
        write_count <= '0;
        last_index  <= sample_index;
        last_known  <= 1'b1;
        index_known <= 1'b0;
      end else if (obs_ring_valid) begin
        write_count  <= write_count + 1'b1;
        sample_index <= write_index;
        index_known  <= 1'b1;
      end
    end
  end

  // Run start while idle and quiet, which the registered start relies on
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) run_start |-> !busy)
  else $error("run_start while the beamformer is busy");

  a_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
    run_start |-> !chirp_done_valid && !stft_read_done && !cen_valid && !cen_done && !swap_ack
        ##1 !chirp_done_valid && !stft_read_done && !cen_valid && !cen_done && !swap_ack)
  else $error("beamformer input in the cycle of a run start or the next");

  // Registered ready flag against the queue and state it stands for
  a_sample_ready :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) sample_ready == ready_now)
  else $error("sample_ready differs from a queued sample in ST_IDLE with no swap owed");

  a_swap_queued :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
    swap_req |-> swapping && !queue_empty)
  else $error("swap_req outside ST_SWAP or with the queue empty");

  // Swap handshake
  a_swap_held :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start) swap_req && !swap_ack |=> swap_req)
  else $error("swap_req dropped before swap_ack");

  a_swap_release :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start) swap_req && swap_ack |=> !swap_req)
  else $error("swap_req still high after swap_ack");

  a_swap_after_hop :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start) $rose(
      swap_req
  ) |-> hop_seen && read_seen && cen_seen)
  else $error("swap requested before the previous hop's column read and centroids");

  a_no_sample_in_swap :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) swap_req |-> !sample_running)
  else $error("swap requested while a sample is in progress");

  // Sample queue
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start) queue_push |-> !queue_full)
  else $error("slow-time sample pushed into a full queue");

  a_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) queue_pop |-> !queue_empty)
  else $error("slow-time sample queue popped while empty");

  // Fixed sample time
  a_sample_time :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start)
    sample_start |=> !sample_valid [* SAMPLE_CYCLES - 1] ##1 sample_valid)
  else $error("sample time is not %0d cycles", SAMPLE_CYCLES);

  a_hop_with_last_sample :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) hop_valid |-> sample_valid && sample_last)
  else $error("hop_valid without the hop's last sample");

  // Ring invariant: every slot once per sample, in slot order, consecutive sample numbers
  a_ring_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start)
    obs_ring_valid |-> write_count < NUM_SLOTS && write_slot == write_count[SLOT_W-1:0])
  else $error("ring write out of slot order");

  a_ring_one_index :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start)
    obs_ring_valid && index_known |-> write_index == sample_index)
  else $error("ring writes of one sample at different ring indices");

  a_ring_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start)
    obs_ring_valid && !index_known |-> write_index == (last_known ? last_index + 7'd1 : 7'd0))
  else $error("ring index does not follow the previous sample");

  a_ring_all_slots :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start)
    sample_valid |-> write_count == NUM_SLOTS)
  else $error("sample reported with %0d of %0d ring writes", write_count, NUM_SLOTS);

  a_ring_port_collision :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
    !(obs_ring_valid && ring_rd_en && obs_ring_addr == ring_rd_addr))
  else $error("ring read and write of one address in one cycle");

  // Channel vectors are never read for a gap sample
  a_gap_no_read :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) cv_rd_en |-> !cur_gap)
  else $error("channel vectors read for a gap sample");

  // Centroids arrive between samples
  a_cen_between_samples :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) cen_valid |-> !sample_running)
  else $error("centroid received while a sample is in progress");

  // Fill counts saturate at 128
  genvar slot;
  generate
    for (slot = 0; slot < NUM_SLOTS; slot++) begin : g_fill
      a_fill_limit :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset) slot_fill[8*slot+:8] <= 8'd128)
      else $error("fill count of slot %0d above 128", slot);
    end
  endgenerate

endmodule

bind brk_bf brk_bf_checker #(
    .NUM_TX          (NUM_TX),
    .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
    .NUM_SLOTS       (NUM_SLOTS)
) u_bf_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .run_start       (run_start),
    .chirp_done_valid(chirp_done_valid),
    .busy            (busy),
    .swap_req        (swap_req),
    .swap_ack        (swap_ack),
    .stft_read_done  (stft_read_done),
    .cen_done        (cen_done),
    .cen_valid       (cen_valid),
    .sample_valid    (sample_valid),
    .sample_last     (sample_last),
    .hop_valid       (hop_valid),
    .cv_rd_en        (cv_rd_en),
    .obs_ring_valid  (ring_wr_en_reg),
    .obs_ring_addr   (ring_wr_addr_reg),
    .obs_ring_data   (ring_wr_data_reg),
    .ring_rd_en      (ring_rd_en),
    .ring_rd_addr    (ring_rd_addr),
    .sample_start    (sample_start),
    .sample_ready    (sample_ready_reg),
    .ready_now       (~queue_empty & (state_reg == ST_IDLE) & ~need_swap_reg),
    .swapping        (state_reg == ST_SWAP),
    .sample_running  (sample_running),
    .cur_gap         (cur_gap_reg),
    .queue_push      (sample_push),
    .queue_full      (u_queue.count_reg == QUEUE_DEPTH),
    .queue_pop       (queue_pop),
    .queue_empty     (queue_empty),
    .slot_fill       (slot_fill)
);
