// Bracken-RSP top level

`include "brk_widths.vh"

module brk_rsp #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                       adc_valid,
    input wire [`BRK_ADC_DATA_W-1:0] adc_data,
    input wire                       adc_ramp_start,
    input wire                       adc_tx_index,

    input  wire [11:0] s_apb_paddr,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    output wire        m_axis_evt_tvalid,
    input  wire        m_axis_evt_tready,
    output wire [63:0] m_axis_evt_tdata,
    output wire        m_axis_evt_tlast,

    output wire        m_axis_spec_tvalid,
    input  wire        m_axis_spec_tready,
    output wire [31:0] m_axis_spec_tdata,
    output wire        m_axis_spec_tlast,

    output wire irq
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  // Stop elaboration for any build other than the two legal ones
  localparam LARGE_BUILD = (NUM_TX == 2) && (SAMPLES_PER_RAMP == 512) && (NUM_SLOTS == 8);
  localparam SMALL_BUILD = (NUM_TX == 1) && (SAMPLES_PER_RAMP == 256) && (NUM_SLOTS == 2);

  generate
    if (!LARGE_BUILD && !SMALL_BUILD) begin : g_illegal_build
      // An undefined module name is the one elaboration stop that every
      // simulator, linter and synthesis tool reports with the name shown.
      brk_rsp_build_must_be_2tx_512_8slots_or_1tx_256_2slots u_illegal_build ();
    end
  endgenerate

  // Stop elaboration if a hand-off width no longer ends at its last field
  localparam WIDTHS_MATCH = (DESC_W == DESC_SAMPLE_GAP + 1) &&
      (CHIRP_CFG_W == CC_ALPHA_LSB + 4) &&
      (HC_SLOT_LSB == HC_SECOND_LSB + 4) &&
      (SLOT_CFG_W == SC_ANGLE_LSB + 4) &&
      (TT_W == TT_ANGLE_LSB + 4) &&
      (SLOT_INFO_W == SI_FILL_LSB + 8) &&
      (COL_INFO_W == CI_BANK_LSB + 2) &&
      (FEAT_W == FT_SWING_LSB + 7);

  generate
    if (!WIDTHS_MATCH) begin : g_width_mismatch
      brk_rsp_hand_off_width_does_not_match_its_fields u_width_mismatch ();
    end
  endgenerate

  // Register file and run control
  wire                   run;
  wire                   run_start;
  wire [CHIRP_CFG_W-1:0] chirp_cfg;
  wire [  HOP_CFG_W-1:0] active_hop_cfg;
  wire                   cfg_load;
  wire [      HOP_W-1:0] hop_number;
  wire                   anchored;
  wire [      HOP_W-1:0] last_hop;
  wire [  ING_ERR_W-1:0] ingest_err;
  wire                   late_event;
  wire                   evt_drop_event;
  wire                   spec_drop_event;
  wire                   hop_done_event;
  wire                   alarm_event;
  wire                   candidate_event;
  wire [  NUM_SLOTS-1:0] alarm_slots;
  wire [NUM_SLOTS*3-1:0] slot_event_state;
  wire [  NUM_SLOTS-1:0] slot_held;
  wire [    TABLE_W-1:0] track_table;
  wire [            7:0] unit_busy;
  wire                   bf_sample_start;
  wire [    NUM_ERR-1:0] err_event;

  assign err_event = {spec_drop_event, evt_drop_event, late_event, ingest_err};

  // Chirp path hand-offs
  wire                       rd_valid;
  wire [        2*WIN_W-1:0] rd_data;
  wire                       rd_first;
  wire                       rd_frame;
  wire                       rd_last;
  wire                       desc_valid;
  wire [         DESC_W-1:0] desc_data;
  wire                       hop_evt_valid;
  wire                       hop_evt_start;
  wire [          HOP_W-1:0] hop_evt_hop;
  wire [      HOP_CFG_W-1:0] hop_evt_cfg;
  wire                       hop_end_valid;
  wire [          HOP_W-1:0] hop_end_hop;
  wire                       hop_end_complete;
  wire [      HOP_CFG_W-1:0] hop_end_cfg;
  wire                       prof_valid;
  wire [       2*PROF_W-1:0] prof_data;
  wire [          BIN_W-1:0] prof_bin;
  wire                       prof_lane;
  wire                       prof_frame;
  wire                       prof_first;
  wire                       prof_last;

  // Channel vectors and hop power
  wire                       chirp_done_valid;
  wire [         DESC_W-1:0] chirp_done_desc;
  wire                       bf_cv_rd_en;
  wire [          CV_AW-1:0] bf_cv_rd_addr;
  wire                       trk_cv_rd_en;
  wire [          CV_AW-1:0] trk_cv_rd_addr;
  wire [       2*PROF_W-1:0] cv_rd_data;
  wire                       hp_rd_en;
  wire                       hp_rd_bank;
  wire [          BIN_W-1:0] hp_rd_addr;
  wire [        POWER_W-1:0] hp_rd_data;
  wire                       hp_done_valid;
  wire [          HOP_W-1:0] hp_done_hop;
  wire                       hp_done_last_gap;
  wire                       cv_release;
  wire [       CV_TAG_W-1:0] cv_release_tag;
  wire [                1:0] hp_bank_busy;
  wire                       cv_hold;
  wire [       CV_TAG_W-5:0] cv_hold_hop;

  // Track table swap and beamformer results
  wire                       swap_req;
  wire                       swap_ack;
  wire                       bf_sample_valid;
  wire                       bf_sample_last;
  wire                       bf_sample_gap;
  wire [       CV_TAG_W-1:0] bf_sample_tag;
  wire                       bf_hop_valid;
  wire [          HOP_W-1:0] bf_hop_hop;
  wire [                3:0] bf_hop_clip;
  wire [SLOT_INFO_BUS_W-1:0] bf_slot_info;
  wire                       ring_rd_en;
  wire [        RING_AW-1:0] ring_rd_addr;
  wire [         2*RING_W:0] ring_rd_data;
  wire                       stft_read_done;

  // Columns, features and centroids
  wire                       col_bin_valid;
  wire [    BIN_POWER_W-1:0] col_bin_data;
  wire [      STFT_LOG2-1:0] col_bin_index;
  wire                       col_done_valid;
  wire [     COL_INFO_W-1:0] col_info;
  wire                       col_rd_en;
  wire [                1:0] col_rd_bank;
  wire [      STFT_LOG2-1:0] col_rd_addr;
  wire [    BIN_POWER_W-1:0] col_rd_data;
  wire                       col_release;
  wire                       feat_valid;
  wire [         FEAT_W-1:0] feat_data;
  wire                       cen_valid;
  wire [                3:0] cen_slot;
  wire [          GEN_W-1:0] cen_gen;
  wire [                7:0] cen_value;
  wire                       cen_done;
  wire                       decisions_done;

  brk_regs #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .run             (run),
      .run_start       (run_start),
      .chirp_cfg       (chirp_cfg),
      .hop_cfg         (active_hop_cfg),
      .cfg_load        (cfg_load),
      .unit_busy       (unit_busy),
      .hop_number      (hop_number),
      .anchored        (anchored),
      .last_hop        (last_hop),
      .err_event       (err_event),
      .hop_done_event  (hop_done_event),
      .alarm_event     (alarm_event),
      .candidate_event (candidate_event),
      .alarm_slots     (alarm_slots),
      .track_table     (track_table),
      .slot_event_state(slot_event_state),
      .irq             (irq)
  );

  brk_ingest #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_ingest (
      .clk             (clk),
      .rst_n           (rst_n),
      .adc_valid       (adc_valid),
      .adc_data        (adc_data),
      .adc_ramp_start  (adc_ramp_start),
      .adc_tx_index    (adc_tx_index),
      .run             (run),
      .run_start       (run_start),
      .chirp_cfg       (chirp_cfg),
      .hop_cfg         (active_hop_cfg),
      .cfg_load        (cfg_load),
      .hop_number      (hop_number),
      .anchored        (anchored),
      .rd_valid        (rd_valid),
      .rd_data         (rd_data),
      .rd_first        (rd_first),
      .rd_frame        (rd_frame),
      .rd_last         (rd_last),
      .desc_valid      (desc_valid),
      .desc_data       (desc_data),
      .desc_done       (chirp_done_valid),
      .hop_evt_valid   (hop_evt_valid),
      .hop_evt_start   (hop_evt_start),
      .hop_evt_hop     (hop_evt_hop),
      .hop_evt_cfg     (hop_evt_cfg),
      .hop_end_valid   (hop_end_valid),
      .hop_end_hop     (hop_end_hop),
      .hop_end_complete(hop_end_complete),
      .hop_end_cfg     (hop_end_cfg),
      .cv_release      (cv_release),
      .cv_release_tag  (cv_release_tag),
      .hp_bank_busy    (hp_bank_busy),
      .bf_sample_start (bf_sample_start),
      .cv_hold         (cv_hold),
      .cv_hold_hop     (cv_hold_hop),
      .ingest_err      (ingest_err),
      .busy            (unit_busy[0])
  );

  brk_rfft #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_rfft (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (rd_valid),
      .in_data   (rd_data),
      .in_first  (rd_first),
      .in_frame  (rd_frame),
      .in_last   (rd_last),
      .prof_valid(prof_valid),
      .prof_data (prof_data),
      .prof_bin  (prof_bin),
      .prof_lane (prof_lane),
      .prof_frame(prof_frame),
      .prof_first(prof_first),
      .prof_last (prof_last),
      .busy      (unit_busy[1])
  );

  brk_clutter #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_clutter (
      .clk             (clk),
      .rst_n           (rst_n),
      .run_start       (run_start),
      .desc_valid      (desc_valid),
      .desc_data       (desc_data),
      .prof_valid      (prof_valid),
      .prof_data       (prof_data),
      .prof_bin        (prof_bin),
      .prof_lane       (prof_lane),
      .prof_frame      (prof_frame),
      .prof_first      (prof_first),
      .prof_last       (prof_last),
      .chirp_done_valid(chirp_done_valid),
      .chirp_done_desc (chirp_done_desc),
      .bf_cv_rd_en     (bf_cv_rd_en),
      .bf_cv_rd_addr   (bf_cv_rd_addr),
      .trk_cv_rd_en    (trk_cv_rd_en),
      .trk_cv_rd_addr  (trk_cv_rd_addr),
      .cv_rd_data      (cv_rd_data),
      .hp_rd_en        (hp_rd_en),
      .hp_rd_bank      (hp_rd_bank),
      .hp_rd_addr      (hp_rd_addr),
      .hp_rd_data      (hp_rd_data),
      .hp_done_valid   (hp_done_valid),
      .hp_done_hop     (hp_done_hop),
      .hp_done_last_gap(hp_done_last_gap),
      .busy            (unit_busy[2])
  );

  brk_track #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .run_start       (run_start),
      .start_cfg       (active_hop_cfg),
      .hop_end_valid   (hop_end_valid),
      .hop_end_hop     (hop_end_hop),
      .hop_end_complete(hop_end_complete),
      .hop_end_cfg     (hop_end_cfg),
      .swap_req        (swap_req),
      .swap_ack        (swap_ack),
      .track_table     (track_table),
      .bf_sample_valid (bf_sample_valid),
      .bf_sample_last  (bf_sample_last),
      .bf_sample_gap   (bf_sample_gap),
      .bf_sample_tag   (bf_sample_tag),
      .cv_release      (cv_release),
      .cv_release_tag  (cv_release_tag),
      .trk_cv_rd_en    (trk_cv_rd_en),
      .trk_cv_rd_addr  (trk_cv_rd_addr),
      .cv_rd_data      (cv_rd_data),
      .hp_rd_en        (hp_rd_en),
      .hp_rd_bank      (hp_rd_bank),
      .hp_rd_addr      (hp_rd_addr),
      .hp_rd_data      (hp_rd_data),
      .hp_done_valid   (hp_done_valid),
      .hp_done_hop     (hp_done_hop),
      .hp_done_last_gap(hp_done_last_gap),
      .hp_bank_busy    (hp_bank_busy),
      .cv_hold         (cv_hold),
      .cv_hold_hop     (cv_hold_hop),
      .slot_held       (slot_held),
      .decisions_done  (decisions_done),
      .busy            (unit_busy[3])
  );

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
      .cv_rd_en        (bf_cv_rd_en),
      .cv_rd_addr      (bf_cv_rd_addr),
      .cv_rd_data      (cv_rd_data),
      .swap_req        (swap_req),
      .swap_ack        (swap_ack),
      .track_table     (track_table),
      .stft_read_done  (stft_read_done),
      .cen_valid       (cen_valid),
      .cen_slot        (cen_slot),
      .cen_gen         (cen_gen),
      .cen_value       (cen_value),
      .cen_done        (cen_done),
      .sample_valid    (bf_sample_valid),
      .sample_last     (bf_sample_last),
      .sample_gap      (bf_sample_gap),
      .sample_tag      (bf_sample_tag),
      .ring_rd_en      (ring_rd_en),
      .ring_rd_addr    (ring_rd_addr),
      .ring_rd_data    (ring_rd_data),
      .hop_valid       (bf_hop_valid),
      .hop_hop         (bf_hop_hop),
      .hop_clip        (bf_hop_clip),
      .slot_info       (bf_slot_info),
      .sample_started  (bf_sample_start),
      .busy            (unit_busy[4])
  );

  brk_stft #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_stft (
      .clk           (clk),
      .rst_n         (rst_n),
      .hop_evt_valid (hop_evt_valid),
      .hop_evt_start (hop_evt_start),
      .hop_evt_cfg   (hop_evt_cfg),
      .bf_hop_valid  (bf_hop_valid),
      .bf_hop_hop    (bf_hop_hop),
      .bf_hop_clip   (bf_hop_clip),
      .bf_slot_info  (bf_slot_info),
      .ring_rd_en    (ring_rd_en),
      .ring_rd_addr  (ring_rd_addr),
      .ring_rd_data  (ring_rd_data),
      .read_done     (stft_read_done),
      .col_bin_valid (col_bin_valid),
      .col_bin_data  (col_bin_data),
      .col_bin_index (col_bin_index),
      .col_done_valid(col_done_valid),
      .col_info      (col_info),
      .col_rd_en     (col_rd_en),
      .col_rd_bank   (col_rd_bank),
      .col_rd_addr   (col_rd_addr),
      .col_rd_data   (col_rd_data),
      .col_release   (col_release),
      .busy          (unit_busy[5])
  );

  brk_feat #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_feat (
      .clk               (clk),
      .rst_n             (rst_n),
      .run_start         (run_start),
      .hop_evt_valid     (hop_evt_valid),
      .hop_evt_start     (hop_evt_start),
      .hop_evt_cfg       (hop_evt_cfg),
      .col_bin_valid     (col_bin_valid),
      .col_bin_data      (col_bin_data),
      .col_bin_index     (col_bin_index),
      .col_done_valid    (col_done_valid),
      .col_info          (col_info),
      .col_rd_en         (col_rd_en),
      .col_rd_bank       (col_rd_bank),
      .col_rd_addr       (col_rd_addr),
      .col_rd_data       (col_rd_data),
      .col_release       (col_release),
      .feat_valid        (feat_valid),
      .feat_data         (feat_data),
      .cen_valid         (cen_valid),
      .cen_slot          (cen_slot),
      .cen_gen           (cen_gen),
      .cen_value         (cen_value),
      .cen_done          (cen_done),
      .m_axis_spec_tvalid(m_axis_spec_tvalid),
      .m_axis_spec_tready(m_axis_spec_tready),
      .m_axis_spec_tdata (m_axis_spec_tdata),
      .m_axis_spec_tlast (m_axis_spec_tlast),
      .spec_drop         (spec_drop_event),
      .busy              (unit_busy[6])
  );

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
      .m_axis_evt_tvalid(m_axis_evt_tvalid),
      .m_axis_evt_tready(m_axis_evt_tready),
      .m_axis_evt_tdata (m_axis_evt_tdata),
      .m_axis_evt_tlast (m_axis_evt_tlast),
      .slot_state       (slot_event_state),
      .slot_held        (slot_held),
      .alarm_slots      (alarm_slots),
      .decisions_done   (decisions_done),
      .last_hop         (last_hop),
      .hop_done_event   (hop_done_event),
      .alarm_event      (alarm_event),
      .candidate_event  (candidate_event),
      .late_event       (late_event),
      .evt_drop         (evt_drop_event),
      .busy             (unit_busy[7])
  );

endmodule
