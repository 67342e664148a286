// Stimulus shared by the RAM checkers
package lk_ram_check_pkg;

  // Widest word a checker draws
  localparam int MAX_WORD = 512;

  // Random bits, 32 from each $urandom, low bits first
  function automatic logic [MAX_WORD-1:0] random_bits(int width);
    logic [MAX_WORD-1:0] word;
    logic [31:0] chunk;
    word  = '0;
    chunk = '0;
    for (int index = 0; index < width; index++) begin
      if (index % 32 == 0) begin
        chunk = $urandom();
      end
      word[index] = chunk[index%32];
    end
    return word;
  endfunction

endpackage
