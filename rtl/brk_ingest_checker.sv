// Bracken-RSP ingest checker

`include "brk_widths.vh"

module brk_ingest_checker #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   run,
    input wire                   run_start,
    input wire                   rd_valid,
    input wire                   rd_first,
    input wire                   rd_frame,
    input wire                   rd_last,
    input wire                   desc_valid,
    input wire [`BRK_DESC_W-1:0] desc_data,
    input wire                   hop_evt_valid,
    input wire                   hop_evt_start,
    input wire                   hop_end_valid,
    input wire                   hop_end_complete,
    input wire [`BRK_HOP_CFG_W(NUM_SLOTS)-1:0] hop_end_cfg,
    input wire                   track_end,
    input wire                   cfg_load,
    input wire [            4:0] queue_count,
    input wire [            3:0] desc_held,
    input wire [            3:0] rec_valid,
    input wire                   acq_write,
    input wire                   acq_write_bank,
    input wire                   acq_active,
    input wire                   acq_bank,
    input wire                   ram_rd_en,
    input wire                   ram_rd_bank,
    input wire [            1:0] bank_busy,
    input wire                   bf_sample_start,
    input wire [            3:0] samples_waiting,
    input wire                   hold,
    input wire                   window_open,
    input wire                   reanchor,
    input wire                   age_saturated,
    input wire [            5:0] queue_level,
    input wire                   window_close,
    input wire                   wrong_tx,
    input wire                   win_open,
    input wire [            4:0] ramp_w,
    input wire                   hop_w_nonzero,
    input wire                   hop_w_odd,
    input wire [            2:0] outcome_accept,
    input wire [            1:0] outcome_gap,
    input wire                   load_parity,
    input wire [            3:0] reanchor_length
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  // Sample the reset for the disable conditions. They read rst_n after the
  // clock edge, so without this an attempt that starts in a one-cycle reset
  // would run on.
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam QUEUE_DEPTH = 16;
  localparam BF_QUEUE_DEPTH = 8;

  // Count read-out points from the first point of frame 0
  logic [LOG2_N:0] point_count;

  always_ff @(posedge clk) begin
    if (!rst_n) point_count <= '0;
    else if (rd_valid) point_count <= point_count + 1'b1;
  end

  a_readout_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) (point_count != 0) |-> rd_valid)
  else $error("read-out broke off at point %0d", point_count);

  a_readout_first :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      rd_valid |-> (rd_first == (point_count[LOG2_N-1:0] == 0)))
  else $error("rd_first wrong at point %0d", point_count);

  a_readout_frame :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) rd_valid |-> (rd_frame == point_count[LOG2_N]))
  else $error("rd_frame wrong at point %0d", point_count);

  a_readout_last :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      rd_valid |-> (rd_last == (point_count == 2 * SAMPLES_PER_RAMP - 1)))
  else $error("rd_last wrong at point %0d", point_count);

  // Expect descriptors in slot order, one for every slot from slot 0 of the run
  logic [31:0] expect_hop;
  logic [ 4:0] expect_ramp;
  logic [ 4:0] desc_ramp;

  assign desc_ramp = (NUM_TX == 2) ? {desc_data[DESC_SAMPLE_LSB+:4], desc_data[DESC_TX]} :
      {1'b0, desc_data[DESC_SAMPLE_LSB+:4]};

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      expect_hop  <= '0;
      expect_ramp <= '0;
    end else if (desc_valid) begin
      if (expect_ramp == RAMPS_PER_HOP - 1) begin
        expect_ramp <= '0;
        expect_hop  <= expect_hop + 1;
      end else begin
        expect_ramp <= expect_ramp + 1'b1;
      end
    end
  end

  a_desc_order :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      desc_valid |-> (desc_data[DESC_HOP_LSB+:32] == expect_hop) && (desc_ramp == expect_ramp))
  else
    $error(
        "descriptor for hop %0d ramp %0d, expected hop %0d ramp %0d",
        desc_data[DESC_HOP_LSB+:32],
        desc_ramp,
        expect_hop,
        expect_ramp
    );

  a_desc_first_last :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      desc_valid |-> (desc_data[DESC_FIRST] == (expect_ramp == 0)) &&
      (desc_data[DESC_LAST] == (expect_ramp == RAMPS_PER_HOP - 1)))
  else $error("descriptor first or last flag wrong");

  a_desc_cause :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      desc_valid |-> (desc_data[DESC_GAP] == (desc_data[DESC_CAUSE_LSB+:3] != GAP_NONE)))
  else $error("descriptor gap flag and cause disagree");

  // Every resolved slot waits in the queue until its descriptor leaves
  logic [31:0] written_total;
  logic [31:0] issued_total;
  logic        steady;

  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      written_total <= '0;
      issued_total  <= '0;
      steady        <= 1'b0;
    end else begin
      written_total <= written_total + rec_valid[0] + rec_valid[1] + rec_valid[2] + rec_valid[3];
      issued_total  <= issued_total + desc_valid;
      steady        <= 1'b1;
    end
  end

  a_one_desc_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start)
      steady |-> (queue_count == written_total - issued_total - desc_valid))
  else
    $error(
        "queue holds %0d slots, %0d resolved and %0d issued",
        queue_count,
        written_total,
        issued_total + desc_valid
    );

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) queue_count <= QUEUE_DEPTH)
  else $error("descriptor queue overflow, %0d entries", queue_count);

  // A slot waits for room in the clutter filter
  c_desc_room_wait :
  cover property (@(posedge clk) disable iff (!rst_n || in_reset)
      queue_count != 5'd0 && desc_held == `BRK_CLUT_DESC_DEPTH);

  // Chirp banks
  a_bank_one_access :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      !(acq_write && ram_rd_en && (acq_write_bank == ram_rd_bank)))
  else $error("bank %0d read and written in one cycle", ram_rd_bank);

  a_acq_bank_busy :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) acq_active |-> bank_busy[acq_bank])
  else $error("acquisition into a bank that is not marked busy");

  a_read_bank_busy :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) ram_rd_en |-> bank_busy[ram_rd_bank])
  else $error("read-out from a bank that is not marked busy");

  // Hop events and loads
  a_start_stopped :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) run_start |-> !run)
  else $error("run_start while the run is on");

  a_load_running :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) cfg_load |-> run && !run_start)
  else $error("cfg_load outside a run");

  a_start_event :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      (hop_evt_valid && hop_evt_start) == $past(
      run_start
  ))
  else $error("start event not in the cycle after run_start");

  // The start clears of the queue and the sample count land one cycle late
  a_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      $past(run_start) |-> queue_count == 5'd0 && rec_valid == 4'b0000 && !bf_sample_start)
  else $error("slot, descriptor or beamformer start in the cycle after run_start");

  a_no_end_at_start :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !(run_start && hop_end_valid))
  else $error("registered hop end in the cycle of run_start");

  a_track_end :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      track_end == (hop_end_valid && hop_end_complete && hop_end_cfg[HC_TRACK_EN]))
  else $error("tracked hop-end flag differs from the registered hop end");

  // Samples waiting for the beamformer
  a_bf_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) samples_waiting <= BF_QUEUE_DEPTH)
  else $error("%0d slow-time samples wait for the beamformer", samples_waiting);

  a_bf_start_counted :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      bf_sample_start |-> samples_waiting != 4'd0)
  else $error("beamformer started a sample that the timeline never resolved");

  a_hold_windows :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) hold |-> !window_open && !reanchor)
  else $error("window opened or timeline re-anchored while held");

  // The registered hold and loads against their decode in the cycle itself
  a_hold_decode :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      hold == (queue_level >= 6'd8 || samples_waiting >= 4'd5))
  else
    $error(
        "hold %0b with %0d slots and %0d samples waiting",
        $sampled(hold),
        $sampled(queue_level),
        $sampled(samples_waiting)
    );

  logic first_w;
  logic window_load;
  logic late_load_w;
  logic late_load_next;

  assign first_w = (ramp_w == 5'd0);
  assign window_load = window_open && first_w && hop_w_nonzero;
  assign late_load_w = reanchor && !window_close && !wrong_tx && !win_open && first_w && hop_w_nonzero;
  assign late_load_next = reanchor && ((outcome_accept[1] || outcome_gap[1]) && ramp_w == RAMPS_PER_HOP - 1 ||
                                       outcome_accept[2] && ramp_w == RAMPS_PER_HOP - 2);

  a_load_decode :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      cfg_load == (window_load || late_load_w || late_load_next))
  else
    $error(
        "cfg_load %0b, decoded window %0b, re-anchoring on W %0b, after W %0b",
        $sampled(cfg_load),
        $sampled(window_load),
        $sampled(late_load_w),
        $sampled(late_load_next)
    );

  a_load_parity :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      cfg_load |-> load_parity == (hop_w_odd ^ (late_load_next && !window_load && !late_load_w)))
  else $error("load parity %0b wrong", $sampled(load_parity));

  // The load arms take the re-anchoring length a cycle early
  a_length_stable :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      $past(run) && !$past(cfg_load) |-> $stable(reanchor_length))
  else $error("re-anchoring length changed outside a load");

  // Ages stay below saturation, since no hold lasts 2^21 cycles
  a_age_room :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) !age_saturated)
  else $error("window age saturated");

  // A stopped run resolves no slot, so the queue only drains
  a_resolve_running :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) (rec_valid != 4'b0000) |-> $past(
      run
  ))
  else $error("slot resolved after the run stopped");

endmodule

bind brk_ingest brk_ingest_checker #(
    .NUM_TX          (NUM_TX),
    .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
    .NUM_SLOTS       (NUM_SLOTS)
) u_ingest_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .run            (run),
    .run_start      (run_start),
    .rd_valid       (rd_valid),
    .rd_first       (rd_first),
    .rd_frame       (rd_frame),
    .rd_last        (rd_last),
    .desc_valid     (desc_valid),
    .desc_data      (desc_data),
    .hop_evt_valid  (hop_evt_valid),
    .hop_evt_start  (hop_evt_start),
    .hop_end_valid  (hop_end_valid),
    .hop_end_complete(hop_end_complete),
    .hop_end_cfg    (hop_end_cfg),
    .track_end      (track_end_reg),
    .cfg_load       (cfg_load),
    .queue_count    (u_desc.count_reg),
    .desc_held      (u_desc.held_reg),
    .rec_valid      (rec_valid),
    .acq_write      (u_acq.write_reg),
    .acq_write_bank (u_acq.write_bank_reg),
    .acq_active     (u_timeline.acq_active_reg),
    .acq_bank       (u_timeline.acq_bank_reg),
    .ram_rd_en      (ram_rd_en),
    .ram_rd_bank    (ram_rd_bank),
    .bank_busy      (bank_busy),
    .bf_sample_start(bf_sample_start),
    .samples_waiting(u_timeline.samples_waiting),
    .hold           (u_timeline.hold),
    .window_open    (u_timeline.open),
    .reanchor       (u_timeline.reanchor),
    .age_saturated  (u_timeline.age_saturated),
    .queue_level    (u_desc.count_reg + u_desc.write_count),
    .window_close   (u_timeline.close),
    .wrong_tx       (u_timeline.wrong_tx),
    .win_open       (u_timeline.win_open_reg),
    .ramp_w         (u_timeline.ramp_w_reg),
    .hop_w_nonzero  (u_timeline.hop_w_nonzero_reg),
    .hop_w_odd      (u_timeline.hop_w_reg[0]),
    .outcome_accept (u_timeline.outcome_accept),
    .outcome_gap    (u_timeline.outcome_gap),
    .load_parity    (u_timeline.load_parity),
    .reanchor_length(u_timeline.reanchor_length)
);
