// Bracken-RSP ADC ingest

`include "brk_widths.vh"

module brk_ingest #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 adc_valid,
    input  wire [          `BRK_ADC_DATA_W-1:0] adc_data,
    input  wire                                 adc_ramp_start,
    input  wire                                 adc_tx_index,
    input  wire                                 run,
    input  wire                                 run_start,
    input  wire [         `BRK_CHIRP_CFG_W-1:0] chirp_cfg,
    input  wire [`BRK_HOP_CFG_W(NUM_SLOTS)-1:0] hop_cfg,
    output wire                                 cfg_load,
    output wire [               `BRK_HOP_W-1:0] hop_number,
    output wire                                 anchored,
    output wire                                 rd_valid,
    output wire [           `BRK_RD_DATA_W-1:0] rd_data,
    output wire                                 rd_first,
    output wire                                 rd_frame,
    output wire                                 rd_last,
    output wire                                 desc_valid,
    output wire [              `BRK_DESC_W-1:0] desc_data,
    input  wire                                 desc_done,
    output wire                                 hop_evt_valid,
    output wire                                 hop_evt_start,
    output wire [               `BRK_HOP_W-1:0] hop_evt_hop,
    output wire [`BRK_HOP_CFG_W(NUM_SLOTS)-1:0] hop_evt_cfg,
    output wire                                 hop_end_valid,
    output wire [               `BRK_HOP_W-1:0] hop_end_hop,
    output wire                                 hop_end_complete,
    output wire [`BRK_HOP_CFG_W(NUM_SLOTS)-1:0] hop_end_cfg,
    input  wire                                 cv_release,
    input  wire [            `BRK_CV_TAG_W-1:0] cv_release_tag,
    input  wire [                          1:0] hp_bank_busy,
    input  wire                                 bf_sample_start,
    input  wire                                 cv_hold,
    input  wire [            `BRK_CV_TAG_W-5:0] cv_hold_hop,
    output wire [           `BRK_ING_ERR_W-1:0] ingest_err,
    output wire                                 busy
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam SUM_W = ADC_W + LOG2_N;

  // Timeline to acquisition and descriptors
  wire               acq_write;
  wire               acq_write_bank;
  wire [ LOG2_N-1:0] acq_write_addr;
  wire               acq_write_first;
  wire               acq_write_last;
  wire               acq_start;
  wire               acq_start_bank;
  wire               acq_abort;
  wire               acq_abort_bank;
  wire [        7:0] bank_alpha;
  wire [        3:0] rec_valid;
  wire               rec_chirp;
  wire               rec_bank;
  wire [       11:0] rec_cause;
  wire               hop_end;
  wire [  HOP_W-1:0] timeline_end_hop;
  wire               timeline_end_complete;
  wire               load_parity;
  wire [        7:0] timeline_err;
  wire [        1:0] bank_busy;
  wire               congested_next;
  wire [        2:0] resolved_count;
  wire               desc_pending;

  // Banks and read-out
  wire [8*SUM_W-1:0] bank_sum;
  wire [        7:0] bank_clip;
  wire               clip_event;
  wire               rd_start;
  wire               rd_start_bank;
  wire               ram_rd_en;
  wire               ram_rd_bank;
  wire [ LOG2_N-1:0] ram_rd_addr;
  wire [4*ADC_W-1:0] ram_rd_data;
  wire               rd_active;
  wire               rd_release;
  wire               rd_busy;

  // Start, registered for the state that nothing uses in the cycle after it
  reg                start_reg;

  // Channel-vector hold in force
  wire               vectors_hold;
  wire [ CV_TAG_W-5:0] vectors_hold_hop;

  brk_ingest_timeline #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_timeline (
      .clk             (clk),
      .rst_n           (rst_n),
      .adc_valid       (adc_valid),
      .adc_ramp_start  (adc_ramp_start),
      .adc_tx_index    (adc_tx_index),
      .run             (run),
      .start           (start_reg),
      .chirp_cfg       (chirp_cfg),
      .bank_busy       (bank_busy),
      .congested_next  (congested_next),
      .bf_sample_start (bf_sample_start),
      .acq_write       (acq_write),
      .acq_write_bank  (acq_write_bank),
      .acq_write_addr  (acq_write_addr),
      .acq_write_first (acq_write_first),
      .acq_write_last  (acq_write_last),
      .acq_start       (acq_start),
      .acq_start_bank  (acq_start_bank),
      .acq_abort       (acq_abort),
      .acq_abort_bank  (acq_abort_bank),
      .bank_alpha      (bank_alpha),
      .rec_valid       (rec_valid),
      .rec_chirp       (rec_chirp),
      .rec_bank        (rec_bank),
      .rec_cause       (rec_cause),
      .resolved_count  (resolved_count),
      .hop_end         (hop_end),
      .hop_end_hop     (timeline_end_hop),
      .hop_end_complete(timeline_end_complete),
      .cfg_load        (cfg_load),
      .load_parity     (load_parity),
      .hop_number      (hop_number),
      .anchored        (anchored),
      .timeline_err    (timeline_err)
  );

  brk_ingest_acq #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_acq (
      .clk        (clk),
      .rst_n      (rst_n),
      .write      (acq_write),
      .write_bank (acq_write_bank),
      .write_addr (acq_write_addr),
      .write_first(acq_write_first),
      .write_last (acq_write_last),
      .adc_data   (adc_data),
      .rd_en      (ram_rd_en),
      .rd_bank    (ram_rd_bank),
      .rd_addr    (ram_rd_addr),
      .rd_data    (ram_rd_data),
      .bank_sum   (bank_sum),
      .bank_clip  (bank_clip),
      .clip_event (clip_event)
  );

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
      .alpha_now     (chirp_cfg[CC_ALPHA_LSB+:4]),
      .bank_alpha    (bank_alpha),
      .bank_clip     (bank_clip),
      .acq_start     (acq_start),
      .acq_start_bank(acq_start_bank),
      .acq_abort     (acq_abort),
      .acq_abort_bank(acq_abort_bank),
      .rd_active     (rd_active),
      .rd_bank       (ram_rd_bank),
      .rd_release    (rd_release),
      .cv_release    (cv_release),
      .cv_release_tag(cv_release_tag),
      .hp_bank_busy  (hp_bank_busy),
      .cv_hold       (vectors_hold),
      .cv_hold_hop   (vectors_hold_hop),
      .desc_valid    (desc_valid),
      .desc_data     (desc_data),
      .desc_done     (desc_done),
      .rd_start      (rd_start),
      .rd_start_bank (rd_start_bank),
      .bank_busy     (bank_busy),
      .congested_next(congested_next),
      .pending       (desc_pending)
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
      .ram_rd_bank (ram_rd_bank),
      .ram_rd_addr (ram_rd_addr),
      .ram_rd_data (ram_rd_data),
      .rd_valid    (rd_valid),
      .rd_data     (rd_data),
      .rd_first    (rd_first),
      .rd_frame    (rd_frame),
      .rd_last     (rd_last),
      .active      (rd_active),
      .release_bank(rd_release),
      .busy        (rd_busy)
  );

  // Take run_start directly only into the start event and the start register.
  // A start comes only with run low and the whole pipeline idle, and no slot
  // resolves and no descriptor issues in the cycle after it, so every other
  // clear can land one cycle later.
  always @(posedge clk) begin
    if (!rst_n) start_reg <= 1'b0;
    else start_reg <= run_start;
  end

  // Per-hop sets, the run-start set for hop 0 and each load after it. The
  // run-start set is active from the cycle of run_start and still in place in
  // the next cycle, which has no load, so hop 0's copy is taken then.
  reg                 load_capture_reg;
  reg                 load_parity_reg;
  reg [HOP_CFG_W-1:0] hop_set_reg      [0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      load_capture_reg <= 1'b0;
      load_parity_reg  <= 1'b0;
    end else begin
      load_capture_reg <= cfg_load;
      if (cfg_load) load_parity_reg <= load_parity;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hop_set_reg[0] <= {HOP_CFG_W{1'b0}};
      hop_set_reg[1] <= {HOP_CFG_W{1'b0}};
    end else if (start_reg) begin
      hop_set_reg[0] <= hop_cfg;
    end else if (load_capture_reg) begin
      hop_set_reg[load_parity_reg] <= hop_cfg;
    end
  end

  // Register the hop events before they leave the unit, because a hop end
  // comes from the ADC ports through the timeline and a start from the busy
  // flags of every unit. Both reach the other units in the next cycle. The
  // hop number, flag and set load in every cycle and count only with the
  // valid flag, which keeps the timeline's hop end off their load enables.
  // They pick the start event's values by run, which is low at a start and
  // high at every hop end, to keep run_start off their inputs.
  reg                 hop_evt_valid_reg;
  reg                 hop_evt_start_reg;
  reg [    HOP_W-1:0] hop_evt_hop_reg;
  reg                 hop_evt_complete_reg;
  reg [HOP_CFG_W-1:0] hop_evt_cfg_reg;
  reg                 track_end_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hop_evt_valid_reg <= 1'b0;
      hop_evt_start_reg <= 1'b0;
    end else begin
      hop_evt_valid_reg <= run_start | hop_end;
      hop_evt_start_reg <= run_start;
    end
  end

  // Flag a hop end that the tracker will work on. A hop end needs run, so it
  // never meets run_start.
  always @(posedge clk) begin
    if (!rst_n) track_end_reg <= 1'b0;
    else track_end_reg <= hop_end & timeline_end_complete &
        hop_set_reg[timeline_end_hop[0]][HC_TRACK_EN];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hop_evt_hop_reg      <= {HOP_W{1'b0}};
      hop_evt_complete_reg <= 1'b0;
      hop_evt_cfg_reg      <= {HOP_CFG_W{1'b0}};
    end else begin
      hop_evt_hop_reg      <= run ? timeline_end_hop : {HOP_W{1'b0}};
      hop_evt_complete_reg <= run & timeline_end_complete;
      hop_evt_cfg_reg      <= run ? hop_set_reg[timeline_end_hop[0]] : hop_cfg;
    end
  end

  // Hop events, and the hop ends alone for the tracker
  assign hop_evt_valid    = hop_evt_valid_reg;
  assign hop_evt_start    = hop_evt_start_reg;
  assign hop_evt_hop      = hop_evt_hop_reg;
  assign hop_evt_cfg      = hop_evt_cfg_reg;

  assign hop_end_valid    = hop_evt_valid_reg & ~hop_evt_start_reg;
  assign hop_end_hop      = hop_evt_hop_reg;
  assign hop_end_complete = hop_evt_complete_reg;
  assign hop_end_cfg      = hop_evt_cfg_reg;

  // The tracker's hold registers follow a hop end one cycle later, so take
  // the hold of the event cycle from the hop-end registers here
  assign vectors_hold     = hop_end_valid ? track_end_reg : cv_hold;
  assign vectors_hold_hop = hop_end_valid ? hop_evt_hop_reg[CV_TAG_W-5:0] : cv_hold_hop;

  assign ingest_err       = {clip_event, timeline_err};

  // Busy also covers the event cycle of a hop end that the tracker takes up
  assign busy             = (|bank_busy) | desc_pending | rd_busy | track_end_reg;

endmodule
