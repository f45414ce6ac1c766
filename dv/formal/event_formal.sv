// Event unit formal harness

module event_formal #(
    parameter NUM_TX           = 1,
    parameter SAMPLES_PER_RAMP = 256,
    parameter NUM_SLOTS        = 2
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        run_start,
    input wire                        hop_evt_valid,
    input wire                        hop_evt_start,
    input wire [                31:0] hop_evt_hop,
    input wire [212+17*NUM_SLOTS-1:0] hop_evt_cfg,
    input wire                        feat_valid,
    input wire [               179:0] feat_data,
    input wire [    26*NUM_SLOTS-1:0] track_table,
    input wire                        tready
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  wire                   tvalid;
  wire [           63:0] tdata;
  wire                   tlast;
  wire [3*NUM_SLOTS-1:0] slot_state;
  wire [  NUM_SLOTS-1:0] slot_held;
  wire [  NUM_SLOTS-1:0] alarm_slots;

  brk_event #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_event (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_start        (run_start),
      .hop_evt_valid    (hop_evt_valid),
      .hop_evt_start    (hop_evt_start),
      .hop_evt_hop      (hop_evt_hop),
      .hop_evt_cfg      (hop_evt_cfg),
      .feat_valid       (feat_valid),
      .feat_data        (feat_data),
      .track_table      (track_table),
      .m_axis_evt_tvalid(tvalid),
      .m_axis_evt_tready(tready),
      .m_axis_evt_tdata (tdata),
      .m_axis_evt_tlast (tlast),
      .slot_state       (slot_state),
      .slot_held        (slot_held),
      .alarm_slots      (alarm_slots),
      .decisions_done   (),
      .last_hop         (),
      .hop_done_event   (),
      .alarm_event      (),
      .candidate_event  (),
      .late_event       (),
      .evt_drop         (),
      .busy             ()
  );

  // Watch the decision stage and the record FIFO
  wire               update = u_event.f3_valid;
  wire [ SLOT_W-1:0] update_slot = u_event.f3_slot;
  wire [  GEN_W-1:0] update_gen = u_event.f3_gen;
  wire               update_live = u_event.f3_live;
  wire [        2:0] update_state = u_event.next_state;
  wire               fifo_wr = u_event.fifo_wr;
  wire               beat_valid = u_event.beat_valid_reg;
  wire               beat_first = u_event.beat_first_reg;
  wire               drop_hold = u_event.drop_hold_reg;
  wire               rel_active = u_event.rel_active_reg;
  wire [        2:0] rel_beat = u_event.rel_beat_reg;
  wire [        6:0] fifo_count = u_event.fifo_count;
  wire [        1:0] out_beat = u_event.out_beat_reg;
  wire [        5:0] wr_ptr = u_event.u_fifo.g_ram.wr_ptr_reg;
  wire [        5:0] rd_ptr = u_event.u_fifo.g_ram.rd_ptr_reg;
  wire [        6:0] stored = u_event.u_fifo.g_ram.stored_reg;
  wire [        1:0] flight = u_event.u_fifo.g_ram.flight_reg;
  wire [        1:0] slot_read = u_event.u_fifo.g_ram.flight_slot_reg[0];
  wire [        1:0] slot_arriving = u_event.u_fifo.g_ram.flight_slot_reg[1];
  wire [        1:0] queue_rd = u_event.u_fifo.g_ram.queue_rd_reg;
  wire [        1:0] queue_wr = u_event.u_fifo.g_ram.queue_wr_reg;
  wire [        6:0] reserved = fifo_count - stored;
  wire [        1:0] place_read = slot_read - queue_rd;
  wire [        1:0] place_arriving = slot_arriving - queue_rd;

  // Start in reset
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // Keep one cycle of history
  reg        past_run_reg;
  reg        past_stall_reg;
  reg [63:0] past_tdata_reg;
  reg        past_tlast_reg;
  reg [ 1:0] past_part_reg;

  always @(posedge clk) begin
    past_run_reg   <= rst_n;
    past_stall_reg <= tvalid & ~tready;
    past_tdata_reg <= tdata;
    past_tlast_reg <= tlast;
    past_part_reg  <= rel_beat[1:0];
  end

  // Table generations of the cycle before, and the slots a swap renews
  reg  [    GEN_W-1:0] past_gen_reg [0:NUM_SLOTS-1];
  wire [NUM_SLOTS-1:0] renewed;

  genvar t;
  generate
    for (t = 0; t < NUM_SLOTS; t = t + 1) begin : g_table
      wire [GEN_W-1:0] gen = track_table[TT_W*t+TT_GEN_LSB+:GEN_W];

      always @(posedge clk) past_gen_reg[t] <= rst_n ? gen : {GEN_W{1'b0}};

      assign renewed[t] = ~track_table[TT_W*t+TT_LIVE] | (gen != past_gen_reg[t]);

      // The table leaves reset at generation 0, and a swap advances it by one at most
      always @(*) begin
        if (!init_reg && !past_run_reg) assume (gen == {GEN_W{1'b0}});
        if (!init_reg && past_run_reg) assume (gen == past_gen_reg[t] || gen == past_gen_reg[t] + 1'b1);
      end
    end
  endgenerate

  // Each decision belongs to the table in place
  wire [GEN_W-1:0] table_gen = track_table[TT_W*update_slot+TT_GEN_LSB+:GEN_W];
  wire             table_live = track_table[TT_W*update_slot+TT_LIVE];

  always @(*) if (update) assume (update_gen == table_gen && update_live == table_live);

  // Follow each slot through CANDIDATE and STILL_CHECK in its generation
  localparam [1:0] PATH_NONE = 2'd0;
  localparam [1:0] PATH_CANDIDATE = 2'd1;
  localparam [1:0] PATH_STILL = 2'd2;

  reg  [      1:0] path_reg     [0:NUM_SLOTS-1];
  wire [      1:0] path_before = renewed[update_slot] ? PATH_NONE : path_reg[update_slot];
  reg  [      1:0] path_after;

  always @(*) begin
    case (update_state)
      EV_CANDIDATE: path_after = PATH_CANDIDATE;
      EV_STILL:     path_after = (path_before == PATH_NONE) ? PATH_NONE : PATH_STILL;
      EV_ALARM:     path_after = path_before;
      default:      path_after = PATH_NONE;
    endcase
  end

  integer slot;

  always @(posedge clk) begin
    if (!rst_n || run_start) begin
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) path_reg[slot] <= PATH_NONE;
    end else begin
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        if (renewed[slot]) path_reg[slot] <= PATH_NONE;
      end
      if (update) path_reg[update_slot] <= path_after;
    end
  end

  // Count the beats of the record being written
  reg [1:0] write_pos_reg;

  always @(posedge clk) begin
    if (!rst_n) write_pos_reg <= 2'd0;
    else if (fifo_wr) write_pos_reg <= write_pos_reg + 1'b1;
  end

  // Check the per-slot decisions
  genvar s;
  generate
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin : g_slot
      wire [2:0] state = slot_state[3*s+:3];
      wire [2:0] stored = u_event.u_state.stored_state[3*s+:3];
      wire kept = track_table[TT_W*s+TT_LIVE] & (track_table[TT_W*s+TT_GEN_LSB] == past_gen_reg[s][0]);

      always @(posedge clk) begin
        if (!init_reg && rst_n) begin
          a_state_legal : assert (state <= EV_ALARM);
          a_held : assert ((slot_held[s] && kept) == (state == EV_CANDIDATE || state == EV_STILL || state == EV_ALARM));
          a_held_stored : assert (slot_held[s] == (stored == EV_CANDIDATE || stored == EV_STILL || stored == EV_ALARM));
          a_alarm_slot : assert (alarm_slots[s] == (state == EV_ALARM));
          a_parity : assert (u_event.u_state.parity_reg[s] == past_gen_reg[s][0]);
          if (renewed[s]) a_renewed_monitor : assert (state == EV_MONITOR);
          if (state == EV_CANDIDATE) a_candidate_path : assert (path_reg[s] == PATH_CANDIDATE);
          if (state == EV_STILL) a_still_path : assert (path_reg[s] == PATH_STILL);
          if (state == EV_ALARM) a_alarm_path : assert (path_reg[s] == PATH_STILL);
        end
      end
    end
  endgenerate

  // Check that records enter and leave whole and the stream holds
  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      if (fifo_wr) a_no_overflow : assert (fifo_count < 7'd64);
      if (fifo_wr) a_write_pos : assert (beat_first == (write_pos_reg == 2'd0));
      if (write_pos_reg != 2'd0) a_record_unbroken : assert (fifo_wr);
      a_beats_whole : assert (fifo_count[1:0] + out_beat == write_pos_reg);
      if (tvalid && tlast) a_tlast_fourth : assert (out_beat == 2'd3);

      a_fifo_count : assert (fifo_count <= 7'd64);
      a_fifo_ptr : assert (wr_ptr == rd_ptr + stored[5:0]);
      a_fifo_stored : assert (stored <= fifo_count);
      a_fifo_reserved : assert (reserved <= 7'd4);
      a_fifo_queue : assert (queue_wr == queue_rd + reserved[1:0]);
      if (stored != 7'd0) a_fifo_kept : assert (reserved >= 7'd3);
      if (flight[0]) a_fifo_read_place : assert (place_read >= 2'd2 && {5'd0, place_read} < reserved);
      if (flight[1]) a_fifo_arriving_place : assert (place_arriving >= 2'd1 && {5'd0, place_arriving} < reserved);
      if (flight == 2'b11) a_fifo_flight_order : assert (slot_read == slot_arriving + 1'b1);
      if (write_pos_reg != 2'd0) a_record_room : assert (fifo_count + 7'd4 - write_pos_reg <= 7'd64);
      a_write_part : assert (write_pos_reg == ((beat_valid && !drop_hold && !beat_first) ? past_part_reg : 2'd0));
      if (beat_valid) a_first_part : assert (beat_first == (past_part_reg == 2'd0));
      if (rel_active && rel_beat[1:0] != 2'd0) a_release_run : assert (beat_valid && past_part_reg == rel_beat[1:0] - 1'b1);
      if (beat_valid && past_part_reg != 2'd3) a_release_on : assert (rel_active && rel_beat[1:0] == past_part_reg + 1'b1);

      if (past_run_reg && past_stall_reg) begin
        a_hold_valid : assert (tvalid);
        a_hold_data : assert (tdata == past_tdata_reg);
        a_hold_last : assert (tlast == past_tlast_reg);
      end
    end
    if (!init_reg && !rst_n) a_reset_quiet : assert (!tvalid);
  end

endmodule
