// Port protocol and ring checker for brk_rsp

`timescale 1ns / 1ps

module brk_rsp_sva #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          s_apb_psel,
    input wire                          s_apb_penable,
    input wire                          s_apb_pready,
    input wire                          s_apb_pslverr,
    input wire [31:0]                   s_apb_prdata,
    input wire                          m_axis_evt_tvalid,
    input wire                          m_axis_evt_tready,
    input wire [63:0]                   m_axis_evt_tdata,
    input wire                          m_axis_evt_tlast,
    input wire                          m_axis_spec_tvalid,
    input wire                          m_axis_spec_tready,
    input wire [31:0]                   m_axis_spec_tdata,
    input wire                          m_axis_spec_tlast,
    input wire                          irq,
    input wire                          obs_ring_valid,
    input wire [$clog2(NUM_SLOTS)+6:0]  obs_ring_addr
);

  localparam SLOT_W = $clog2(NUM_SLOTS);

  // Outputs held low in reset
  a_reset_quiet: assert property (@(posedge clk)
      !rst_n |-> !m_axis_evt_tvalid && !m_axis_spec_tvalid && !s_apb_pready && !irq)
    else $error("output active while rst_n is low: evt %b spec %b pready %b irq %b",
                m_axis_evt_tvalid, m_axis_spec_tvalid, s_apb_pready, irq);

  // Known control outputs outside reset
  a_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({m_axis_evt_tvalid, m_axis_spec_tvalid, irq, s_apb_pready}))
    else $error("control output unknown");

  // APB access phase without wait states. The reset is a sampled term, not
  // a disable condition, because an access phase held through the release
  // completes in the first cycle after it and a disable would read the new
  // rst_n in the last reset cycle.
  a_apb_ready: assert property (@(posedge clk)
      rst_n && s_apb_psel && s_apb_penable |-> s_apb_pready && !$isunknown({s_apb_prdata, s_apb_pslverr}))
    else $error("APB access phase without pready");

  // Sample the reset for the two-cycle rules. Their disable condition reads
  // rst_n after the clock edge, so without this an attempt that spans a
  // one-cycle reset would run on.
  logic in_reset;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // AXI-Stream holding rules
  a_evt_hold: assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      m_axis_evt_tvalid && !m_axis_evt_tready |=>
      m_axis_evt_tvalid && $stable(m_axis_evt_tdata) && $stable(m_axis_evt_tlast))
    else $error("record beat changed while stalled");

  a_spec_hold: assert property (@(posedge clk) disable iff (!rst_n || in_reset)
      m_axis_spec_tvalid && !m_axis_spec_tready |=>
      m_axis_spec_tvalid && $stable(m_axis_spec_tdata) && $stable(m_axis_spec_tlast))
    else $error("column beat changed while stalled");

  // Count beats to place tlast
  reg [1:0] evt_beat;
  reg [7:0] spec_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_beat  <= 2'd0;
      spec_beat <= 8'd0;
    end else begin
      if (m_axis_evt_tvalid && m_axis_evt_tready)
        evt_beat <= evt_beat + 2'd1;
      if (m_axis_spec_tvalid && m_axis_spec_tready)
        spec_beat <= (spec_beat == 8'd129) ? 8'd0 : spec_beat + 8'd1;
    end
  end

  a_evt_last: assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_evt_tvalid |-> m_axis_evt_tlast == (evt_beat == 2'd3))
    else $error("record tlast not on beat 3");

  a_spec_last: assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_spec_tvalid |-> m_axis_spec_tlast == (spec_beat == 8'd129))
    else $error("column tlast not on beat 129");

  // Track ring rounds: every slot once per slow-time sample
  wire [SLOT_W-1:0]  ring_slot  = obs_ring_addr[SLOT_W+6:7];
  wire [6:0]         ring_index = obs_ring_addr[6:0];
  reg  [NUM_SLOTS-1:0] round_mask;
  reg  [6:0]         round_index;
  reg  [6:0]         last_index;
  reg                have_last;
  wire               round_open = |round_mask;
  wire [NUM_SLOTS-1:0] slot_bit = {{(NUM_SLOTS-1){1'b0}}, 1'b1} << ring_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      round_mask  <= {NUM_SLOTS{1'b0}};
      round_index <= 7'd0;
      last_index  <= 7'd0;
      have_last   <= 1'b0;
    end else if (obs_ring_valid) begin
      if ((round_mask | slot_bit) == {NUM_SLOTS{1'b1}}) begin
        round_mask <= {NUM_SLOTS{1'b0}};
        last_index <= ring_index;
        have_last  <= 1'b1;
      end else begin
        round_mask <= round_mask | slot_bit;
      end
      round_index <= ring_index;
    end
  end

  a_ring_same_round: assert property (@(posedge clk) disable iff (!rst_n)
      obs_ring_valid && round_open |-> ring_index == round_index && !(round_mask & slot_bit))
    else $error("ring write out of round: slot %0d index %0d", ring_slot, ring_index);

  // A new run starts its rings again at index 0
  a_ring_next_sample: assert property (@(posedge clk) disable iff (!rst_n)
      obs_ring_valid && !round_open && have_last |->
      ring_index == last_index + 7'd1 || ring_index == 7'd0)
    else $error("ring sample skipped or repeated: index %0d after %0d", ring_index, last_index);

  a_ring_slot: assert property (@(posedge clk) disable iff (!rst_n)
      obs_ring_valid |-> ring_slot < NUM_SLOTS)
    else $error("ring write to slot %0d", ring_slot);

  // Cover the interesting stream states
  c_evt_stall: cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_evt_tvalid && !m_axis_evt_tready);
  c_spec_stall: cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_spec_tvalid && !m_axis_spec_tready);
  c_irq: cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

endmodule

bind brk_rsp brk_rsp_sva #(
    .NUM_TX(NUM_TX),
    .SAMPLES_PER_RAMP(SAMPLES_PER_RAMP),
    .NUM_SLOTS(NUM_SLOTS)
) u_brk_rsp_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .s_apb_prdata(s_apb_prdata),
    .m_axis_evt_tvalid(m_axis_evt_tvalid),
    .m_axis_evt_tready(m_axis_evt_tready),
    .m_axis_evt_tdata(m_axis_evt_tdata),
    .m_axis_evt_tlast(m_axis_evt_tlast),
    .m_axis_spec_tvalid(m_axis_spec_tvalid),
    .m_axis_spec_tready(m_axis_spec_tready),
    .m_axis_spec_tdata(m_axis_spec_tdata),
    .m_axis_spec_tlast(m_axis_spec_tlast),
    .irq(irq),
    .obs_ring_valid(u_bf.u_bf_checker.obs_ring_valid),
    .obs_ring_addr(u_bf.u_bf_checker.obs_ring_addr)
);
