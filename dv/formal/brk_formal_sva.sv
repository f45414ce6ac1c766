// Formal properties as concurrent assertions

// Check the event decisions and record stream
module brk_event_formal_sva #(
    parameter NUM_SLOTS = 8
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [3*NUM_SLOTS-1:0] slot_state,
    input wire [3*NUM_SLOTS-1:0] stored_state,
    input wire [  NUM_SLOTS-1:0] renewed,
    input wire [  NUM_SLOTS-1:0] slot_held,
    input wire [  NUM_SLOTS-1:0] alarm_slots,
    input wire                   fifo_wr,
    input wire                   beat_first,
    input wire [            6:0] fifo_count,
    input wire [            1:0] out_beat,
    input wire                   tvalid,
    input wire                   tready,
    input wire [           63:0] tdata,
    input wire                   tlast
);

  localparam [2:0] CANDIDATE = 3'd2;
  localparam [2:0] STILL = 3'd3;
  localparam [2:0] ALARM = 3'd4;

  // Count the beats of the record being written
  reg [1:0] write_pos_reg;

  always @(posedge clk) begin
    if (!rst_n) write_pos_reg <= 2'd0;
    else if (fifo_wr) write_pos_reg <= write_pos_reg + 1'b1;
  end

  genvar s;
  generate
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin : g_slot
      wire [2:0] state = slot_state[3*s+:3];
      wire [2:0] stored = stored_state[3*s+:3];

      f_state_legal :
      assert property (@(posedge clk) disable iff (!rst_n) state <= ALARM)
      else $error("slot %0d state code %0d", s, state);

      f_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_held[s] == (stored == CANDIDATE || stored == STILL || stored == ALARM) &&
          (slot_held[s] && !renewed[s]) == (state == CANDIDATE || state == STILL || state == ALARM) &&
          alarm_slots[s] == (state == ALARM))
      else $error("slot %0d held or alarm flag disagrees with state %0d", s, state);

      f_alarm_from_still :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && state == ALARM && $past(state) != ALARM |-> $past(state) == STILL)
      else $error("slot %0d entered ALARM from state %0d", s, $past(state));

      f_still_from_candidate :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && state == STILL && $past(state) != STILL |-> $past(state) == CANDIDATE)
      else $error("slot %0d entered STILL_CHECK from state %0d", s, $past(state));
    end
  endgenerate

  f_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr |-> fifo_count < 7'd64)
  else $error("record beat written to a full FIFO");

  f_record_start :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_wr |-> beat_first == (write_pos_reg == 2'd0))
  else $error("record beat %0d written out of place", write_pos_reg);

  f_record_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n) write_pos_reg != 2'd0 |-> fifo_wr)
  else $error("record entered the FIFO in part");

  f_records_whole :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count[1:0] + out_beat == write_pos_reg)
  else $error("FIFO holds %0d beats, not whole records", fifo_count);

  f_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && !tready |=> tvalid && $stable(tdata) && $stable(tlast))
  else $error("event stream changed while stalled");

endmodule

bind brk_event brk_event_formal_sva #(
    .NUM_SLOTS(NUM_SLOTS)
) u_brk_event_formal_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_state  (slot_state),
    .stored_state(u_state.stored_state),
    .renewed     (u_state.renewed),
    .slot_held   (slot_held),
    .alarm_slots (alarm_slots),
    .fifo_wr     (fifo_wr),
    .beat_first  (beat_first_reg),
    .fifo_count  (fifo_count),
    .out_beat    (out_beat_reg),
    .tvalid      (m_axis_evt_tvalid),
    .tready      (m_axis_evt_tready),
    .tdata       (m_axis_evt_tdata),
    .tlast       (m_axis_evt_tlast)
);

// Check the register file response, W1C bits and the active set
module brk_regs_formal_sva #(
    parameter NUM_SLOTS = 8,
    parameter HOP_CFG_W = 212 + 17 * NUM_SLOTS
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [         11:0] paddr,
    input wire                 psel,
    input wire                 penable,
    input wire                 pwrite,
    input wire [         31:0] prdata,
    input wire                 pready,
    input wire                 pslverr,
    input wire [          3:0] irq_set,
    input wire [          3:0] irq_clear,
    input wire [          3:0] irq_status,
    input wire                 start,
    input wire                 load,
    input wire [         43:0] chirp_cfg,
    input wire [HOP_CFG_W-1:0] hop_cfg,
    input wire [         43:0] shadow_cc,
    input wire [HOP_CFG_W-1:0] shadow_hc,
    input wire                 follow,
    input wire [         43:0] shadow_cc_next,
    input wire [HOP_CFG_W-1:0] shadow_hc_next
);

  localparam [9:0] SLOTS = NUM_SLOTS[9:0];

  function mapped_word;
    input [9:0] word;
    begin
      mapped_word = (word <= 10'd2) || (word >= 10'd4 && word <= 10'd11) ||
          (word >= 10'd16 && word < 10'd28) || (word >= 10'd64 && word <= 10'd78) ||
          (word >= 10'd128 && word < 10'd128 + SLOTS) || (word >= 10'd192 && word < 10'd192 + SLOTS);
    end
  endfunction

  f_pready :
  assert property (@(posedge clk) pready == rst_n)
  else $error("pready %0d with rst_n %0d", pready, rst_n);

  // Access phases whose setup phase came after the reset, and those held through it
  reg  setup_reg;
  wire fresh = rst_n && psel && penable && setup_reg;
  wire held  = rst_n && psel && penable && !setup_reg;

  always @(posedge clk) setup_reg <= rst_n && psel && !penable;

  f_pslverr_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      fresh |-> pslverr == !mapped_word(paddr[11:2]))
  else $error("pslverr %0d at address %03h", $sampled(pslverr), $sampled(paddr));

  f_held_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      held |-> pslverr && prdata == 32'd0)
  else $error("access phase held through the reset answered pslverr %0d data %h at %03h", $sampled(pslverr), $sampled(prdata), $sampled(paddr));

  f_unmapped_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pwrite && !mapped_word(paddr[11:2]) |-> prdata == 32'd0)
  else $error("read of unmapped address %03h returned %h", $sampled(paddr), $sampled(prdata));

  f_pslverr_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && penable) |-> !pslverr)
  else $error("pslverr outside an access phase");

  f_irq_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> irq_status == (($past(irq_status) & ~$past(irq_clear)) | $past(irq_set)))
  else $error("IRQ_STATUS stepped to %h", irq_status);

  f_active_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && follow |=> chirp_cfg == $past(shadow_cc_next) && hop_cfg == $past(shadow_hc_next))
  else $error("active set does not follow the shadow set before the start");

  f_active_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !follow && !load && !start |=> $stable(chirp_cfg) && $stable(hop_cfg))
  else $error("active set changed outside a load cycle");

  f_start_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |=> chirp_cfg == shadow_cc && hop_cfg == shadow_hc)
  else $error("run-start set differs from the shadow set of the start cycle");

  f_active_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !follow && load |=> chirp_cfg == $past(shadow_cc) && hop_cfg == $past(shadow_hc))
  else $error("active set not loaded from the shadow set");

endmodule

bind brk_regs brk_regs_formal_sva #(
    .NUM_SLOTS(NUM_SLOTS)
) u_brk_regs_formal_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .paddr     (s_apb_paddr),
    .psel      (s_apb_psel),
    .penable   (s_apb_penable),
    .pwrite    (s_apb_pwrite),
    .prdata    (s_apb_prdata),
    .pready    (s_apb_pready),
    .pslverr   (s_apb_pslverr),
    .irq_set   (irq_set),
    .irq_clear (irq_clear),
    .irq_status(irq_status_reg),
    .start     (start),
    .load      (cfg_load),
    .chirp_cfg (chirp_cfg),
    .hop_cfg   (hop_cfg),
    .shadow_cc (shadow_cc_reg),
    .shadow_hc (shadow_hc_reg),
    .follow    (track_shadow),
    .shadow_cc_next(shadow_cc_next),
    .shadow_hc_next(shadow_hc_next)
);

// Check the spectrogram column FIFO
module brk_feat_stream_formal_sva #(
    parameter DEPTH_BEATS = 2048,
    parameter AW          = $clog2(DEPTH_BEATS / 2)
) (
    input wire        clk,
    input wire        rst_n,
    input wire        open_valid,
    input wire        wr_en,
    input wire        room,
    input wire        drop,
    input wire [AW:0] used,
    input wire        out_half,
    input wire [ 7:0] out_beat,
    input wire        tvalid,
    input wire        tready,
    input wire [31:0] tdata,
    input wire        tlast
);

  // Count the beats written of the column being kept
  reg [7:0] written_reg;

  always @(posedge clk) begin
    if (!rst_n) written_reg <= 8'd0;
    else if (open_valid) written_reg <= wr_en ? 8'd2 : 8'd0;
    else if (wr_en) written_reg <= (written_reg == 8'd128) ? 8'd0 : written_reg + 8'd2;
  end

  wire [AW+1:0] beats_held = {used, 1'b0} - out_half;
  wire [  15:0] beat_end = ({{(14 - AW) {1'b0}}, beats_held} + {8'd0, out_beat}) % 16'd130;

  f_whole_columns :
  assert property (@(posedge clk) disable iff (!rst_n) beat_end == {8'd0, written_reg})
  else $error("stream holds a broken column (%0d beats past a boundary, %0d written)", beat_end, written_reg);

  f_tlast_position :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && tlast |-> out_beat == 8'd129)
  else $error("tlast on beat %0d", out_beat);

  f_drop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> drop == $past(open_valid && !room))
  else $error("drop pulse without a dropped column");

  f_spec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && !tready |=> tvalid && $stable(tdata) && $stable(tlast))
  else $error("spectrogram stream changed while stalled");

endmodule

bind brk_feat_stream brk_feat_stream_formal_sva #(
    .DEPTH_BEATS(DEPTH_BEATS)
) u_brk_feat_stream_formal_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .open_valid(open_valid),
    .wr_en     (wr_en),
    .room      (room),
    .drop      (drop),
    .used      (used_reg),
    .out_half  (out_half_reg),
    .out_beat  (beat_reg),
    .tvalid    (m_axis_tvalid),
    .tready    (m_axis_tready),
    .tdata     (m_axis_tdata),
    .tlast     (m_axis_tlast)
);

// Check the ingest descriptors, read-out and banks, and the timeline contract the proof assumes
module brk_ingest_formal_sva #(
    parameter NUM_TX = 2
) (
    input wire        clk,
    input wire        rst_n,
    input wire        run,
    input wire        run_start,
    input wire [ 3:0] rec_valid,
    input wire [ 2:0] resolved_count,
    input wire        acq_active,
    input wire        acq_bank,
    input wire        acq_start,
    input wire        acq_start_bank,
    input wire        acq_abort,
    input wire        acq_abort_bank,
    input wire [ 1:0] bank_busy,
    input wire        rd_start,
    input wire        rd_active,
    input wire        rd_bank,
    input wire        issue,
    input wire        desc_valid,
    input wire [31:0] desc_hop,
    input wire        desc_first,
    input wire        desc_last,
    input wire [ 4:0] queued,
    input wire [ 2:0] write_count,
    input wire [ 3:0] desc_held
);

  localparam [4:0] LAST_RAMP = 16 * NUM_TX - 1;

  // Count slot positions from the run start
  reg [31:0] hop_reg;
  reg [ 4:0] ramp_reg;

  always @(posedge clk) begin
    if (!rst_n || run_start) begin
      hop_reg  <= 32'd0;
      ramp_reg <= 5'd0;
    end else if (desc_valid) begin
      hop_reg  <= (ramp_reg == LAST_RAMP) ? hop_reg + 1'b1 : hop_reg;
      ramp_reg <= (ramp_reg == LAST_RAMP) ? 5'd0 : ramp_reg + 1'b1;
    end
  end

  f_desc_order :
  assert property (@(posedge clk) disable iff (!rst_n || run_start)
      desc_valid |-> desc_hop == hop_reg && desc_first == (ramp_reg == 5'd0) && desc_last == (ramp_reg == LAST_RAMP))
  else $error("descriptor of hop %0d out of slot order (expected hop %0d slot %0d)", desc_hop, hop_reg, ramp_reg);

  f_desc_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> desc_valid == $past(issue))
  else $error("descriptor without an issue");

  f_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) rd_start |-> !rd_active)
  else $error("read-out started over another");

  f_read_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) rd_active |-> bank_busy[rd_bank])
  else $error("bank %0d read while not claimed", rd_bank);

  f_acquire_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_start |-> !bank_busy[acq_start_bank] || (acq_abort && acq_abort_bank == acq_start_bank))
  else $error("acquisition started in busy bank %0d", acq_start_bank);

  f_acquire_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      acq_start |-> !(rd_active && rd_bank == acq_start_bank))
  else $error("acquisition started in bank %0d under read-out", acq_start_bank);

  f_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, queued} + {3'd0, write_count} <= 6'd16)
  else $error("descriptor queue overflow");

  f_desc_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) desc_held <= 4'd8)
  else $error("%0d descriptors counted in the clutter filter", desc_held);

  f_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> desc_held < 4'd8)
  else $error("slot issued with the clutter filter's queue full");

  f_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_start |-> !run && !$past(run) && queued == 5'd0 && !rd_active && !acq_active)
  else $error("run started with a slot queued, a read-out or an acquisition in progress");

  f_acquire_running :
  assert property (@(posedge clk) disable iff (!rst_n) acq_start |-> run && !run_start)
  else $error("acquisition started outside a run");

  f_stop_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run && acq_active |-> acq_abort && acq_abort_bank == acq_bank)
  else $error("acquisition of bank %0d not aborted at the stop", acq_bank);

  f_resolved_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> rec_valid[0] + rec_valid[1] + rec_valid[2] + rec_valid[3] == $past(resolved_count))
  else $error("slot records differ from the count announced a cycle before");

  f_resolve_running :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid != 4'b0000 |-> $past(run))
  else $error("slot resolved while the run was stopped");

endmodule

bind brk_ingest brk_ingest_formal_sva #(
    .NUM_TX(NUM_TX)
) u_brk_ingest_formal_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .run           (run),
    .run_start     (run_start),
    .rec_valid     (rec_valid),
    .resolved_count(resolved_count),
    .acq_active    (u_timeline.acq_active_reg),
    .acq_bank      (u_timeline.acq_bank_reg),
    .acq_start     (acq_start),
    .acq_start_bank(acq_start_bank),
    .acq_abort     (acq_abort),
    .acq_abort_bank(acq_abort_bank),
    .bank_busy     (bank_busy),
    .rd_start      (rd_start),
    .rd_active     (rd_active),
    .rd_bank       (ram_rd_bank),
    .issue         (u_desc.issue),
    .desc_valid    (desc_valid),
    .desc_hop      (desc_data[31:0]),
    .desc_first    (desc_data[49]),
    .desc_last     (desc_data[50]),
    .queued        (u_desc.count_reg),
    .write_count   (u_desc.write_count),
    .desc_held     (u_desc.held_reg)
);

// Check that each slot's ring is written once per slow-time sample at its index
module brk_bf_formal_sva #(
    parameter NUM_SLOTS = 8,
    parameter SLOT_W    = $clog2(NUM_SLOTS)
) (
    input wire              clk,
    input wire              rst_n,
    input wire              run_start,
    input wire              sample_start,
    input wire [       2:0] start_hop,
    input wire [       3:0] start_sample,
    input wire              ring_wr,
    input wire [SLOT_W+6:0] ring_addr,
    input wire              sample_valid
);

  localparam [SLOT_W:0] SLOTS = NUM_SLOTS[SLOT_W:0];

  // Count the ring writes of the running sample
  reg            active_reg;
  reg [SLOT_W:0] written_reg;
  reg [     2:0] hop_reg;
  reg [     3:0] sample_reg;

  always @(posedge clk) begin
    if (!rst_n || run_start) begin
      active_reg  <= 1'b0;
      written_reg <= {(SLOT_W + 1) {1'b0}};
    end else begin
      if (sample_valid) active_reg <= 1'b0;
      if (sample_start) begin
        active_reg  <= 1'b1;
        written_reg <= {(SLOT_W + 1) {1'b0}};
        hop_reg     <= start_hop;
        sample_reg  <= start_sample;
      end else if (ring_wr) begin
        written_reg <= written_reg + 1'b1;
      end
    end
  end

  f_ring_write :
  assert property (@(posedge clk) disable iff (!rst_n || run_start)
      ring_wr |-> active_reg && written_reg < SLOTS &&
          ring_addr == {written_reg[SLOT_W-1:0], hop_reg, sample_reg})
  else $error("ring write at %h outside its slot order (slot %0d of the sample)", ring_addr, written_reg);

  f_sample_whole :
  assert property (@(posedge clk) disable iff (!rst_n || run_start)
      sample_valid |-> active_reg && written_reg == SLOTS)
  else $error("sample ended after %0d ring writes", written_reg);

endmodule

bind brk_bf brk_bf_formal_sva #(
    .NUM_SLOTS(NUM_SLOTS)
) u_brk_bf_formal_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .run_start   (run_start),
    .sample_start(sample_start),
    .start_hop   (queue_head[2:0]),
    .start_sample(queue_head[HOP_W+:4]),
    .ring_wr     (ring_wr_en_reg),
    .ring_addr   (ring_wr_addr_reg),
    .sample_valid(sample_valid)
);
