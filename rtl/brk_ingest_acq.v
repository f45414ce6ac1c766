// Bracken-RSP ingest chirp banks

`include "brk_widths.vh"

module brk_ingest_acq #(
    parameter NUM_TX           = 2,
    parameter SAMPLES_PER_RAMP = 512,
    parameter NUM_SLOTS        = 8
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       write,
    input  wire                                       write_bank,
    input  wire [       $clog2(SAMPLES_PER_RAMP)-1:0] write_addr,
    input  wire                                       write_first,
    input  wire                                       write_last,
    input  wire [                `BRK_ADC_DATA_W-1:0] adc_data,
    input  wire                                       rd_en,
    input  wire                                       rd_bank,
    input  wire [       $clog2(SAMPLES_PER_RAMP)-1:0] rd_addr,
    output wire [                `BRK_ADC_DATA_W-1:0] rd_data,
    output wire [8*(12+$clog2(SAMPLES_PER_RAMP))-1:0] bank_sum,
    output wire [                                7:0] bank_clip,
    output wire                                       clip_event
);

  `include "brk_defs.vh"
  `include "brk_params.vh"

  localparam SUM_W = ADC_W + LOG2_N;
  localparam LANES = 4;
  localparam signed [ADC_W-1:0] ADC_MIN = -(1 << (ADC_W - 1));
  localparam signed [ADC_W-1:0] ADC_MAX = (1 << (ADC_W - 1)) - 1;

  reg                     write_reg;
  reg                     write_bank_reg;
  reg        [LOG2_N-1:0] write_addr_reg;
  reg                     write_first_reg;
  reg                     write_last_reg;
  reg        [      47:0] data_reg;
  reg signed [ SUM_W-1:0] sum_reg         [0:2*LANES-1];
  reg        [ LANES-1:0] clip_reg        [        0:1];
  reg                     clip_event_reg;
  reg                     rd_bank_d1_reg;
  reg                     rd_bank_d2_reg;
  wire       [      47:0] ram_rd_data     [        0:1];

  // Register the sample set on its way into the bank
  always @(posedge clk) begin
    if (!rst_n) begin
      write_reg       <= 1'b0;
      write_bank_reg  <= 1'b0;
      write_addr_reg  <= {LOG2_N{1'b0}};
      write_first_reg <= 1'b0;
      write_last_reg  <= 1'b0;
      data_reg        <= 48'd0;
    end else begin
      write_reg       <= write;
      write_bank_reg  <= write_bank;
      write_addr_reg  <= write_addr;
      write_first_reg <= write_first;
      write_last_reg  <= write_last;
      if (write) data_reg <= adc_data;
    end
  end

  // Find clipped lanes of this sample set
  reg     [LANES-1:0] clip_now;
  reg     [LANES-1:0] clip_after;
  integer             lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      clip_now[lane] = ($signed(data_reg[ADC_W*lane+:ADC_W]) == ADC_MIN) ||
          ($signed(data_reg[ADC_W*lane+:ADC_W]) == ADC_MAX);
    end
    clip_after = (write_first_reg ? {LANES{1'b0}} : clip_reg[write_bank_reg]) | clip_now;
  end

  // Accumulate the lane sums and clip flags of the bank
  always @(posedge clk) begin
    if (!rst_n) begin
      clip_reg[0]    <= {LANES{1'b0}};
      clip_reg[1]    <= {LANES{1'b0}};
      clip_event_reg <= 1'b0;
    end else begin
      if (write_reg) clip_reg[write_bank_reg] <= clip_after;
      clip_event_reg <= write_reg & write_last_reg & (|clip_after);
    end
  end

  genvar sum_bank;
  genvar sum_lane;
  generate
    for (sum_bank = 0; sum_bank < 2; sum_bank = sum_bank + 1) begin : g_sum_bank
      for (sum_lane = 0; sum_lane < LANES; sum_lane = sum_lane + 1) begin : g_sum_lane
        localparam SUM_INDEX = LANES * sum_bank + sum_lane;
        wire signed [SUM_W-1:0] lane_sample = $signed(
            {{(SUM_W - ADC_W) {data_reg[ADC_W*sum_lane+ADC_W-1]}}, data_reg[ADC_W*sum_lane+:ADC_W]}
        );
        wire signed [SUM_W-1:0] lane_total = sum_reg[SUM_INDEX] + lane_sample;

        // Choose the first sample after the adder, so the select does not wait
        // in front of the carry chain
        always @(posedge clk) begin
          if (!rst_n) sum_reg[SUM_INDEX] <= {SUM_W{1'b0}};
          else if (write_reg && (write_bank_reg == sum_bank))
            sum_reg[SUM_INDEX] <= write_first_reg ? lane_sample : lane_total;
        end
      end
    end
  endgenerate

  // Chirp banks, one acquisition writer and the read-out reader
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire bank_write = write_reg & (write_bank_reg == bank);
      wire bank_read = rd_en & (rd_bank == bank);

      brk_ram_1p #(
          .DEPTH(SAMPLES_PER_RAMP),
          .WIDTH(4 * ADC_W)
      ) u_bank_ram (
          .clk    (clk),
          .en     (bank_write | bank_read),
          .we     (bank_write),
          .addr   (bank_write ? write_addr_reg : rd_addr),
          .wr_data(data_reg),
          .rd_data(ram_rd_data[bank])
      );
    end
  endgenerate

  // Select the bank of the read two cycles ago
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_bank_d1_reg <= 1'b0;
      rd_bank_d2_reg <= 1'b0;
    end else begin
      rd_bank_d1_reg <= rd_bank;
      rd_bank_d2_reg <= rd_bank_d1_reg;
    end
  end

  assign rd_data = rd_bank_d2_reg ? ram_rd_data[1] : ram_rd_data[0];

  genvar sum_index;
  generate
    for (sum_index = 0; sum_index < 2 * LANES; sum_index = sum_index + 1) begin : g_sum
      assign bank_sum[SUM_W*sum_index+:SUM_W] = $unsigned(sum_reg[sum_index]);
    end
  endgenerate

  assign bank_clip  = {clip_reg[1], clip_reg[0]};
  assign clip_event = clip_event_reg;

endmodule
