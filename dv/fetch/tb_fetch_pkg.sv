// Picture memory contents for fetch tests

package tb_fetch_pkg;

  // Hash each 16-bit container from its byte address
  function automatic logic [15:0] container_at(logic [39:0] addr, int seed);
    logic [63:0] x;
    x = {25'd0, addr[39:1]} ^ (64'h243F_6A88_85A3_08D3 * 64'(seed));
    x = x * 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 32);
    return x[15:0];
  endfunction

endpackage
