package tb_walker_mem_pkg;

  // sparse memory of 32-bit words, keyed by byte address
  logic [31:0] mem[logic [63:0]];

  // burst start addresses that answer with an error
  bit error_at[logic [63:0]];

  function automatic logic [31:0] read_word(input logic [63:0] addr);
    if (mem.exists(addr)) begin
      return mem[addr];
    end
    return 32'h0;
  endfunction

endpackage
