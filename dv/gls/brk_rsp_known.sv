// Known control outputs after reset

`timescale 1ns / 1ps

module brk_rsp_known (
    input wire clk,
    input wire rst_n,
    input wire s_apb_pready,
    input wire s_apb_pslverr,
    input wire m_axis_evt_tvalid,
    input wire m_axis_evt_tlast,
    input wire m_axis_spec_tvalid,
    input wire m_axis_spec_tlast,
    input wire irq
);

  localparam NUM_OUTPUTS = 7;
  localparam SHOW = 8;

  wire [NUM_OUTPUTS-1:0] outputs = {
    irq, m_axis_spec_tlast, m_axis_spec_tvalid, m_axis_evt_tlast, m_axis_evt_tvalid,
    s_apb_pslverr, s_apb_pready
  };

  string names[NUM_OUTPUTS] = '{
      "s_apb_pready", "s_apb_pslverr", "m_axis_evt_tvalid", "m_axis_evt_tlast",
      "m_axis_spec_tvalid", "m_axis_spec_tlast", "irq"
  };

  longint edges = 0;
  longint reset_edges = 0;
  longint released_cycles = 0;
  longint unknown_cycles[NUM_OUTPUTS];
  longint known_after[NUM_OUTPUTS];
  int     releases = 0;
  bit     in_reset = 1'b1;

  initial begin
    for (int i = 0; i < NUM_OUTPUTS; i++) begin
      unknown_cycles[i] = 0;
      known_after[i] = -1;
    end
  end

  // Count edges, and the reset edges of the power-on reset
  always @(posedge clk) begin
    edges <= edges + 1;
    if (rst_n !== 1'b1 && releases == 0) reset_edges <= reset_edges + 1;
  end

  // Sample each cycle in its middle, after the outputs have settled
  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      in_reset = 1'b1;
      for (int i = 0; i < NUM_OUTPUTS; i++)
        if (releases == 0 && known_after[i] < 0 && !$isunknown(outputs[i]))
          known_after[i] = reset_edges;
    end else begin
      if (in_reset) begin
        releases++;
        $display("gls: reset %0d released after edge %0d, control outputs %b", releases, edges,
                 outputs);
      end
      in_reset = 1'b0;
      released_cycles++;
      for (int i = 0; i < NUM_OUTPUTS; i++)
        if ($isunknown(outputs[i])) begin
          unknown_cycles[i]++;
          if (unknown_cycles[i] <= SHOW)
            $error("%s is %b after edge %0d, %0d cycles out of reset", names[i], outputs[i], edges,
                   released_cycles);
        end
    end
  end

  // Summarize at the end of the run
  final begin
    int failed;
    failed = 0;
    for (int i = 0; i < NUM_OUTPUTS; i++) begin
      $display("gls: %s unknown in %0d of %0d cycles out of reset, known from reset edge %0d",
               names[i], unknown_cycles[i], released_cycles, known_after[i]);
      if (unknown_cycles[i] > 0) failed++;
    end
    if (released_cycles == 0) $display("gls: ERROR: reset never released");
    else if (failed > 0) $display("gls: ERROR: %0d control outputs unknown out of reset", failed);
    else $display("gls: every control output known in all %0d cycles out of reset", released_cycles);
  end

endmodule
