// Register file formal harness

module regs_formal #(
    parameter NUM_TX           = 1,
    parameter SAMPLES_PER_RAMP = 256,
    parameter NUM_SLOTS        = 2
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [            11:0] paddr,
    input wire                    psel,
    input wire                    penable,
    input wire                    pwrite,
    input wire [            31:0] pwdata,
    input wire [             3:0] pstrb,
    input wire [             2:0] pprot,
    input wire                    cfg_load,
    input wire [             7:0] unit_busy,
    input wire [            31:0] hop_number,
    input wire                    anchored,
    input wire [            31:0] last_hop,
    input wire [            11:0] err_event,
    input wire                    hop_done_event,
    input wire                    alarm_event,
    input wire                    candidate_event,
    input wire [   NUM_SLOTS-1:0] alarm_slots,
    input wire [26*NUM_SLOTS-1:0] track_table,
    input wire [ 3*NUM_SLOTS-1:0] slot_event_state
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  wire [                31:0] prdata;
  wire                        pready;
  wire                        pslverr;
  wire                        run;
  wire                        run_start;
  wire [                43:0] chirp_cfg;
  wire [       HOP_CFG_W-1:0] hop_cfg;
  wire                        irq;

  brk_regs #(
      .NUM_TX          (NUM_TX),
      .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
      .NUM_SLOTS       (NUM_SLOTS)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_paddr     (paddr),
      .s_apb_psel      (psel),
      .s_apb_penable   (penable),
      .s_apb_pwrite    (pwrite),
      .s_apb_pwdata    (pwdata),
      .s_apb_pstrb     (pstrb),
      .s_apb_pprot     (pprot),
      .s_apb_prdata    (prdata),
      .s_apb_pready    (pready),
      .s_apb_pslverr   (pslverr),
      .run             (run),
      .run_start       (run_start),
      .chirp_cfg       (chirp_cfg),
      .hop_cfg         (hop_cfg),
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

  // List the mapped word addresses from the register table
  function mapped_word;
    input [9:0] word;
    begin
      mapped_word = (word <= 10'd2) || (word >= 10'd4 && word <= 10'd11) ||
          (word >= 10'd16 && word < 10'd16 + NUM_ERR) || (word >= 10'd64 && word <= 10'd78) ||
          (word >= 10'd128 && word < 10'd128 + NUM_SLOTS) ||
          (word >= 10'd192 && word < 10'd192 + NUM_SLOTS);
    end
  endfunction

  wire        pipeline_busy = |unit_busy;
  wire        setup = psel & ~penable;
  wire        access = psel & penable;
  wire        fresh;
  wire        held;
  wire        write = access & pwrite & fresh;
  wire [ 3:0] irq_set = {|(err_event & ~(12'd1 << ERR_CLIP)), candidate_event, alarm_event, hop_done_event};
  wire [ 3:0] irq_clear = (write && paddr[11:2] == REG_IRQ_STATUS[11:2]) ? pwdata[3:0] & {4{pstrb[0]}} : 4'd0;
  wire        stop_write = write && paddr[11:2] == REG_CTRL[11:2] && pstrb[0] && !pwdata[0];
  wire [11:0] err_clear = (write && paddr[11:2] == REG_ERR_STATUS[11:2]) ?
      pwdata[11:0] & {{4{pstrb[1]}}, {8{pstrb[0]}}} : 12'd0;

  // Start in reset
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (!rst_n);

  // Keep one cycle of history
  reg                  past_run_reg;
  reg                  past_setup_reg;
  reg                  past_reset_sel_reg;
  reg                  past_held_reg;
  reg                  past_enable_reg;
  reg  [          3:0] past_irq_enable_reg;
  reg  [         11:0] past_addr_reg;
  reg                  past_pwrite_reg;
  reg  [         31:0] past_pwdata_reg;
  reg  [          3:0] past_pstrb_reg;
  reg                  past_load_reg;
  reg                  past_track_reg;
  reg  [         43:0] past_chirp_reg;
  reg  [HOP_CFG_W-1:0] past_hop_reg;
  reg  [         43:0] past_shadow_cc_reg;
  reg  [HOP_CFG_W-1:0] past_shadow_hc_reg;
  reg  [         43:0] past_shadow_cc_next;
  reg  [HOP_CFG_W-1:0] past_shadow_hc_next;
  reg  [          3:0] past_irq_set_reg;
  reg  [          3:0] past_irq_clear_reg;
  reg  [          3:0] past_irq_status_reg;
  reg  [         11:0] past_err_event_reg;
  reg  [         11:0] past_err_clear_reg;
  reg  [         11:0] past_err_status_reg;
  reg  [         15:0] past_count0_reg;

  always @(posedge clk) begin
    past_run_reg        <= rst_n;
    past_setup_reg      <= rst_n & setup;
    past_reset_sel_reg  <= ~rst_n & psel;
    past_held_reg       <= rst_n & held;
    past_enable_reg     <= u_regs.enable_reg;
    past_irq_enable_reg <= u_regs.irq_enable_reg;
    past_addr_reg       <= paddr;
    past_pwrite_reg     <= pwrite;
    past_pwdata_reg     <= pwdata;
    past_pstrb_reg      <= pstrb;
    past_load_reg       <= cfg_load;
    past_track_reg      <= u_regs.track_shadow;
    past_chirp_reg      <= chirp_cfg;
    past_hop_reg        <= hop_cfg;
    past_shadow_cc_reg  <= u_regs.shadow_cc_reg;
    past_shadow_hc_reg  <= u_regs.shadow_hc_reg;
    past_shadow_cc_next <= u_regs.shadow_cc_next;
    past_shadow_hc_next <= u_regs.shadow_hc_next;
    past_irq_set_reg    <= irq_set;
    past_irq_clear_reg  <= irq_clear;
    past_irq_status_reg <= u_regs.irq_status_reg;
    past_err_event_reg  <= err_event;
    past_err_clear_reg  <= err_clear;
    past_err_status_reg <= u_regs.err_status_reg;
    past_count0_reg     <= u_regs.g_count[0].count_reg;
  end

  // Drive APB as a requester does: an access phase follows its setup phase,
  // or is held through a reset, with the same address and direction. A write
  // also keeps its data and strobes, while a read may change them.
  assign fresh = past_setup_reg;
  assign held  = access & ~past_setup_reg;

  always @(*) begin
    if (!init_reg && access) begin
      assume ((past_setup_reg || past_reset_sel_reg) && paddr == past_addr_reg && pwrite == past_pwrite_reg &&
              (!pwrite || pwdata == past_pwdata_reg && pstrb == past_pstrb_reg));
    end
  end

  // Check the response, interrupt and error bits, and the active set
  always @(posedge clk) begin
    if (!init_reg) begin
      a_pready : assert (pready == rst_n);
      if (!rst_n) a_irq_reset : assert (!irq && !pslverr);
      if (rst_n && !access) a_pslverr_idle : assert (!pslverr);
      if (rst_n && access && fresh) a_pslverr_map : assert (pslverr == !mapped_word(paddr[11:2]));
      if (rst_n && access && !pwrite && !mapped_word(paddr[11:2])) a_unmapped_zero : assert (prdata == 32'd0);
      if (rst_n && access && !pwrite && paddr[11:2] == REG_STATUS[11:2]) a_anchored_running : assert (!prdata[2] || prdata[0]);
      if (rst_n && access && !pwrite && paddr[11:2] == REG_HOP[11:2] && !run && !run_start) a_hop_stopped : assert (prdata == 32'd0);

      // A transfer held through a reset fails with no data and no effect
      if (rst_n && held) a_held_error : assert (pslverr && prdata == 32'd0);
      if (rst_n && past_held_reg) begin
        a_held_no_write : assert (u_regs.shadow_cc_reg == past_shadow_cc_reg &&
                                  u_regs.shadow_hc_reg == past_shadow_hc_reg &&
                                  u_regs.enable_reg == past_enable_reg &&
                                  u_regs.irq_enable_reg == past_irq_enable_reg);
      end

      // Start in the first cycle with ENABLE set and the pipeline idle, unless cancelled there
      if (rst_n && u_regs.enable_reg && !run && !pipeline_busy && !stop_write) a_start_due : assert (run_start);
      if (rst_n && run_start) begin
        a_start_idle : assert (u_regs.enable_reg && !run && !pipeline_busy && !stop_write);
        a_start_set : assert (chirp_cfg == u_regs.shadow_cc_reg && hop_cfg == u_regs.shadow_hc_reg);
      end
      if (rst_n && access && fresh && !pwrite && paddr[11:2] == REG_STATUS[11:2]) begin
        a_status_running : assert (prdata[0] == (run || run_start));
        a_status_pending : assert (prdata[3] == (u_regs.enable_reg && !run && !run_start));
      end

      if (rst_n && past_run_reg) begin
        a_irq_set_wins : assert ((u_regs.irq_status_reg & past_irq_set_reg) == past_irq_set_reg);
        a_irq_step : assert (u_regs.irq_status_reg ==
                             ((past_irq_status_reg & ~past_irq_clear_reg) | past_irq_set_reg));
        a_err_set_wins : assert ((u_regs.err_status_reg & past_err_event_reg) == past_err_event_reg);
        a_err_step : assert (u_regs.err_status_reg ==
                             ((past_err_status_reg & ~past_err_clear_reg) | past_err_event_reg));
        if (past_err_clear_reg[0]) a_count_restart : assert (u_regs.g_count[0].count_reg == {15'd0, past_err_event_reg[0]});
        if (!past_err_clear_reg[0] && past_err_event_reg[0]) begin
          a_count_step : assert (u_regs.g_count[0].count_reg ==
                                 past_count0_reg + (past_count0_reg != 16'hFFFF));
        end
        if (past_track_reg) begin
          a_track_shadow : assert (chirp_cfg == past_shadow_cc_next && hop_cfg == past_shadow_hc_next);
        end else if (past_load_reg) begin
          a_load_shadow : assert (chirp_cfg == past_shadow_cc_reg && hop_cfg == past_shadow_hc_reg);
        end else begin
          a_active_held : assert (chirp_cfg == past_chirp_reg && hop_cfg == past_hop_reg);
        end
      end
    end
  end

endmodule
