// Bracken-RSP one-port RAM wrapper

module brk_ram_1p #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wr_data,
    output reg  [        WIDTH-1:0] rd_data
);

  localparam AW = $clog2(DEPTH);
  localparam FLOP_LIMIT = 4096;

`ifdef BRK_MACROS
  localparam MACROS_ON = 1;
`else
  localparam MACROS_ON = 0;
`endif
  localparam USE_MACRO = MACROS_ON && (DEPTH * WIDTH >= FLOP_LIMIT);

  // Macro kinds
  localparam KIND_256X64 = 0;
  localparam KIND_256X32 = 1;
  localparam KIND_128X64 = 2;
  localparam KIND_2048X39 = 3;
  localparam KIND_32X46 = 4;
  localparam KIND_256X34 = 5;
  localparam NUM_KINDS = KIND_256X34 + 1;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        KIND_256X64:  kind_depth = 256;
        KIND_256X32:  kind_depth = 256;
        KIND_128X64:  kind_depth = 128;
        KIND_2048X39: kind_depth = 2048;
        KIND_32X46:   kind_depth = 32;
        default:      kind_depth = 256;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        KIND_256X64:  kind_width = 64;
        KIND_256X32:  kind_width = 32;
        KIND_128X64:  kind_width = 64;
        KIND_2048X39: kind_width = 39;
        KIND_32X46:   kind_width = 46;
        default:      kind_width = 34;
      endcase
    end
  endfunction

  // Footprint in square microns with the 2 um placement halo on every side
  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        KIND_256X64:  kind_area = 953;
        KIND_256X32:  kind_area = 569;
        KIND_128X64:  kind_area = 530;
        KIND_2048X39: kind_area = 4151;
        KIND_32X46:   kind_area = 153;
        default:      kind_area = 595;
      endcase
    end
  endfunction

  // Pick the kind whose tiling takes the least area
  function integer best_kind;
    input integer depth;
    input integer width;
    integer kind;
    integer cost;
    integer best_cost;
    begin
      best_kind = 0;
      best_cost = 0;
      for (kind = 0; kind < NUM_KINDS; kind = kind + 1) begin
        cost = ((depth + kind_depth(kind) - 1) / kind_depth(kind)) *
            ((width + kind_width(kind) - 1) / kind_width(kind)) * kind_area(kind);
        if (kind == 0 || cost < best_cost) begin
          best_kind = kind;
          best_cost = cost;
        end
      end
    end
  endfunction

  generate
    if (USE_MACRO) begin : g_macro

      localparam KIND = best_kind(DEPTH, WIDTH);
      localparam MD = kind_depth(KIND);
      localparam MW = kind_width(KIND);
      localparam MAW = $clog2(MD);
      localparam ROWS = (DEPTH + MD - 1) / MD;
      localparam COLS = (WIDTH + MW - 1) / MW;
      localparam RW = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PW = MAW + RW;
      localparam LW = COLS * MW;

      wire [   PW+AW-1:0] addr_wide;
      wire [      PW-1:0] addr_pad;
      wire [     MAW-1:0] word;
      wire [      RW-1:0] row;
      wire [LW+WIDTH-1:0] data_pad;
      wire [      LW-1:0] line_in;
      wire [ ROWS*LW-1:0] tile_out;
      wire [      LW-1:0] line_out;
      reg  [      RW-1:0] row_reg;
      reg                 rd_en_reg;

      assign addr_wide = {{PW{1'b0}}, addr};
      assign addr_pad  = addr_wide[PW-1:0];
      assign word      = addr_pad[MAW-1:0];
      assign row       = addr_pad[PW-1:MAW];
      assign data_pad  = {{LW{1'b0}}, wr_data};
      assign line_in   = data_pad[LW-1:0];
      // Read zeros past the last row. A row count that is not a power of two
      // leaves row indices with no macro behind them, which simulation would
      // read as unknown and synthesis as any value.
      if ((ROWS & (ROWS - 1)) == 0) begin : g_rows_full
        assign line_out = tile_out[row_reg*LW+:LW];
      end else begin : g_rows_padded
        wire [(1<<RW)*LW-1:0] tile_padded;
        assign tile_padded = {{((1 << RW) - ROWS) * LW{1'b0}}, tile_out};
        assign line_out = tile_padded[row_reg*LW+:LW];
      end

      // Row select and output register
      always @(posedge clk) begin
        rd_en_reg <= en & ~we;
        if (en & ~we) row_reg <= row;
        if (rd_en_reg) rd_data <= line_out[WIDTH-1:0];
      end

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire ce;
        assign ce = en & (row == r);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [MW-1:0] wd;
          wire [MW-1:0] rd;
          assign wd = line_in[c*MW+:MW];
          assign tile_out[(r*COLS+c)*MW+:MW] = rd;
          if (KIND == KIND_256X64) begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end else if (KIND == KIND_256X32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end else if (KIND == KIND_128X64) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end else if (KIND == KIND_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end else if (KIND == KIND_32X46) begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end else begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(word),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        end
      end

    end else begin : g_model

      reg [WIDTH-1:0] mem           [0:DEPTH-1];
      reg [WIDTH-1:0] array_out_reg;
      reg             rd_en_reg;

      // Array access
      always @(posedge clk) begin
        rd_en_reg <= en & ~we;
        if (en & we) mem[addr] <= wr_data;
        if (en & ~we) array_out_reg <= mem[addr];
        if (rd_en_reg) rd_data <= array_out_reg;
      end

    end
  endgenerate

endmodule
