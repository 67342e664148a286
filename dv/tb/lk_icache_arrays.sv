// Access to the data and tag arrays of lk_icache at the paths of the interface specification

// verilog_format: off
`define LK_TB_DATA_MACRO(BANK, WAY) \
  lk_icache.u_data.g_bank[BANK].g_way[WAY].u_ram.g_macros.g_row[0].g_col[0].g_fakeram7_64x256.u_macro
`define LK_TB_TAG_MACRO(BANK) \
  lk_icache.u_data.g_tag_bank[BANK].u_ram.g_macros.g_row[0].g_col[0].g_fakeram7_64x256.u_macro
// verilog_format: on

// Bound into lk_icache. Generate blocks take constant indices only, hence one arm per macro.
module lk_icache_arrays;

  localparam int ROW_BITS = 256;

  function automatic string data_path(int bank, int way);
    return $sformatf(
        "u_data.g_bank[%0d].g_way[%0d].u_ram.g_macros.g_row[0].g_col[0].g_fakeram7_64x256.u_macro",
        bank,
        way
    );
  endfunction

  function automatic string tag_path(int bank);
    return $sformatf(
        "u_data.g_tag_bank[%0d].u_ram.g_macros.g_row[0].g_col[0].g_fakeram7_64x256.u_macro", bank);
  endfunction

  function automatic logic [ROW_BITS-1:0] data_read(int bank, int way, int row);
    case (4 * bank + way)
      0: return `LK_TB_DATA_MACRO(0, 0).mem[row];
      1: return `LK_TB_DATA_MACRO(0, 1).mem[row];
      2: return `LK_TB_DATA_MACRO(0, 2).mem[row];
      3: return `LK_TB_DATA_MACRO(0, 3).mem[row];
      4: return `LK_TB_DATA_MACRO(1, 0).mem[row];
      5: return `LK_TB_DATA_MACRO(1, 1).mem[row];
      6: return `LK_TB_DATA_MACRO(1, 2).mem[row];
      7: return `LK_TB_DATA_MACRO(1, 3).mem[row];
      8: return `LK_TB_DATA_MACRO(2, 0).mem[row];
      9: return `LK_TB_DATA_MACRO(2, 1).mem[row];
      10: return `LK_TB_DATA_MACRO(2, 2).mem[row];
      11: return `LK_TB_DATA_MACRO(2, 3).mem[row];
      12: return `LK_TB_DATA_MACRO(3, 0).mem[row];
      13: return `LK_TB_DATA_MACRO(3, 1).mem[row];
      14: return `LK_TB_DATA_MACRO(3, 2).mem[row];
      15: return `LK_TB_DATA_MACRO(3, 3).mem[row];
      16: return `LK_TB_DATA_MACRO(4, 0).mem[row];
      17: return `LK_TB_DATA_MACRO(4, 1).mem[row];
      18: return `LK_TB_DATA_MACRO(4, 2).mem[row];
      19: return `LK_TB_DATA_MACRO(4, 3).mem[row];
      20: return `LK_TB_DATA_MACRO(5, 0).mem[row];
      21: return `LK_TB_DATA_MACRO(5, 1).mem[row];
      22: return `LK_TB_DATA_MACRO(5, 2).mem[row];
      23: return `LK_TB_DATA_MACRO(5, 3).mem[row];
      24: return `LK_TB_DATA_MACRO(6, 0).mem[row];
      25: return `LK_TB_DATA_MACRO(6, 1).mem[row];
      26: return `LK_TB_DATA_MACRO(6, 2).mem[row];
      27: return `LK_TB_DATA_MACRO(6, 3).mem[row];
      28: return `LK_TB_DATA_MACRO(7, 0).mem[row];
      29: return `LK_TB_DATA_MACRO(7, 1).mem[row];
      30: return `LK_TB_DATA_MACRO(7, 2).mem[row];
      default: return `LK_TB_DATA_MACRO(7, 3).mem[row];
    endcase
  endfunction

  function automatic void data_write(int bank, int way, int row, logic [ROW_BITS-1:0] value);
    case (4 * bank + way)
      0: `LK_TB_DATA_MACRO(0, 0).mem[row] = value;
      1: `LK_TB_DATA_MACRO(0, 1).mem[row] = value;
      2: `LK_TB_DATA_MACRO(0, 2).mem[row] = value;
      3: `LK_TB_DATA_MACRO(0, 3).mem[row] = value;
      4: `LK_TB_DATA_MACRO(1, 0).mem[row] = value;
      5: `LK_TB_DATA_MACRO(1, 1).mem[row] = value;
      6: `LK_TB_DATA_MACRO(1, 2).mem[row] = value;
      7: `LK_TB_DATA_MACRO(1, 3).mem[row] = value;
      8: `LK_TB_DATA_MACRO(2, 0).mem[row] = value;
      9: `LK_TB_DATA_MACRO(2, 1).mem[row] = value;
      10: `LK_TB_DATA_MACRO(2, 2).mem[row] = value;
      11: `LK_TB_DATA_MACRO(2, 3).mem[row] = value;
      12: `LK_TB_DATA_MACRO(3, 0).mem[row] = value;
      13: `LK_TB_DATA_MACRO(3, 1).mem[row] = value;
      14: `LK_TB_DATA_MACRO(3, 2).mem[row] = value;
      15: `LK_TB_DATA_MACRO(3, 3).mem[row] = value;
      16: `LK_TB_DATA_MACRO(4, 0).mem[row] = value;
      17: `LK_TB_DATA_MACRO(4, 1).mem[row] = value;
      18: `LK_TB_DATA_MACRO(4, 2).mem[row] = value;
      19: `LK_TB_DATA_MACRO(4, 3).mem[row] = value;
      20: `LK_TB_DATA_MACRO(5, 0).mem[row] = value;
      21: `LK_TB_DATA_MACRO(5, 1).mem[row] = value;
      22: `LK_TB_DATA_MACRO(5, 2).mem[row] = value;
      23: `LK_TB_DATA_MACRO(5, 3).mem[row] = value;
      24: `LK_TB_DATA_MACRO(6, 0).mem[row] = value;
      25: `LK_TB_DATA_MACRO(6, 1).mem[row] = value;
      26: `LK_TB_DATA_MACRO(6, 2).mem[row] = value;
      27: `LK_TB_DATA_MACRO(6, 3).mem[row] = value;
      28: `LK_TB_DATA_MACRO(7, 0).mem[row] = value;
      29: `LK_TB_DATA_MACRO(7, 1).mem[row] = value;
      30: `LK_TB_DATA_MACRO(7, 2).mem[row] = value;
      default: `LK_TB_DATA_MACRO(7, 3).mem[row] = value;
    endcase
  endfunction

  function automatic logic [ROW_BITS-1:0] tag_read(int bank, int row);
    case (bank)
      0: return `LK_TB_TAG_MACRO(0).mem[row];
      1: return `LK_TB_TAG_MACRO(1).mem[row];
      2: return `LK_TB_TAG_MACRO(2).mem[row];
      default: return `LK_TB_TAG_MACRO(3).mem[row];
    endcase
  endfunction

  function automatic void tag_write(int bank, int row, logic [ROW_BITS-1:0] value);
    case (bank)
      0: `LK_TB_TAG_MACRO(0).mem[row] = value;
      1: `LK_TB_TAG_MACRO(1).mem[row] = value;
      2: `LK_TB_TAG_MACRO(2).mem[row] = value;
      default: `LK_TB_TAG_MACRO(3).mem[row] = value;
    endcase
  endfunction

endmodule

`undef LK_TB_DATA_MACRO
`undef LK_TB_TAG_MACRO
