// Ramp timeline behind a legal ramp spacing

module timeline_legal #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                adc_valid,
    input  wire                                adc_ramp_start,
    input  wire                                adc_tx_index,
    input  wire                                run,
    input  wire                                run_start,
    input  wire [                        43:0] chirp_cfg,
    input  wire [                         1:0] bank_busy,
    input  wire                                congested_next,
    input  wire                                bf_sample_start,
    output wire                                acq_write,
    output wire                                acq_write_bank,
    output wire [$clog2(SAMPLES_PER_RAMP)-1:0] acq_write_addr,
    output wire                                acq_write_first,
    output wire                                acq_write_last,
    output wire                                acq_start,
    output wire                                acq_start_bank,
    output wire                                acq_abort,
    output wire                                acq_abort_bank,
    output wire [                         7:0] bank_alpha,
    output wire [                         3:0] rec_valid,
    output wire                                rec_chirp,
    output wire                                rec_bank,
    output wire [                        11:0] rec_cause,
    output wire [                         2:0] resolved_count,
    output wire                                hop_end,
    output wire [                        31:0] hop_end_hop,
    output wire                                hop_end_complete,
    output wire                                cfg_load,
    output wire                                load_parity,
    output wire [                        31:0] hop_number,
    output wire                                anchored,
    output wire [                         7:0] timeline_err
);

  // Raise the spacing to the tolerance plus two, which every legal set exceeds
  wire [19:0] spacing = chirp_cfg[19:0];
  wire [15:0] tolerance = chirp_cfg[35:20];
  wire [20:0] least = {5'd0, tolerance} + 21'd2;
  wire [19:0] legal_spacing = ({1'b0, spacing} < least) ? least[19:0] : spacing;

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
      .start           (run_start),
      .chirp_cfg       ({chirp_cfg[43:20], legal_spacing}),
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
      .hop_end_hop     (hop_end_hop),
      .hop_end_complete(hop_end_complete),
      .cfg_load        (cfg_load),
      .load_parity     (load_parity),
      .hop_number      (hop_number),
      .anchored        (anchored),
      .timeline_err    (timeline_err)
  );

endmodule
