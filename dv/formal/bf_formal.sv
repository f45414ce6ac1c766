// Beamformer ring formal harness

module bf_formal #(
    parameter NUM_TX           = 1,
    parameter SAMPLES_PER_RAMP = 256,
    parameter NUM_SLOTS        = 2
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         run_start,
    input wire                         chirp_done_valid,
    input wire [                 51:0] chirp_done_desc,
    input wire [                 47:0] cv_rd_data,
    input wire                         swap_ack,
    input wire [     26*NUM_SLOTS-1:0] track_table,
    input wire                         stft_read_done,
    input wire                         cen_valid,
    input wire [                  3:0] cen_slot,
    input wire [                  7:0] cen_gen,
    input wire [                  7:0] cen_value,
    input wire                         cen_done,
    input wire                         ring_rd_en,
    input wire [$clog2(NUM_SLOTS)+6:0] ring_rd_addr
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  wire               sample_valid;
  wire               ring_wr;
  wire [RING_AW-1:0] ring_addr;

  brk_bf #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_bf (
      .clk             (clk),
      .rst_n           (rst_n),
      .run_start       (run_start),
      .chirp_done_valid(chirp_done_valid),
      .chirp_done_desc (chirp_done_desc),
      .cv_rd_en        (),
      .cv_rd_addr      (),
      .cv_rd_data      (cv_rd_data),
      .swap_req        (),
      .swap_ack        (swap_ack),
      .track_table     (track_table),
      .stft_read_done  (stft_read_done),
      .cen_valid       (cen_valid),
      .cen_slot        (cen_slot),
      .cen_gen         (cen_gen),
      .cen_value       (cen_value),
      .cen_done        (cen_done),
      .sample_valid    (sample_valid),
      .sample_last     (),
      .sample_gap      (),
      .ring_rd_en      (ring_rd_en),
      .ring_rd_addr    (ring_rd_addr),
      .ring_rd_data    (),
      .hop_valid       (),
      .hop_hop         (),
      .hop_clip        (),
      .slot_info       (),
      .busy            ()
  );

  assign ring_wr   = u_bf.ring_wr_en_reg;
  assign ring_addr = u_bf.ring_wr_addr_reg;

  // Start in reset
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // Start a run only while the beamformer is idle, as the register file does
  always @(*) if (!init_reg && run_start) assume (rst_n && !u_bf.busy);

  // Give no input in a start cycle or the next, as the idle pipeline ensures
  reg start_prev_reg = 1'b0;
  always @(posedge clk) start_prev_reg <= run_start;
  always @(*)
    if (!init_reg && (run_start || start_prev_reg))
      assume (!chirp_done_valid && !stft_read_done && !cen_valid && !cen_done && !swap_ack);

  // Push no sample into a full queue, as the ingest timeline's sample limit ensures
  always @(*)
    if (!init_reg && rst_n && !run_start && u_bf.sample_push)
      assume (!u_bf.u_queue.count_reg[3]);

  // Count the ring writes of the running sample
  reg            active_reg;
  reg [SLOT_W:0] written_reg;
  reg [     2:0] hop_reg;
  reg [     3:0] sample_reg;
  reg            done_reg;

  always @(posedge clk) begin
    if (!rst_n || run_start) begin
      active_reg  <= 1'b0;
      written_reg <= {(SLOT_W + 1) {1'b0}};
      done_reg    <= 1'b0;
    end else begin
      if (sample_valid) begin
        active_reg <= 1'b0;
        done_reg   <= 1'b1;
      end
      if (u_bf.sample_start) begin
        active_reg  <= 1'b1;
        written_reg <= {(SLOT_W + 1) {1'b0}};
        hop_reg     <= u_bf.queue_head[2:0];
        sample_reg  <= u_bf.queue_head[HOP_W+:4];
      end else if (ring_wr) begin
        written_reg <= written_reg + 1'b1;
      end
    end
  end

  // Check one write per slot, in slot order, at the sample's ring index
  always @(posedge clk) begin
    if (!init_reg && rst_n && !run_start) begin
      if (ring_wr) begin
        a_write_in_sample : assert (active_reg);
        a_write_once : assert (written_reg < NUM_SLOTS);
        a_write_index : assert (ring_addr == {written_reg[SLOT_W-1:0], hop_reg, sample_reg[3:0]});
      end
      if (sample_valid) a_sample_whole : assert (active_reg && written_reg == NUM_SLOTS);
    end
  end

  // Check the registered ready flag against the queue and the state
  always @(posedge clk) begin
    if (!init_reg) begin
      a_start_exact : assert (u_bf.sample_start == (!u_bf.queue_empty &&
          ((u_bf.state_reg == 2'd0 && !u_bf.need_swap_reg) ||
           (u_bf.state_reg == 2'd1 && u_bf.swap_req_reg && swap_ack))));
    end
  end

  // Reach the end of a sample
  always @(posedge clk) if (!init_reg && rst_n) c_sample_done : cover (done_reg);

endmodule
