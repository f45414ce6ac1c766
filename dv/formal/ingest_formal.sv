// Ingest descriptor and read-out formal harness

`include "brk_widths.vh"

module ingest_formal #(
    parameter NUM_TX           = 1,
    parameter SAMPLES_PER_RAMP = 256,
    parameter NUM_SLOTS        = 2
) (
    input wire                                       clk,
    input wire                                       rst_n,
    input wire                                       run,
    input wire                                       run_start,
    input wire [                                3:0] rec_valid,
    input wire                                       rec_chirp,
    input wire                                       rec_bank,
    input wire [                               11:0] rec_cause,
    input wire [                                2:0] resolved_count,
    input wire [                                3:0] alpha_now,
    input wire [                                7:0] bank_alpha,
    input wire [                                7:0] bank_clip,
    input wire                                       acq_start,
    input wire                                       acq_start_bank,
    input wire                                       acq_abort,
    input wire                                       acq_abort_bank,
    input wire                                       cv_release,
    input wire [                  `BRK_CV_TAG_W-1:0] cv_release_tag,
    input wire [                                1:0] hp_bank_busy,
    input wire                                       cv_hold,
    input wire                                       desc_done,
    input wire [                                2:0] cv_hold_hop,
    input wire [8*(12+$clog2(SAMPLES_PER_RAMP))-1:0] bank_sum,
    input wire [                               47:0] ram_rd_data,
    input wire                                       track,
    input wire [                                1:0] track_lane
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam [4:0] LAST_RAMP = RAMPS_PER_HOP - 1;

  wire        desc_valid;
  wire [51:0] desc_data;
  wire        rd_start;
  wire        rd_start_bank;
  wire [ 1:0] bank_busy;
  wire        rd_active;
  wire        congested_next;
  wire        rd_bank;
  wire        rd_release;
  wire        ram_rd_en;

  // Register the start as brk_ingest does
  reg start_reg;

  always @(posedge clk) begin
    if (!rst_n) start_reg <= 1'b0;
    else start_reg <= run_start;
  end

  brk_ingest_desc #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_desc (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start_reg),
      .rec_valid     (rec_valid),
      .rec_chirp     (rec_chirp),
      .rec_bank      (rec_bank),
      .rec_cause     (rec_cause),
      .resolved_count(resolved_count),
      .alpha_now     (alpha_now),
      .bank_alpha    (bank_alpha),
      .bank_clip     (bank_clip),
      .acq_start     (acq_start),
      .acq_start_bank(acq_start_bank),
      .acq_abort     (acq_abort),
      .acq_abort_bank(acq_abort_bank),
      .rd_active     (rd_active),
      .rd_bank       (rd_bank),
      .rd_release    (rd_release),
      .cv_release    (cv_release),
      .cv_release_tag(cv_release_tag),
      .hp_bank_busy  (hp_bank_busy),
      .cv_hold       (cv_hold),
      .cv_hold_hop   (cv_hold_hop),
      .desc_valid    (desc_valid),
      .desc_data     (desc_data),
      .desc_done     (desc_done),
      .rd_start      (rd_start),
      .rd_start_bank (rd_start_bank),
      .bank_busy     (bank_busy),
      .congested_next(congested_next),
      .pending       ()
  );

  brk_ingest_readout #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_readout (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (rd_start),
      .start_bank  (rd_start_bank),
      .bank_sum    (bank_sum),
      .ram_rd_en   (ram_rd_en),
      .ram_rd_bank (rd_bank),
      .ram_rd_addr (),
      .ram_rd_data (ram_rd_data),
      .rd_valid    (),
      .rd_data     (),
      .rd_first    (),
      .rd_frame    (),
      .rd_last     (),
      .active      (rd_active),
      .release_bank(rd_release),
      .busy        ()
  );

  // Start in reset
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // Follow the banks in acquisition. A stop drops the acquisition and aborts
  // its bank in the first stopped cycle, as the timeline does.
  reg  [1:0] acquiring_reg;
  reg        past_run_reg;
  wire [4:0] queued = u_desc.count_reg;
  wire [2:0] write_count = u_desc.write_count;

  always @(posedge clk) begin
    past_run_reg <= rst_n & run;
    if (!rst_n) begin
      acquiring_reg <= 2'b00;
    end else begin
      if (acq_abort) acquiring_reg[acq_abort_bank] <= 1'b0;
      if (rec_valid[0] && rec_chirp) acquiring_reg[rec_bank] <= 1'b0;
      if (acq_start) acquiring_reg[acq_start_bank] <= 1'b1;
    end
  end

  // The timeline announces the records of the next cycle, and the queue level
  // of the next cycle is registered from them
  reg [2:0] resolved_count_reg;
  reg       congested_reg;

  always @(posedge clk) begin
    resolved_count_reg <= rst_n ? resolved_count : 3'd0;
    congested_reg      <= rst_n & congested_next;
  end

  // Drive the timeline side by its contract. Slots resolved in the last
  // running cycle reach the queue in the first stopped cycle.
  always @(*) begin
    if (!init_reg) begin
      if (run_start) assume (!run && !past_run_reg && acquiring_reg == 2'b00 && queued == 5'd0 && !rd_active);
      if (acq_start) assume (run && !run_start);
      if (acq_start) assume (!bank_busy[acq_start_bank] || (acq_abort && acq_abort_bank == acq_start_bank));
      if (acq_start) assume (acquiring_reg == 2'b00 || (acq_abort && acquiring_reg[acq_abort_bank]));
      if (acq_abort) assume (acquiring_reg[acq_abort_bank]);
      if (!run && acquiring_reg != 2'b00) assume (acq_abort);
      if (rec_valid[0] && rec_chirp) assume (acquiring_reg[rec_bank] && !(acq_abort && acq_abort_bank == rec_bank));
      if (!past_run_reg) assume (rec_valid == 4'b0000);
      assume ({1'b0, queued} + {3'd0, write_count} <= 6'd16);
      if (desc_done) assume (u_desc.held_reg != 4'd0);
      assume ({2'b00, rec_valid[0]} + rec_valid[1] + rec_valid[2] + rec_valid[3] == resolved_count_reg);
    end
  end

  // Count slot positions from the run start
  reg [31:0] hop_reg;
  reg [ 4:0] ramp_reg;
  reg        sent_reg;
  reg [31:0] sent_hop_reg;
  reg [ 4:0] sent_ramp_reg;

  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      hop_reg  <= 32'd0;
      ramp_reg <= 5'd0;
    end else if (u_desc.issue) begin
      hop_reg  <= (ramp_reg == LAST_RAMP) ? hop_reg + 1'b1 : hop_reg;
      ramp_reg <= (ramp_reg == LAST_RAMP) ? 5'd0 : ramp_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    sent_reg      <= rst_n & u_desc.issue;
    sent_hop_reg  <= hop_reg;
    sent_ramp_reg <= ramp_reg;
  end

  // Track one resolved slot to its descriptor
  wire [2:0] lane_offset = u_desc.write_offset[track_lane];
  wire       issue = u_desc.issue;
  reg        tracking_reg;
  reg        due_reg;
  reg  [4:0] ahead_reg;
  reg        chirp_reg;
  reg  [2:0] cause_reg;
  reg  [8:0] entry_reg;

  always @(posedge clk) begin
    if (!rst_n || start_reg) begin
      tracking_reg <= 1'b0;
      due_reg      <= 1'b0;
    end else begin
      due_reg <= 1'b0;
      if (!tracking_reg && track && rec_valid[track_lane]) begin
        tracking_reg <= 1'b1;
        ahead_reg    <= queued + {2'b00, lane_offset} - {4'd0, issue};
        chirp_reg    <= (track_lane == 2'd0) & rec_chirp;
        cause_reg    <= rec_cause[3*track_lane+:3];
        entry_reg    <= u_desc.record[track_lane];
      end else if (tracking_reg && issue) begin
        if (ahead_reg == 5'd0) begin
          tracking_reg <= 1'b0;
          due_reg      <= 1'b1;
        end else begin
          ahead_reg <= ahead_reg - 1'b1;
        end
      end
    end
  end

  // Check the descriptor stream, the read-out and the banks
  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      a_desc_issue : assert (desc_valid == sent_reg);
      a_congested : assert (congested_reg == ({1'b0, queued} + {3'd0, write_count} >= 6'd8));
      if (start_reg) a_start_quiet : assert (queued == 5'd0 && write_count == 3'd0 && !issue);
      if (desc_valid) begin
        a_desc_hop : assert (desc_data[DESC_HOP_LSB+:32] == sent_hop_reg);
        a_desc_sample : assert (desc_data[DESC_SAMPLE_LSB+:4] == ((NUM_TX == 2) ? sent_ramp_reg[4:1] : sent_ramp_reg[3:0]) &&
                                desc_data[DESC_TX] == ((NUM_TX == 2) & sent_ramp_reg[0]));
        a_desc_first : assert (desc_data[DESC_FIRST] == (sent_ramp_reg == 5'd0));
        a_desc_last : assert (desc_data[DESC_LAST] == (sent_ramp_reg == LAST_RAMP));
      end
      if (due_reg) begin
        a_tracked_desc : assert (desc_valid && desc_data[DESC_GAP] == !chirp_reg &&
                                 desc_data[DESC_CAUSE_LSB+:3] == cause_reg);
      end

      if (rd_start) a_no_overlap : assert (!rd_active);
      if (rd_start) a_start_claimed : assert (bank_busy[rd_start_bank] && !acquiring_reg[rd_start_bank]);
      if (rd_active) a_read_claimed : assert (bank_busy[rd_bank]);
      if (rd_active) a_bank_exclusive : assert (!acquiring_reg[rd_bank]);
      if (ram_rd_en) a_read_not_written : assert (!(acquiring_reg[rd_bank]));

      a_acquiring_claimed : assert ((acquiring_reg & ~bank_busy) == 2'b00);
      a_ramp_range : assert (ramp_reg <= LAST_RAMP);
      a_hop_state : assert (u_desc.desc_hop_reg == hop_reg && u_desc.desc_ramp_reg == ramp_reg);
      if (ramp_reg != 5'd0) begin
        a_hop_low : assert (u_desc.u_desc_hop_incr.low_sum_reg == {1'b0, hop_reg[15:0]} + 17'd1);
        a_hop_high : assert (u_desc.u_desc_hop_incr.high_reg == hop_reg[31:16]);
      end
      if (ramp_reg > 5'd1) a_hop_next : assert (u_desc.u_desc_hop_incr.result_reg == hop_reg + 32'd1);
      a_desc_held_bound : assert (u_desc.held_reg <= 4'd8);
      if (issue) a_issue_room : assert (u_desc.held_reg < 4'd8);
      a_queue_gap : assert (u_desc.write_ptr_reg == u_desc.read_ptr_reg + queued[3:0] && queued <= 5'd16);
      if (tracking_reg) begin
        a_tracked_inside : assert (ahead_reg < queued);
        a_tracked_entry : assert (u_desc.queue_reg[u_desc.read_ptr_reg + ahead_reg[3:0]] == entry_reg);
        a_tracked_fields : assert (entry_reg[8] == chirp_reg && entry_reg[6:4] == cause_reg);
      end
    end
  end

  // Check that every queued chirp holds its own acquired bank
  genvar e;
  genvar f;
  generate
    for (e = 0; e < 16; e = e + 1) begin : g_entry
      wire [3:0] place = e[3:0] - u_desc.read_ptr_reg;
      wire [8:0] entry = u_desc.queue_reg[e];
      wire       chirp = ({1'b0, place} < queued) && entry[8];

      always @(posedge clk) begin
        if (!init_reg && rst_n && chirp) begin
          a_queued_acquired : assert (bank_busy[entry[7]] && !acquiring_reg[entry[7]]);
          a_queued_unread : assert (!(rd_active && rd_bank == entry[7]));
        end
      end

      for (f = e + 1; f < 16; f = f + 1) begin : g_other
        wire [3:0] other_place = f[3:0] - u_desc.read_ptr_reg;
        wire [8:0] other = u_desc.queue_reg[f];

        always @(posedge clk) begin
          if (!init_reg && rst_n && chirp && {1'b0, other_place} < queued && other[8]) begin
            a_queued_banks_differ : assert (other[7] != entry[7]);
          end
        end
      end
    end
  endgenerate

endmodule
