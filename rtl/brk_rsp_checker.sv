// Bracken-RSP channel-vector ownership checker

`include "brk_widths.vh"

module brk_rsp_checker #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            run_start,
    input logic                                            admit,
    input logic                                            admit_tx,
    input logic [                          `BRK_HOP_W-1:0] admit_hop,
    input logic [                                     3:0] admit_sample,
    input logic                                            desc_valid,
    input logic [                         `BRK_DESC_W-1:0] desc_data,
    input logic                                            cv_wr_en,
    input logic [`BRK_CV_AW(NUM_TX, SAMPLES_PER_RAMP)-1:0] cv_wr_addr,
    input logic                                            bf_cv_rd_en,
    input logic [`BRK_CV_AW(NUM_TX, SAMPLES_PER_RAMP)-1:0] bf_cv_rd_addr,
    input logic                                            bf_sample_end,
    input logic [                          `BRK_HOP_W-1:0] bf_hop,
    input logic [                                     3:0] bf_sample,
    input logic                                            trk_cv_rd_en,
    input logic [`BRK_CV_AW(NUM_TX, SAMPLES_PER_RAMP)-1:0] trk_cv_rd_addr,
    input logic                                            trk_run,
    input logic                                            trk_run_next,
    input logic [                          `BRK_HOP_W-1:0] hop_end_hop,
    input logic                                            trk_vectors_read,
    input logic                                            run,
    input logic                                            pipeline_busy,
    input logic                                            readout_valid,
    input logic                                            ingest_busy,
    input logic [                                     3:0] slot_resolved,
    input logic                                            chirp_done_valid,
    input logic [                         `BRK_DESC_W-1:0] chirp_done_desc,
    input logic                                            hop_end,
    input logic                                            feat_last,
    input logic                                            hop_enqueue,
    input logic                                            hop_retire,
    input logic                                            trk_working,
    input logic [                                     3:0] desc_held,
    input logic [                                     3:0] clutter_desc_count
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  // Sample the reset for the disable conditions. They read rst_n after the
  // clock edge, so without this an attempt that starts in a one-cycle reset
  // would run on.
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  localparam CHIRP_WRITES = 4 * NUM_BINS;
  localparam WRITE_W = $clog2(CHIRP_WRITES);
  localparam ADMIT_DEPTH = 4;

  // Follow each group from admission through its writes to its readers
  logic [  HOP_W-1:0] admit_hops   [NUM_TX] [ADMIT_DEPTH];
  logic [        3:0] admit_samples[NUM_TX] [ADMIT_DEPTH];
  logic [        2:0] admit_count  [NUM_TX];
  logic [        1:0] admit_head   [NUM_TX];
  logic [ADMIT_DEPTH-1:0] admit_unread [NUM_TX];
  logic [WRITE_W-1:0] write_count  [NUM_TX];
  logic [ NUM_TX-1:0] held;
  logic [  HOP_W-1:0] held_hop     [NUM_TX];
  logic [        3:0] held_sample  [NUM_TX];
  logic [ NUM_TX-1:0] bf_owed;
  logic [ NUM_TX-1:0] trk_owed;
  logic               trk_pending;
  logic [  HOP_W-1:0] trk_hop;

  // Follow the tracker run of each hop from its hop end to its last read
  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      trk_pending <= 1'b0;
    end else if (hop_end) begin
      trk_pending <= trk_run_next;
      trk_hop     <= hop_end_hop;
    end else if (trk_vectors_read) begin
      trk_pending <= 1'b0;
    end
  end

  function automatic int group_of(input logic [CV_AW-1:0] addr);
    return (NUM_TX == 2) ? int'(addr[CV_AW-1]) : 0;
  endfunction

  wire [NUM_TX-1:0] bf_done;
  wire [NUM_TX-1:0] gap_done;
  wire              tx1_gap;

  // A TX1 gap makes its sample a gap, which no one reads
  assign tx1_gap = desc_valid && desc_data[DESC_GAP] && desc_data[DESC_TX];
  wire [NUM_TX-1:0] write_new;
  wire [NUM_TX-1:0] admit_here;

  genvar group;
  generate
    for (group = 0; group < NUM_TX; group = group + 1) begin : g_group
      wire group_write = cv_wr_en && group_of(cv_wr_addr) == group;

      // Mark a TX0 chirp unread once a TX1 gap of its sample is issued. The gap
      // usually comes before the chirp's first write, so it is matched against
      // the admissions still waiting for their writes as well as the held one.
      logic [ADMIT_DEPTH-1:0] gap_marks;
      wire                    head_unread;

      always_comb begin
        for (int slot = 0; slot < ADMIT_DEPTH; slot++) begin
          gap_marks[slot] = tx1_gap && group == 0 &&
              {1'b0, 2'(slot - int'(admit_head[group]))} < admit_count[group] &&
              admit_hops[group][slot] == desc_data[DESC_HOP_LSB+:HOP_W] &&
              admit_samples[group][slot] == desc_data[DESC_SAMPLE_LSB+:4];
        end
      end

      assign head_unread = admit_unread[group][admit_head[group]] || gap_marks[admit_head[group]];

      assign admit_here[group] = admit && int'(admit_tx) == group;
      assign write_new[group] = group_write && write_count[group] == '0;
      assign bf_done[group] = bf_sample_end && held[group] && held_hop[group] == bf_hop &&
          held_sample[group] == bf_sample;
      assign gap_done[group] = tx1_gap && group == 0 && held[group] &&
          held_hop[group] == desc_data[DESC_HOP_LSB+:HOP_W] &&
          held_sample[group] == desc_data[DESC_SAMPLE_LSB+:4];

      // Pair each chirp's first write with the oldest admission still unwritten
      always_ff @(posedge clk) begin
        if (!rst_n || run_start) begin
          admit_count[group]  <= '0;
          admit_head[group]   <= '0;
          admit_unread[group] <= '0;
          write_count[group]  <= '0;
          held[group]         <= 1'b0;
          bf_owed[group]      <= 1'b0;
          trk_owed[group]     <= 1'b0;
        end else begin
          admit_unread[group] <= admit_unread[group] | gap_marks;
          if (admit_here[group]) begin
            admit_hops[group][admit_head[group]+admit_count[group][1:0]]    <= admit_hop;
            admit_samples[group][admit_head[group]+admit_count[group][1:0]] <= admit_sample;
            admit_unread[group][admit_head[group]+admit_count[group][1:0]]  <= 1'b0;
          end
          admit_count[group] <= admit_count[group] + 3'(admit_here[group]) -
              3'(write_new[group] && admit_count[group] != '0);
          if (write_new[group] && admit_count[group] != '0)
            admit_head[group] <= admit_head[group] + 1'b1;

          if (group_write) begin
            write_count[group] <= (write_count[group] == WRITE_W'(CHIRP_WRITES - 1)) ? '0 :
                write_count[group] + 1'b1;
          end

          if (write_new[group]) begin
            held[group]        <= 1'b1;
            held_hop[group]    <= admit_hops[group][admit_head[group]];
            held_sample[group] <= admit_samples[group][admit_head[group]];
            bf_owed[group]     <= !head_unread;
          end else if (bf_done[group] || gap_done[group]) begin
            bf_owed[group] <= 1'b0;
          end

          if (bf_sample_end && bf_sample == 4'hF && trk_run && held[group]) trk_owed[group] <= 1'b1;
          else if (trk_vectors_read) trk_owed[group] <= 1'b0;
        end
      end

      a_cv_admitted_write :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start)
          write_new[group] |-> admit_count[group] != '0)
      else $error("channel-vector group %0d written with no chirp admitted", group);

      // A group is never written before the last read of its previous contents
      a_cv_write_after_reads :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start)
          write_new[group] |-> !bf_owed[group] && !trk_owed[group])
      else
        $error(
            "channel-vector group %0d written before %s read hop %0d sample %0d",
            group,
            $sampled(
                bf_owed[group]
            ) ? "the beamformer" : "the tracker",
            $sampled(
                held_hop[group]
            ),
            $sampled(
                held_sample[group]
            )
        );

      // The tracker reads the hop's latest complete chirp of each TX, and no
      // chirp of a later hop writes before its reads end
      a_cv_trk_hop_chirps :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start)
          bf_sample_end && bf_sample == 4'hF && trk_run |-> held[group] && held_hop[group] == bf_hop)
      else
        $error(
            "channel-vector group %0d holds hop %0d at the end of tracked hop %0d",
            group,
            $sampled(
                held_hop[group]
            ),
            $sampled(
                bf_hop
            )
        );

      a_cv_trk_hold :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start)
          write_new[group] && admit_count[group] != '0 && trk_pending |->
          admit_hops[group][admit_head[group]] == trk_hop)
      else
        $error(
            "channel-vector group %0d written by hop %0d before the tracker's reads of hop %0d",
            group,
            $sampled(
                admit_hops[group][admit_head[group]]
            ),
            $sampled(
                trk_hop
            )
        );

      // Every read sees the sample its reader works on
      a_cv_bf_read_own :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start) bf_cv_rd_en && group_of(
          bf_cv_rd_addr
      ) == group |-> held[group] && bf_owed[group] && held_hop[group] == bf_hop &&
          held_sample[group] == bf_sample)
      else
        $error(
            "beamformer read of group %0d for hop %0d sample %0d holds another sample",
            group,
            $sampled(
                bf_hop
            ),
            $sampled(
                bf_sample
            )
        );

      a_cv_trk_read_own :
      assert property (@(posedge clk) disable iff (!rst_n || in_reset || run_start) trk_cv_rd_en && group_of(
          trk_cv_rd_addr
      ) == group |-> trk_owed[group])
      else $error("tracker read of group %0d after its contents changed", group);
    end
  endgenerate

  // Work queued at a stop. Each item ends in a cycle that the specification
  // gives, and BUSY may stay high for a fixed tail after it, counted here
  // from the cycle of the item's last event: 9 cycles after the chirp_done
  // of a complete chirp, 2 after the end of a beamformer pass and 1 after the
  // last record beat of a release leaves the staging.
  localparam int OPEN_W = 8;
  localparam int TAIL_W = 4;

  logic [OPEN_W-1:0] slots_open;
  logic [OPEN_W-1:0] samples_open;
  logic [OPEN_W-1:0] hops_in_features;
  logic [OPEN_W-1:0] hops_in_release;
  logic [TAIL_W-1:0] tail;
  logic [TAIL_W-1:0] tail_new;
  logic              run_seen;
  logic              busy_seen;
  logic              sample_done;
  logic              work_open;

  assign sample_done = chirp_done_valid && (NUM_TX == 1 || chirp_done_desc[DESC_TX]);
  assign work_open = slots_open != '0 || samples_open != '0 || hops_in_features != '0 ||
      hops_in_release != '0 || trk_working;

  always_comb begin
    tail_new = (tail != '0) ? tail - 1'b1 : '0;
    if (chirp_done_valid && !chirp_done_desc[DESC_GAP] && tail_new < TAIL_W'(9))
      tail_new = TAIL_W'(9);
    if (bf_sample_end && tail_new < TAIL_W'(2)) tail_new = TAIL_W'(2);
    if (hop_retire && tail_new < TAIL_W'(1)) tail_new = TAIL_W'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots_open       <= '0;
      samples_open     <= '0;
      hops_in_features <= '0;
      hops_in_release  <= '0;
      tail             <= '0;
      run_seen         <= 1'b0;
      busy_seen        <= 1'b0;
    end else begin
      slots_open <= slots_open + OPEN_W'($countones(slot_resolved)) - OPEN_W'(chirp_done_valid);
      samples_open <= samples_open + OPEN_W'(sample_done) - OPEN_W'(bf_sample_end);
      hops_in_features <= hops_in_features + OPEN_W'(hop_end) - OPEN_W'(feat_last);
      hops_in_release <= hops_in_release + OPEN_W'(hop_enqueue) - OPEN_W'(hop_retire);
      tail <= tail_new;
      run_seen <= run;
      busy_seen <= pipeline_busy;
    end
  end

  // STATUS.BUSY after a stop falls once the queued work has ended
  a_busy_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      !run && !run_start && !run_seen && !work_open && tail == '0 |-> !pipeline_busy)
  else
    $error(
        "STATUS.BUSY high after a stop with no queued work left (slots %0d samples %0d hops %0d/%0d)",
        slots_open,
        samples_open,
        hops_in_features,
        hops_in_release
    );

  // The range FFT leaves its input cycles to the busy of ingest
  a_readout_busy :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) readout_valid |-> ingest_busy)
  else $error("read-out point with the ingest unit not busy");

  a_busy_no_rise :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      !run && !run_start && !run_seen && !busy_seen |-> !pipeline_busy)
  else $error("STATUS.BUSY rose while the run was stopped");

  a_work_ended_at_start :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) run_start |-> !work_open)
  else
    $error(
        "run started with queued work counted (slots %0d samples %0d hops %0d/%0d)",
        slots_open,
        samples_open,
        hops_in_features,
        hops_in_release
    );

  // Descriptors counted at issue cover the clutter filter's queue
  a_desc_held_covers_queue :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      desc_held <= `BRK_CLUT_DESC_DEPTH && desc_held >= clutter_desc_count)
  else $error("descriptor count %0d below the clutter queue's %0d", desc_held, clutter_desc_count);

  a_desc_done_was_held :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      chirp_done_valid |-> desc_held != 4'd0)
  else $error("chirp done with no descriptor counted");

endmodule

bind brk_rsp brk_rsp_checker #(
    .NUM_TX          (NUM_TX),
    .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
    .NUM_SLOTS       (NUM_SLOTS)
) u_rsp_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .run_start       (run_start),
    .admit           (u_ingest.u_desc.admit),
    .admit_tx        (u_ingest.u_desc.head_tx),
    .admit_hop       (u_ingest.u_desc.desc_hop_reg),
    .admit_sample    (u_ingest.u_desc.sample),
    .desc_valid      (desc_valid),
    .desc_data       (desc_data),
    .cv_wr_en        (u_clutter.cv_wr_en),
    .cv_wr_addr      (u_clutter.cv_wr_addr),
    .bf_cv_rd_en     (bf_cv_rd_en),
    .bf_cv_rd_addr   (bf_cv_rd_addr),
    .bf_sample_end   (u_bf.sample_end),
    .bf_hop          (u_bf.cur_hop_reg),
    .bf_sample       (u_bf.cur_sample_reg),
    .trk_cv_rd_en    (trk_cv_rd_en),
    .trk_cv_rd_addr  (trk_cv_rd_addr),
    .trk_run         (u_track.run_reg),
    .trk_run_next    (u_track.run_next),
    .hop_end_hop     (hop_evt_hop),
    .trk_vectors_read(u_track.core_vectors_read),
    .run             (run),
    .pipeline_busy   (|unit_busy),
    .readout_valid   (rd_valid),
    .ingest_busy     (unit_busy[0]),
    .slot_resolved   (u_ingest.rec_valid),
    .chirp_done_valid(chirp_done_valid),
    .chirp_done_desc (chirp_done_desc),
    .hop_end         (hop_evt_valid && !hop_evt_start),
    .feat_last       (feat_valid && feat_data[FT_SLOT_LSB+:SLOT_W] == SLOT_W'(NUM_SLOTS - 1)),
    .hop_enqueue     (u_event.enqueue),
    .hop_retire      (u_event.pop),
    .trk_working     (u_track.phase_reg != u_track.PH_IDLE && u_track.phase_reg != u_track.PH_READY),
    .desc_held         (u_ingest.u_desc.held_reg),
    .clutter_desc_count(u_clutter.desc_count_reg)
);
