package tb_qload_mem_pkg;

  // sparse memory of 64-byte beats, keyed by beat address
  logic [511:0] mem[logic [63:0]];

  // beat addresses whose burst answers with an error
  bit error_at[logic [63:0]];

  // start addresses of bursts that answered with an error
  bit error_burst[logic [63:0]];

  function automatic logic [511:0] read_beat(input logic [63:0] addr);
    if (mem.exists(addr)) begin
      return mem[addr];
    end
    return '0;
  endfunction

endpackage
