// One-port RAM. Arrays of up to 4,096 bits are built from flops, and larger
// ones are tiled in depth and width over a single ASAP7 macro shape picked at
// elaboration. Read data appears the cycle after the read and holds through
// idle cycles and writes until the next read.

module lk_ram_1p
  import lk_ram_shape_pkg::*;
#(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 32,
    // Raise to trade bits for fewer, larger macros
    parameter int MACRO_CHARGE_BITS = 1024
) (
    input logic i_clk,
    input logic i_en,
    input logic i_we,
    input logic [$clog2(DEPTH)-1:0] i_addr,
    input logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int FLOP_LIMIT_BITS = 4096;

  // Each macro is charged MACRO_CHARGE_BITS on top of its own bits for
  // periphery and halo. Without it the pure bit count prefers dozens of narrow
  // macros, for example sixty 512x8 for a 1024x240 array instead of four
  // 256x256. One kilobit still tiles a 1024x75 array onto twenty 512x8, which
  // the router cannot take many times over, so crowded units pass more.

  // Macro shapes
  localparam int NUM_SHAPES = 15;
  localparam int SHAPE_FAKERAM7_128X64 = 0;
  localparam int SHAPE_FAKERAM7_2048X39 = 1;
  localparam int SHAPE_FAKERAM7_256X256 = 2;
  localparam int SHAPE_FAKERAM7_256X32 = 3;
  localparam int SHAPE_FAKERAM7_256X34 = 4;
  localparam int SHAPE_FAKERAM7_64X21 = 5;
  localparam int SHAPE_FAKERAM7_64X25 = 6;
  localparam int SHAPE_FAKERAM7_64X256 = 7;
  localparam int SHAPE_FAKERAM7_64X28 = 8;
  localparam int SHAPE_FAKERAM_256X128 = 9;
  localparam int SHAPE_FAKERAM_256X64 = 10;
  localparam int SHAPE_FAKERAM_32X46 = 11;
  localparam int SHAPE_FAKERAM_512X8 = 12;
  localparam int SHAPE_FAKERAM_64X20 = 13;
  localparam int SHAPE_FAKERAM_64X22 = 14;

  localparam shape_table_t SHAPES = '{
      SHAPE_FAKERAM7_128X64: '{depth: 128, width: 64},
      SHAPE_FAKERAM7_2048X39: '{depth: 2048, width: 39},
      SHAPE_FAKERAM7_256X256: '{depth: 256, width: 256},
      SHAPE_FAKERAM7_256X32: '{depth: 256, width: 32},
      SHAPE_FAKERAM7_256X34: '{depth: 256, width: 34},
      SHAPE_FAKERAM7_64X21: '{depth: 64, width: 21},
      SHAPE_FAKERAM7_64X25: '{depth: 64, width: 25},
      SHAPE_FAKERAM7_64X256: '{depth: 64, width: 256},
      SHAPE_FAKERAM7_64X28: '{depth: 64, width: 28},
      SHAPE_FAKERAM_256X128: '{depth: 256, width: 128},
      SHAPE_FAKERAM_256X64: '{depth: 256, width: 64},
      SHAPE_FAKERAM_32X46: '{depth: 32, width: 46},
      SHAPE_FAKERAM_512X8: '{depth: 512, width: 8},
      SHAPE_FAKERAM_64X20: '{depth: 64, width: 20},
      SHAPE_FAKERAM_64X22: '{depth: 64, width: 22},
      default: '0
  };

  if (DEPTH < 2) begin : g_bad_depth
    $error("lk_ram_1p needs DEPTH of at least 2");
  end

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        o_rdata <= mem[i_addr];
      end
    end

  end else begin : g_macros
    localparam int SHAPE = pick_shape(SHAPES, NUM_SHAPES, DEPTH, WIDTH, MACRO_CHARGE_BITS);
    localparam int MACRO_DEPTH = SHAPES[SHAPE].depth;
    localparam int MACRO_WIDTH = SHAPES[SHAPE].width;
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROWS = tiles(DEPTH, MACRO_DEPTH);
    localparam int COLS = tiles(WIDTH, MACRO_WIDTH);
    localparam int PAD_WIDTH = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [ROWS-1:0] row_ce;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [ROWS-1:0][PAD_WIDTH-1:0] row_rdata;
    logic [PAD_WIDTH-1:0] rdata_pad;

    assign wdata_pad = PAD_WIDTH'(i_wdata);

    // Row select
    if (ROWS == 1) begin : g_one_row
      assign macro_addr = MACRO_ADDR_WIDTH'(i_addr);
      assign row_ce = i_en;
      assign rdata_pad = row_rdata[0];
    end else begin : g_rows
      localparam int ROW_WIDTH = ADDR_WIDTH - MACRO_ADDR_WIDTH;

      logic [ROW_WIDTH-1:0] row;
      logic [ROW_WIDTH-1:0] read_row_r;

      assign macro_addr = i_addr[MACRO_ADDR_WIDTH-1:0];
      assign row = i_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

      for (genvar r = 0; r < ROWS; r++) begin : g_row_ce
        assign row_ce[r] = i_en && (row == ROW_WIDTH'(r));
      end

      // The row of the last read picks the output, so writes to other rows
      // leave it alone like the macros themselves do.
      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          read_row_r <= row;
        end
      end

      assign rdata_pad = row_rdata[read_row_r];
    end

    assign o_rdata = rdata_pad[WIDTH-1:0];

    if (PAD_WIDTH > WIDTH) begin : g_pad
      logic unused_rdata_pad;
      assign unused_rdata_pad = ^rdata_pad[PAD_WIDTH-1:WIDTH];
    end

    // Macro tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (SHAPE)
          SHAPE_FAKERAM7_128X64: begin : g_fakeram7_128x64
            fakeram7_128x64 u_macro (
                .clk(i_clk),
                .ce_in(row_ce[r]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKERAM7_2048X39: begin : g_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
                .clk(i_clk),
                .ce_in(row_ce[r]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKERAM7_256X256: begin : g_fakeram7_256x256
            fakeram7_256x256 u_macro (
                .clk(i_clk),
                .ce_in(row_ce[r]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKERAM7_256X32: begin : g_fakeram7_256x32
            fakeram7_256x32 u_macro (
                .clk(i_clk),
                .ce_in(row_ce[r]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKERAM7_256X34: begin : g_fakeram7_256x34
            fakeram7_256x34 u_macro (
                .clk(i_clk),
                .ce_in(row_ce[r]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKERAM7_64X21: begin : g_fakeram7_64x21
            fakeram7_64x21 u_macro (
                .clk(i_clk),
                .ce_in(row_ce[r]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKERAM7_64X25: begin : g_fakeram7_64x25
            fakeram7_64x25 u_macro (
                .clk(i_clk),
                .ce_in(row_ce[r]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKERAM7_64X256: begin : g_fakeram7_64x256
            fakeram7_64x256 u_macro (
                .clk(i_clk),
                .ce_in(row_ce[r]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKERAM7_64X28: begin : g_fakeram7_64x28
            fakeram7_64x28 u_macro (
                .clk(i_clk),
                .ce_in(row_ce[r]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKERAM_256X128: begin : g_fakeram_256x128
            fakeram_256x128 u_macro (
                .clk(i_clk),
                .ce_in(row_ce[r]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKERAM_256X64: begin : g_fakeram_256x64
            fakeram_256x64 u_macro (
                .clk(i_clk),
                .ce_in(row_ce[r]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKERAM_32X46: begin : g_fakeram_32x46
            fakeram_32x46 u_macro (
                .clk(i_clk),
                .ce_in(row_ce[r]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKERAM_512X8: begin : g_fakeram_512x8
            fakeram_512x8 u_macro (
                .clk(i_clk),
                .ce_in(row_ce[r]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKERAM_64X20: begin : g_fakeram_64x20
            fakeram_64x20 u_macro (
                .clk(i_clk),
                .ce_in(row_ce[r]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKERAM_64X22: begin : g_fakeram_64x22
            fakeram_64x22 u_macro (
                .clk(i_clk),
                .ce_in(row_ce[r]),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          default:
          begin : g_no_shape
            $error("lk_ram_1p: no macro shape %0d", SHAPE);
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  a_we_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown(i_we))
  else $error("lk_ram_1p: write enable unknown during an access");

  a_addr_in_range :
  assert property (@(posedge i_clk) i_en |-> !$isunknown(i_addr) && (int'(i_addr) < DEPTH))
  else $error("lk_ram_1p: address %0d out of range for DEPTH %0d", i_addr, DEPTH);
`endif

endmodule
