// Hop-power accumulation miter

module power_miter #(
    parameter BIN_W = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire [     47:0] in_y,
    input wire             in_lane,
    input wire [BIN_W-1:0] in_bin,
    input wire             in_bank,
    input wire             in_fresh,
    input wire             in_last,
    input wire [     55:0] old_rd_data
);

  wire             gold_rd_en, gate_rd_en;
  wire             gold_rd_bank, gate_rd_bank;
  wire [BIN_W-1:0] gold_rd_addr, gate_rd_addr;
  wire             gold_wr_valid, gate_wr_valid;
  wire             gold_wr_bank, gate_wr_bank;
  wire [BIN_W-1:0] gold_wr_addr, gate_wr_addr;
  wire [     55:0] gold_wr_data, gate_wr_data;
  wire             gold_wr_last, gate_wr_last;
  wire             gold_busy, gate_busy;

  power_gold #(
      .BIN_W(BIN_W)
  ) gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_y       (in_y),
      .in_lane    (in_lane),
      .in_bin     (in_bin),
      .in_bank    (in_bank),
      .in_fresh   (in_fresh),
      .in_last    (in_last),
      .old_rd_en  (gold_rd_en),
      .old_rd_bank(gold_rd_bank),
      .old_rd_addr(gold_rd_addr),
      .old_rd_data(old_rd_data),
      .wr_valid   (gold_wr_valid),
      .wr_bank    (gold_wr_bank),
      .wr_addr    (gold_wr_addr),
      .wr_data    (gold_wr_data),
      .wr_last    (gold_wr_last),
      .busy       (gold_busy)
  );

  power_gate #(
      .BIN_W(BIN_W)
  ) gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_y       (in_y),
      .in_lane    (in_lane),
      .in_bin     (in_bin),
      .in_bank    (in_bank),
      .in_fresh   (in_fresh),
      .in_last    (in_last),
      .old_rd_en  (gate_rd_en),
      .old_rd_bank(gate_rd_bank),
      .old_rd_addr(gate_rd_addr),
      .old_rd_data(old_rd_data),
      .wr_valid   (gate_wr_valid),
      .wr_bank    (gate_wr_bank),
      .wr_addr    (gate_wr_addr),
      .wr_data    (gate_wr_data),
      .wr_last    (gate_wr_last),
      .busy       (gate_busy)
  );

  // Start in reset
  reg started = 1'b0;
  reg lane_a_before = 1'b0;

  always @(posedge clk) begin
    started       <= 1'b1;
    lane_a_before <= rst_n & in_valid & ~in_lane;
  end

  // Lane b of a bin comes in the cycle after its lane a, as the range FFT sends them
  always @(*) begin
    if (!started) assume (!rst_n);
    if (!rst_n) assume (!in_valid);
    if (in_valid && in_lane) assume (lane_a_before);
  end

  // Compare every output, and the fields of a read or write while it is valid
  always @(*) begin
    if (started) begin
      assert (gold_wr_valid == gate_wr_valid);
      assert (gold_rd_en == gate_rd_en);
      assert (gold_busy == gate_busy);
      if (gold_wr_valid) begin
        assert (gold_wr_bank == gate_wr_bank);
        assert (gold_wr_addr == gate_wr_addr);
        assert (gold_wr_data == gate_wr_data);
        assert (gold_wr_last == gate_wr_last);
      end
      if (gold_rd_en) begin
        assert (gold_rd_bank == gate_rd_bank);
        assert (gold_rd_addr == gate_rd_addr);
      end
    end
  end

endmodule
