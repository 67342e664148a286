// One-read one-write register file with a bit write mask. Arrays of up to
// 4,096 bits are built from flops, and larger ones are tiled over a single
// ASAP7 register-file shape picked at elaboration. Read data appears the
// cycle after the read and holds until the next read. A read in the cycle of
// a write to the same word returns the old word.

module lk_rf_1r1w
  import lk_ram_shape_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    // Raise to trade bits for fewer, larger macros
    parameter int MACRO_CHARGE_BITS = 1024
) (
    input logic i_clk,
    input logic i_rd_en,
    input logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [WIDTH-1:0] o_rd_data,
    input logic i_wr_en,
    input logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input logic [WIDTH-1:0] i_wr_mask,
    input logic [WIDTH-1:0] i_wr_data
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int FLOP_LIMIT_BITS = 4096;

  // Macro shapes, chosen by the same cost rule as lk_ram_1p
  localparam int NUM_SHAPES = 3;
  localparam int SHAPE_FAKEREGFILE_128X64 = 0;
  localparam int SHAPE_FAKEREGFILE_32X46 = 1;
  localparam int SHAPE_FAKEREGFILE_64X64 = 2;

  localparam shape_table_t SHAPES = '{
      SHAPE_FAKEREGFILE_128X64: '{depth: 128, width: 64},
      SHAPE_FAKEREGFILE_32X46: '{depth: 32, width: 46},
      SHAPE_FAKEREGFILE_64X64: '{depth: 64, width: 64},
      default: '0
  };

  if (DEPTH < 2) begin : g_bad_depth
    $error("lk_rf_1r1w needs DEPTH of at least 2");
  end

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem[i_wr_addr] <= (mem[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
      end
      if (i_rd_en) begin
        o_rd_data <= mem[i_rd_addr];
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

    logic [MACRO_ADDR_WIDTH-1:0] macro_rd_addr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_wr_addr;
    logic [ROWS-1:0] row_ren;
    logic [ROWS-1:0] row_wen;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] wmask_pad;
    logic [ROWS-1:0][PAD_WIDTH-1:0] row_rdata;
    logic [PAD_WIDTH-1:0] rdata_pad;

    assign wdata_pad = PAD_WIDTH'(i_wr_data);
    assign wmask_pad = PAD_WIDTH'(i_wr_mask);

    // Row select
    if (ROWS == 1) begin : g_one_row
      assign macro_rd_addr = MACRO_ADDR_WIDTH'(i_rd_addr);
      assign macro_wr_addr = MACRO_ADDR_WIDTH'(i_wr_addr);
      assign row_ren = i_rd_en;
      assign row_wen = i_wr_en;
      assign rdata_pad = row_rdata[0];
    end else begin : g_rows
      localparam int ROW_WIDTH = ADDR_WIDTH - MACRO_ADDR_WIDTH;

      logic [ROW_WIDTH-1:0] rd_row;
      logic [ROW_WIDTH-1:0] wr_row;
      logic [ROW_WIDTH-1:0] read_row_r;

      assign macro_rd_addr = i_rd_addr[MACRO_ADDR_WIDTH-1:0];
      assign macro_wr_addr = i_wr_addr[MACRO_ADDR_WIDTH-1:0];
      assign rd_row = i_rd_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign wr_row = i_wr_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

      for (genvar r = 0; r < ROWS; r++) begin : g_row_en
        assign row_ren[r] = i_rd_en && (rd_row == ROW_WIDTH'(r));
        assign row_wen[r] = i_wr_en && (wr_row == ROW_WIDTH'(r));
      end

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          read_row_r <= rd_row;
        end
      end

      assign rdata_pad = row_rdata[read_row_r];
    end

    assign o_rd_data = rdata_pad[WIDTH-1:0];

    if (PAD_WIDTH > WIDTH) begin : g_pad
      logic unused_rdata_pad;
      assign unused_rdata_pad = ^rdata_pad[PAD_WIDTH-1:WIDTH];
    end

    // Macro tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (SHAPE)
          SHAPE_FAKEREGFILE_128X64: begin : g_fakeregfile_128x64
            fakeregfile_128x64 u_macro (
                .rclk(i_clk),
                .ren_in(row_ren[r]),
                .raddr_in(macro_rd_addr),
                .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk(i_clk),
                .wen_in(row_wen[r]),
                .waddr_in(macro_wr_addr),
                .wmask_in(wmask_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wdata_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKEREGFILE_32X46: begin : g_fakeregfile_32x46
            fakeregfile_32x46 u_macro (
                .rclk(i_clk),
                .ren_in(row_ren[r]),
                .raddr_in(macro_rd_addr),
                .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk(i_clk),
                .wen_in(row_wen[r]),
                .waddr_in(macro_wr_addr),
                .wmask_in(wmask_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wdata_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SHAPE_FAKEREGFILE_64X64: begin : g_fakeregfile_64x64
            fakeregfile_64x64 u_macro (
                .rclk(i_clk),
                .ren_in(row_ren[r]),
                .raddr_in(macro_rd_addr),
                .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk(i_clk),
                .wen_in(row_wen[r]),
                .waddr_in(macro_wr_addr),
                .wmask_in(wmask_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wdata_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          default:
          begin : g_no_shape
            $error("lk_rf_1r1w: no macro shape %0d", SHAPE);
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  a_rd_addr_in_range :
  assert property (@(posedge i_clk) i_rd_en |-> !$isunknown(i_rd_addr) && (int'(i_rd_addr) < DEPTH))
  else $error("lk_rf_1r1w: read address %0d out of range for DEPTH %0d", i_rd_addr, DEPTH);

  a_wr_addr_in_range :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_addr) && (int'(i_wr_addr) < DEPTH))
  else $error("lk_rf_1r1w: write address %0d out of range for DEPTH %0d", i_wr_addr, DEPTH);

  a_wr_mask_known :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_mask))
  else $error("lk_rf_1r1w: write mask unknown during a write");
`endif

endmodule
