// Bracken-RSP register file checker

`include "brk_widths.vh"

module brk_regs_checker #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [                         11:0] s_apb_paddr,
    input wire                                 s_apb_psel,
    input wire                                 s_apb_penable,
    input wire                                 s_apb_pwrite,
    input wire [                         31:0] s_apb_pwdata,
    input wire [                          3:0] s_apb_pstrb,
    input wire [                         31:0] s_apb_prdata,
    input wire                                 s_apb_pready,
    input wire                                 s_apb_pslverr,
    input wire                                 run,
    input wire                                 run_start,
    input wire                                 pipeline_busy,
    input wire [             `BRK_NUM_ERR-1:0] err_event,
    input wire [                         11:0] err_status,
    input wire [                          3:0] irq_set,
    input wire [                          3:0] irq_status,
    input wire [                          3:0] irq_enable,
    input wire                                 irq,
    input wire                                 enable,
    input wire [         `BRK_CHIRP_CFG_W-1:0] shadow_cc,
    input wire [`BRK_HOP_CFG_W(NUM_SLOTS)-1:0] shadow_hc
);

  `include "brk_defs.vh"

  // Sample the reset for the disable conditions. They read rst_n after the
  // clock edge, so without this an attempt that starts in a one-cycle reset
  // would run on.
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // APB response
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !irq)
  else $error("pready or irq high during reset");

  a_pready :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) s_apb_psel && s_apb_penable |-> s_apb_pready)
  else $error("wait state inserted");

  // Setup to access phase
  a_transfer_held :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      s_apb_psel && !s_apb_penable ##1 s_apb_psel && s_apb_penable |-> $stable(s_apb_paddr) &&
          $stable(s_apb_pwrite))
  else $error("APB address or direction changed between the setup and access phases");

  // The CTRL write is decoded in its setup phase, so a write must also hold
  // its data and strobes. A read gives pwdata no value and may change it.
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      s_apb_psel && !s_apb_penable && s_apb_pwrite ##1 s_apb_psel && s_apb_penable |-> $stable(s_apb_pwdata) &&
          $stable(s_apb_pstrb))
  else $error("APB write data or strobes changed between the setup and access phases");

  a_pslverr_phase :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) s_apb_pslverr |-> s_apb_psel && s_apb_penable)
  else $error("pslverr outside an access phase");

  // Held transfer. An access phase with no setup phase since the reset ended
  // completes in the first cycle after the reset, so these two leave in_reset
  // out of their disable condition and take the sampled rst_n instead, which
  // the disable condition reads only after the edge that releases the reset.
  logic setup_seen;

  always_ff @(posedge clk) setup_seen <= rst_n && s_apb_psel && !s_apb_penable;

  wire held_access = rst_n && s_apb_psel && s_apb_penable && !setup_seen;

  a_held_response :
  assert property (@(posedge clk) disable iff (!rst_n) held_access |-> s_apb_pslverr && s_apb_prdata == 32'd0)
  else $error("held access completed without pslverr or with read data");

  a_held_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) held_access |=> $stable(
      enable
  ) && $stable(
      shadow_cc
  ) && $stable(
      shadow_hc
  ) && $stable(
      irq_enable
  ) && (irq_status & $past(
      irq_status
  )) == $past(
      irq_status
  ) && (err_status & $past(
      err_status
  )) == $past(
      err_status
  ))
  else $error("held write to %h took effect", $past(s_apb_paddr));

  // Run control: run rises in the cycle after the start cycle
  a_run_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) run_start |-> !run ##1 run)
  else $error("run_start not in the cycle before the rise of run");

  a_run_rise :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) run && !$past(
      run
  ) && $past(
      rst_n
  ) |-> $past(
      run_start
  ))
  else $error("run rose without run_start");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) run_start |-> !pipeline_busy)
  else $error("run started while the pipeline was busy");

  // Run status of a read while the run is stopped
  localparam RUNNING = 0;
  localparam ANCHORED = 2;

  wire read_access = s_apb_psel && s_apb_penable && !s_apb_pwrite;

  a_anchored_running :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      read_access && s_apb_paddr[11:2] == REG_STATUS[11:2] |-> !s_apb_prdata[ANCHORED] || s_apb_prdata[RUNNING])
  else $error("STATUS read %h has ANCHORED without RUNNING", $sampled(s_apb_prdata));

  a_hop_stopped :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      read_access && s_apb_paddr[11:2] == REG_HOP[11:2] && !run && !run_start |-> s_apb_prdata == 32'd0)
  else $error("HOP reads %0d while the run is stopped", $sampled(s_apb_prdata));

  // Hardware sets win over W1C clears
  a_err_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) |err_event |=> (err_status & $past(
      err_event
  )) == $past(
      err_event
  ))
  else $error("error event %h lost", $past(err_event));

  a_irq_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) |irq_set |=> (irq_status & $past(
      irq_set
  )) == $past(
      irq_set
  ))
  else $error("interrupt set %h lost", $past(irq_set));

  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n || in_reset) $past(
      rst_n
  ) |-> irq == |($past(
      irq_status
  ) & $past(
      irq_enable
  )))
  else $error("irq does not follow IRQ_STATUS and IRQ_ENABLE by one cycle");

endmodule

bind brk_regs brk_regs_checker #(
    .NUM_TX          (NUM_TX),
    .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
    .NUM_SLOTS       (NUM_SLOTS)
) u_brk_regs_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .run          (run),
    .run_start    (run_start),
    .pipeline_busy(pipeline_busy),
    .err_event    (err_event),
    .err_status   (err_status_reg),
    .irq_set      (irq_set),
    .irq_status   (irq_status_reg),
    .irq_enable   (irq_enable_reg),
    .irq          (irq),
    .enable       (enable_reg),
    .shadow_cc    (shadow_cc_reg),
    .shadow_hc    (shadow_hc_reg)
);
