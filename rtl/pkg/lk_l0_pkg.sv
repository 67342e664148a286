// L0 key shared by the L0 and the P2 checks that write it
package lk_l0_pkg;
  import lk_pkg::*;

  localparam int L0_PATH_W = 12;

  // A block's start with low bits of the block its pair was predicted from
  // folded into the top address bits, so one block reached on different paths
  // takes different entries. Two paths meet only for code 256 MiB apart, and
  // then the L0 just claims a wrong pair.
  function automatic pc_t l0_key_of(pc_t start, logic [L0_PATH_W-1:0] from_low);
    return {start[PC_W-1:PC_W-L0_PATH_W] ^ from_low, start[PC_W-L0_PATH_W-1:0]};
  endfunction

endpackage
