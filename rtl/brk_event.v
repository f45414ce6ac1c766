// Bracken-RSP fall decision and event records

`include "brk_widths.vh"

module brk_event #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     run_start,
    input  wire                                     hop_evt_valid,
    input  wire                                     hop_evt_start,
    input  wire [                   `BRK_HOP_W-1:0] hop_evt_hop,
    input  wire [    `BRK_HOP_CFG_W(NUM_SLOTS)-1:0] hop_evt_cfg,
    input  wire                                     feat_valid,
    input  wire [                  `BRK_FEAT_W-1:0] feat_data,
    input  wire [      `BRK_TABLE_W(NUM_SLOTS)-1:0] track_table,
    output wire                                     m_axis_evt_tvalid,
    input  wire                                     m_axis_evt_tready,
    output wire [              `BRK_EVT_DATA_W-1:0] m_axis_evt_tdata,
    output wire                                     m_axis_evt_tlast,
    output wire [`BRK_SLOT_STATES_W(NUM_SLOTS)-1:0] slot_state,
    output wire [                    NUM_SLOTS-1:0] slot_held,
    output wire [                    NUM_SLOTS-1:0] alarm_slots,
    output wire                                     decisions_done,
    output wire [                   `BRK_HOP_W-1:0] last_hop,
    output wire                                     hop_done_event,
    output wire                                     alarm_event,
    output wire                                     candidate_event,
    output wire                                     late_event,
    output wire                                     evt_drop,
    output wire                                     busy
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam COUNT_W = `BRK_EV_COUNT_W;
  localparam STATE_W = `BRK_EV_STATE_W;
  localparam QUEUE = 2;
  localparam FIFO_DEPTH = 64;
  localparam FIFO_CW = $clog2(FIFO_DEPTH) + 1;
  localparam BEATS = EVT_BEATS * NUM_SLOTS;
  localparam BEAT_W = SLOT_W + 2;
  localparam DEADLINE_W = $clog2(L_DEC);
  localparam FILL_W = SLOT_W + 1;
  localparam FT_REST = FEAT_W - FT_SLOT_LSB;

  // The first beat is written four cycles after the deadline counter is
  // loaded, one cycle ahead of the beat showing on the stream.
  localparam [31:0] DEADLINE_LOAD = L_DEC - 5;
  localparam [31:0] LAST_BEAT_WORD = BEATS - 1;
  localparam [31:0] SLOTS_WORD = NUM_SLOTS;
  localparam [31:0] DROP_LEVEL_WORD = FIFO_DEPTH - EVT_BEATS;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_WORD[BEAT_W-1:0];
  localparam [FILL_W-1:0] FULL_FILL = SLOTS_WORD[FILL_W-1:0];
  localparam [FIFO_CW-1:0] DROP_LEVEL = DROP_LEVEL_WORD[FIFO_CW-1:0];

  // Staged record fields
  localparam R_GEN = 0;
  localparam R_STATE = 8;
  localparam R_LIVE = 11;
  localparam R_VALID = 12;
  localparam R_FLOOR = 13;
  localparam R_ALARM = 14;
  localparam R_CAND = 15;
  localparam R_MANUAL = 16;
  localparam R_RANGE = 17;
  localparam R_ETOT = 25;
  localparam R_EB0 = 41;
  localparam R_EB1 = 57;
  localparam R_SCALE = 73;
  localparam R_GAPS = 80;
  localparam R_CENT = 88;
  localparam R_SPREAD = 100;
  localparam R_ENV10 = 116;
  localparam R_ENV90 = 124;
  localparam R_SWING = 132;
  localparam R_ANGLE = 139;
  localparam R_SPAN = 143;
  localparam R_COUNT = 147;
  localparam R_CLIP = 159;
  localparam REC_W = 163;

  // Thresholds kept per pending hop
  localparam T_MOT_ON = 0;
  localparam T_MOT_OFF = 16;
  localparam T_STILL_IN = 32;
  localparam T_STILL_OUT = 48;
  localparam T_SWING = 64;
  localparam T_CAND_LIM = 71;
  localparam T_CAND_ZERO = 83;
  localparam T_STILL_LIM = 84;
  localparam T_STILL_ZERO = 96;
  localparam THR_W = 97;

  // Pending hops
  reg  [           QUEUE-1:0] entry_valid_reg;
  reg  [           QUEUE-1:0] entry_done_reg;
  reg  [           QUEUE-1:0] entry_late_reg;
  reg  [           HOP_W-1:0] entry_hop_reg      [          0:QUEUE-1];
  reg  [           THR_W-1:0] entry_thr_reg      [          0:QUEUE-1];
  reg  [DEADLINE_W*QUEUE-1:0] entry_deadline_reg;
  reg  [    FILL_W*QUEUE-1:0] entry_fill_reg;
  reg                         head_reg;
  reg                         tail_reg;

  // Decision pipeline
  reg                         f1_valid_reg;
  reg                         f1_entry_reg;
  reg  [         FT_REST-1:0] f1_data_reg;
  reg                         f2_valid_reg;
  reg                         f2_entry_reg;
  reg  [         FT_REST-1:0] f2_data_reg;
  reg                         f2_on_reg;
  reg                         f2_off_reg;
  reg                         f2_still_in_reg;
  reg                         f2_still_out_reg;
  reg                         f2_swing_reg;
  reg  [         COUNT_W-1:0] f2_cand_lim_reg;
  reg                         f2_cand_zero_reg;
  reg  [         COUNT_W-1:0] f2_still_lim_reg;
  reg                         f2_still_zero_reg;

  // Staged records
  reg  [           REC_W-1:0] stage_mem          [0:QUEUE*NUM_SLOTS-1];

  // Release
  reg                         rel_active_reg;
  reg                         rel_entry_reg;
  reg                         rel_late_reg;
  reg  [          BEAT_W-1:0] rel_beat_reg;
  reg  [           HOP_W-1:0] rel_hop_reg;
  reg                         beat_valid_reg;
  reg                         beat_first_reg;
  reg  [      EVT_DATA_W-1:0] beat_data_reg;
  reg                         drop_hold_reg;
  reg  [                 1:0] out_beat_reg;

  // Event pulses
  reg                         decisions_done_reg;
  reg                         hop_done_reg;
  reg                         alarm_reg;
  reg                         candidate_reg;
  reg                         late_reg;
  reg                         drop_reg;
  reg                         overflow_hold_reg;
  reg  [           HOP_W-1:0] last_hop_reg;

  wire                        hop_end;
  wire                        pop;
  wire                        enqueue;
  wire                        overflow;
  wire [           QUEUE-1:0] match;
  wire [           QUEUE-1:0] due;
  wire                        start;
  wire [           THR_W-1:0] hop_thr;
  wire [           THR_W-1:0] f1_thr;

  wire [        ENERGY_W-1:0] f1_etot;
  wire                        f3_valid;
  wire                        f3_entry;
  wire [          SLOT_W-1:0] f3_slot;
  wire [           GEN_W-1:0] f3_gen;
  wire                        f3_live;
  wire                        f3_column;
  wire [       NUM_SLOTS-1:0] table_live;
  wire [       NUM_SLOTS-1:0] table_parity;
  wire [         STATE_W-1:0] base_state;
  wire [         STATE_W-1:0] next_state;
  wire [         COUNT_W-1:0] next_count;
  wire                        alarm_entered;
  wire                        candidate_entered;
  wire [           REC_W-1:0] record;

  wire [          SLOT_W-1:0] rel_slot;
  wire [                 1:0] rel_part;
  wire [           REC_W-1:0] rel_record;
  reg  [      EVT_DATA_W-1:0] beat;

  wire                        fifo_wr;
  wire                        fifo_empty;
  wire                        fifo_full;
  wire [         FIFO_CW-1:0] fifo_count;
  wire                        drop_now;

  wire                        unused_ok;
  wire [          FILL_W-1:0] f3_fill;

  // The ingest unit registers the hop-end event, so it arrives one cycle after
  // the hop end, as the deadline load assumes
  wire [                31:0] hop_number;
  wire [       HOP_CFG_W-1:0] hop_cfg;

  assign hop_end = hop_evt_valid & ~hop_evt_start;
  assign hop_number = hop_evt_hop;
  assign hop_cfg = hop_evt_cfg;
  assign unused_ok = &{1'b0, hop_cfg[HC_MOT_ON_LSB-1:0], hop_cfg[HOP_CFG_W-1:HC_GAP_LIM_LSB], fifo_full};

  // Thresholds of the hop-end event, counters compared as count >= limit - 1
  assign hop_thr[T_MOT_ON+:ENERGY_W] = hop_cfg[HC_MOT_ON_LSB+:ENERGY_W];
  assign hop_thr[T_MOT_OFF+:ENERGY_W] = hop_cfg[HC_MOT_OFF_LSB+:ENERGY_W];
  assign hop_thr[T_STILL_IN+:ENERGY_W] = hop_cfg[HC_STILL_IN_LSB+:ENERGY_W];
  assign hop_thr[T_STILL_OUT+:ENERGY_W] = hop_cfg[HC_STILL_OUT_LSB+:ENERGY_W];
  assign hop_thr[T_SWING+:7] = hop_cfg[HC_SWING_LSB+:7];
  assign hop_thr[T_CAND_LIM+:COUNT_W] = hop_cfg[HC_CAND_TO_LSB+:COUNT_W] - 1'b1;
  assign hop_thr[T_CAND_ZERO] = hop_cfg[HC_CAND_TO_LSB+:COUNT_W] == {COUNT_W{1'b0}};
  assign hop_thr[T_STILL_LIM+:COUNT_W] = hop_cfg[HC_STILL_N_LSB+:COUNT_W] - 1'b1;
  assign hop_thr[T_STILL_ZERO] = hop_cfg[HC_STILL_N_LSB+:COUNT_W] == {COUNT_W{1'b0}};

  // Queue of hops waiting for decisions and release
  assign pop = rel_active_reg && rel_beat_reg == LAST_BEAT;
  assign enqueue = hop_end & (~entry_valid_reg[tail_reg] | pop);
  assign overflow = hop_end & ~enqueue;
  assign start = ~rel_active_reg & entry_valid_reg[head_reg] & entry_done_reg[head_reg] & due[head_reg];

  genvar q;
  generate
    for (q = 0; q < QUEUE; q = q + 1) begin : g_entry
      wire [DEADLINE_W-1:0] deadline;
      wire [FILL_W-1:0] fill;
      wire load;
      wire feed;

      assign deadline = entry_deadline_reg[DEADLINE_W*q+:DEADLINE_W];
      assign fill = entry_fill_reg[FILL_W*q+:FILL_W];
      assign load = enqueue && tail_reg == q;
      assign feed = f3_valid && f3_entry == q;
      assign due[q] = entry_valid_reg[q] && deadline == {DEADLINE_W{1'b0}};
      assign match[q] = entry_valid_reg[q] && !entry_done_reg[q] &&
          entry_hop_reg[q] == feat_data[FT_HOP_LSB+:HOP_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          entry_valid_reg[q]                           <= 1'b0;
          entry_done_reg[q]                            <= 1'b0;
          entry_late_reg[q]                            <= 1'b0;
          entry_deadline_reg[DEADLINE_W*q+:DEADLINE_W] <= {DEADLINE_W{1'b0}};
          entry_fill_reg[FILL_W*q+:FILL_W]             <= {FILL_W{1'b0}};
        end else if (load) begin
          entry_valid_reg[q]                           <= 1'b1;
          entry_done_reg[q]                            <= 1'b0;
          entry_late_reg[q]                            <= 1'b0;
          entry_deadline_reg[DEADLINE_W*q+:DEADLINE_W] <= DEADLINE_LOAD[DEADLINE_W-1:0];
          entry_fill_reg[FILL_W*q+:FILL_W]             <= {FILL_W{1'b0}};
        end else begin
          if (pop && head_reg == q) entry_valid_reg[q] <= 1'b0;
          if (due[q] && !(start && head_reg == q)) entry_late_reg[q] <= 1'b1;
          if (deadline != {DEADLINE_W{1'b0}}) begin
            entry_deadline_reg[DEADLINE_W*q+:DEADLINE_W] <= deadline - 1'b1;
          end
          if (feed) begin
            entry_fill_reg[FILL_W*q+:FILL_W] <= fill + 1'b1;
            if (fill + 1'b1 == FULL_FILL) entry_done_reg[q] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (load) begin
          entry_hop_reg[q] <= hop_number;
          entry_thr_reg[q] <= hop_thr;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= 1'b0;
      tail_reg <= 1'b0;
    end else begin
      if (pop) head_reg <= ~head_reg;
      if (enqueue) tail_reg <= ~tail_reg;
    end
  end

  // Register the start for the decision stages. A start comes only while the
  // stages are empty, and no feature set can match an entry in the cycle after
  // it, so their clear may land a cycle later.
  reg start_reg;

  always @(posedge clk) begin
    if (!rst_n) start_reg <= 1'b0;
    else start_reg <= run_start;
  end

  // Stage 1: find the pending hop of the feature set
  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      f1_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= feat_valid & (|match);
    end
  end

  always @(posedge clk) begin
    f1_entry_reg <= ~match[0];
    f1_data_reg  <= feat_data[FEAT_W-1:FT_SLOT_LSB];
  end

  // Stage 2: compare with the hop's thresholds
  assign f1_thr = entry_thr_reg[f1_entry_reg];

  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      f2_valid_reg <= 1'b0;
    end else begin
      f2_valid_reg <= f1_valid_reg;
    end
  end

  always @(posedge clk) begin
    f2_entry_reg      <= f1_entry_reg;
    f2_data_reg       <= f1_data_reg;
    f2_on_reg         <= f1_etot >= f1_thr[T_MOT_ON+:16];
    f2_off_reg        <= f1_etot < f1_thr[T_MOT_OFF+:16];
    f2_still_in_reg   <= f1_etot < f1_thr[T_STILL_IN+:16];
    f2_still_out_reg  <= f1_etot >= f1_thr[T_STILL_OUT+:16];
    f2_swing_reg      <= f1_data_reg[FT_SWING_LSB-FT_SLOT_LSB+:7] >= f1_thr[T_SWING+:7];
    f2_cand_lim_reg   <= f1_thr[T_CAND_LIM+:COUNT_W];
    f2_cand_zero_reg  <= f1_thr[T_CAND_ZERO];
    f2_still_lim_reg  <= f1_thr[T_STILL_LIM+:COUNT_W];
    f2_still_zero_reg <= f1_thr[T_STILL_ZERO];
  end

  assign f1_etot = f1_data_reg[FT_ETOT_LSB-FT_SLOT_LSB+:ENERGY_W];

  // Stage 3: update the slot's state

  assign f3_valid = f2_valid_reg;
  assign f3_fill = f3_entry ? entry_fill_reg[FILL_W+:FILL_W] : entry_fill_reg[0+:FILL_W];
  assign f3_entry = f2_entry_reg;
  assign f3_slot = f2_data_reg[0+:SLOT_W];
  assign f3_gen = f2_data_reg[FT_GEN_LSB-FT_SLOT_LSB+:GEN_W];
  assign f3_live = f2_data_reg[FT_LIVE-FT_SLOT_LSB];
  assign f3_column = f2_data_reg[FT_VALID-FT_SLOT_LSB];

  // Live flag and lowest generation bit of each table entry
  genvar t;
  generate
    for (t = 0; t < NUM_SLOTS; t = t + 1) begin : g_table
      assign table_live[t]   = track_table[TT_W*t+TT_LIVE];
      assign table_parity[t] = track_table[TT_W*t+TT_GEN_LSB];
    end
  endgenerate

  brk_event_state #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_state (
      .clk          (clk),
      .rst_n        (rst_n),
      .run_start    (run_start),
      .table_live   (table_live),
      .table_parity (table_parity),
      .update       (f3_valid),
      .update_slot  (f3_slot),
      .update_live  (f3_live),
      .update_column(f3_column),
      .motion_on    (f2_on_reg),
      .motion_off   (f2_off_reg),
      .still_in     (f2_still_in_reg),
      .still_out    (f2_still_out_reg),
      .swing        (f2_swing_reg),
      .cand_limit   (f2_cand_lim_reg),
      .cand_zero    (f2_cand_zero_reg),
      .still_limit  (f2_still_lim_reg),
      .still_zero   (f2_still_zero_reg),
      .base_state   (base_state),
      .next_state   (next_state),
      .next_count   (next_count),
      .slot_state   (slot_state),
      .slot_held    (slot_held),
      .alarm_slots  (alarm_slots)
  );

  assign alarm_entered = (next_state == EV_ALARM) && (base_state != EV_ALARM);
  assign candidate_entered = (next_state == EV_CANDIDATE) && (base_state != EV_CANDIDATE);

  // Stage the record until the hop is released
  assign record[R_GEN+:GEN_W] = f3_gen;
  assign record[R_STATE+:STATE_W] = next_state;
  assign record[R_LIVE] = f3_live;
  assign record[R_VALID] = f3_column;
  assign record[R_FLOOR] = f2_data_reg[FT_FLOOR-FT_SLOT_LSB];
  assign record[R_ALARM] = alarm_entered;
  assign record[R_CAND] = candidate_entered;
  assign record[R_MANUAL] = f2_data_reg[FT_MANUAL-FT_SLOT_LSB];
  assign record[R_RANGE+:8] = f2_data_reg[FT_RANGE_LSB-FT_SLOT_LSB+:8];
  assign record[R_ETOT+:16] = f2_data_reg[FT_ETOT_LSB-FT_SLOT_LSB+:16];
  assign record[R_EB0+:16] = f2_data_reg[FT_EB0_LSB-FT_SLOT_LSB+:16];
  assign record[R_EB1+:16] = f2_data_reg[FT_EB1_LSB-FT_SLOT_LSB+:16];
  assign record[R_SCALE+:SCALE_W] = f2_data_reg[FT_SCALE_LSB-FT_SLOT_LSB+:SCALE_W];
  assign record[R_GAPS+:8] = f2_data_reg[FT_GAPS_LSB-FT_SLOT_LSB+:8];
  assign record[R_CENT+:12] = f2_data_reg[FT_CENT_LSB-FT_SLOT_LSB+:12];
  assign record[R_SPREAD+:16] = f2_data_reg[FT_SPREAD_LSB-FT_SLOT_LSB+:16];
  assign record[R_ENV10+:8] = f2_data_reg[FT_ENV10_LSB-FT_SLOT_LSB+:8];
  assign record[R_ENV90+:8] = f2_data_reg[FT_ENV90_LSB-FT_SLOT_LSB+:8];
  assign record[R_SWING+:7] = f2_data_reg[FT_SWING_LSB-FT_SLOT_LSB+:7];
  assign record[R_ANGLE+:4] = f2_data_reg[FT_ANGLE_LSB-FT_SLOT_LSB+:4];
  assign record[R_SPAN+:4] = f2_data_reg[FT_SPAN_LSB-FT_SLOT_LSB+:4];
  assign record[R_COUNT+:COUNT_W] = next_count;
  assign record[R_CLIP+:4] = f2_data_reg[FT_CLIP_LSB-FT_SLOT_LSB+:4];

  always @(posedge clk) begin
    if (f3_valid) stage_mem[{f3_entry, f3_slot}] <= record;
  end

  // Release engine

  assign rel_slot   = rel_beat_reg[BEAT_W-1:2];
  assign rel_part   = rel_beat_reg[1:0];
  assign rel_record = stage_mem[{rel_entry_reg, rel_slot}];

  always @* begin
    case (rel_part)
      2'd0: begin
        beat = {
          rel_record[R_RANGE+:8],
          2'b00,
          rel_record[R_MANUAL],
          rel_late_reg,
          rel_record[R_CAND],
          rel_record[R_ALARM],
          rel_record[R_FLOOR],
          rel_record[R_VALID],
          rel_record[R_LIVE],
          rel_record[R_STATE+:STATE_W],
          rel_record[R_GEN+:GEN_W],
          {(4 - SLOT_W) {1'b0}},
          rel_slot,
          rel_hop_reg
        };
      end
      2'd1: begin
        beat = {
          rel_record[R_GAPS+:8],
          1'b0,
          rel_record[R_SCALE+:SCALE_W],
          rel_record[R_EB1+:16],
          rel_record[R_EB0+:16],
          rel_record[R_ETOT+:16]
        };
      end
      2'd2: begin
        beat = {
          rel_record[R_SPAN+:4],
          rel_record[R_ANGLE+:4],
          1'b0,
          rel_record[R_SWING+:7],
          rel_record[R_ENV90+:8],
          rel_record[R_ENV10+:8],
          rel_record[R_SPREAD+:16],
          4'd0,
          rel_record[R_CENT+:12]
        };
      end
      default: begin
        beat = {48'd0, rel_record[R_CLIP+:4], rel_record[R_COUNT+:COUNT_W]};
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_active_reg <= 1'b0;
      rel_beat_reg   <= {BEAT_W{1'b0}};
      beat_valid_reg <= 1'b0;
    end else begin
      if (start) begin
        rel_active_reg <= 1'b1;
        rel_beat_reg   <= {BEAT_W{1'b0}};
      end else if (rel_active_reg) begin
        rel_beat_reg <= rel_beat_reg + 1'b1;
        if (pop) rel_active_reg <= 1'b0;
      end
      beat_valid_reg <= rel_active_reg;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      rel_entry_reg <= head_reg;
      rel_late_reg  <= entry_late_reg[head_reg];
      rel_hop_reg   <= entry_hop_reg[head_reg];
    end
    beat_data_reg  <= beat;
    beat_first_reg <= rel_part == 2'd0;
  end

  // Record FIFO, a record enters whole or is dropped whole

  assign drop_now = beat_valid_reg & beat_first_reg & (fifo_count > DROP_LEVEL);
  assign fifo_wr  = beat_valid_reg & ~(beat_first_reg ? drop_now : drop_hold_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_hold_reg <= 1'b0;
    end else if (beat_valid_reg && beat_first_reg) begin
      drop_hold_reg <= drop_now;
    end
  end

  brk_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(EVT_DATA_W)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (1'b0),
      .wr_en  (fifo_wr),
      .wr_data(beat_data_reg),
      .rd_en  (m_axis_evt_tvalid & m_axis_evt_tready),
      .rd_data(m_axis_evt_tdata),
      .empty  (fifo_empty),
      .full   (fifo_full),
      .count  (fifo_count)
  );

  // The FIFO holds whole records only, so a beat count gives tlast
  always @(posedge clk) begin
    if (!rst_n) begin
      out_beat_reg <= 2'd0;
    end else if (m_axis_evt_tvalid && m_axis_evt_tready) begin
      out_beat_reg <= out_beat_reg + 1'b1;
    end
  end

  assign m_axis_evt_tvalid = ~fifo_empty & rst_n;
  assign m_axis_evt_tlast  = out_beat_reg == 2'd3;

  // Pulses and status. A hop that finds no free entry in the cycle in which a
  // record is dropped pulses one cycle later, so that the counter sees both.
  always @(posedge clk) begin
    if (!rst_n) begin
      decisions_done_reg <= 1'b0;
      hop_done_reg       <= 1'b0;
      alarm_reg          <= 1'b0;
      candidate_reg      <= 1'b0;
      late_reg           <= 1'b0;
      drop_reg           <= 1'b0;
      overflow_hold_reg  <= 1'b0;
      last_hop_reg       <= {HOP_W{1'b0}};
    end else begin
      decisions_done_reg <= f3_valid && f3_fill + 1'b1 == FULL_FILL;
      hop_done_reg <= start;
      alarm_reg <= f3_valid & alarm_entered;
      candidate_reg <= f3_valid & candidate_entered;
      late_reg <= start & entry_late_reg[head_reg];
      drop_reg <= drop_now | overflow | overflow_hold_reg;
      overflow_hold_reg <= overflow & drop_now;
      if (start) last_hop_reg <= entry_hop_reg[head_reg];
    end
  end

  assign decisions_done = decisions_done_reg;
  assign hop_done_event = hop_done_reg;
  assign alarm_event = alarm_reg;
  assign candidate_event = candidate_reg;
  assign late_event = late_reg;
  assign evt_drop = drop_reg;
  assign last_hop = last_hop_reg;
  assign busy = (|entry_valid_reg) | rel_active_reg | beat_valid_reg | f1_valid_reg | f2_valid_reg;

endmodule
