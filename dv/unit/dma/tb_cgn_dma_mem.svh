// =============================================================================
// tb_cgn_dma_mem.svh
// DRAM contents of the cgn_dma testbenches
// =============================================================================

function automatic logic [31:0] mix(logic [39:0] addr);
  logic [63:0] x;
  x = {24'd0, addr} * 64'h9E37_79B9_7F4A_7C15;
  x = x ^ (x >> 29);
  x = x * 64'hBF58_476D_1CE4_E5B9;
  return x[63:32] ^ x[31:0];
endfunction

function automatic logic [255:0] mem_beat(logic [39:0] addr);
  logic [255:0] beat;
  for (int i = 0; i < 8; i++) begin
    beat[32*i+:32] = mix({addr[39:5], 5'd0} + 40'(4 * i));
  end
  return beat;
endfunction

function automatic logic [7:0] mem_byte(logic [39:0] addr);
  logic [255:0] beat;
  beat = mem_beat(addr);
  return beat[8*addr[4:0]+:8];
endfunction
