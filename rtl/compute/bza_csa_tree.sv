module bza_csa_tree #(
    parameter int unsigned COUNT = 129,
    parameter int unsigned WIDTH = 44,
    parameter int unsigned LANES = 1
) (
    input  logic [WIDTH-1:0] operand[LANES][COUNT],
    output logic [WIDTH-1:0] sum    [LANES],
    output logic [WIDTH-1:0] carry  [LANES]
);

  function automatic int unsigned width_at(input int unsigned level);
    int unsigned n = COUNT;
    for (int unsigned l = 0; l < level; l++) n = (n / 3) * 2 + n % 3;
    return n;
  endfunction

  function automatic int unsigned depth();
    int unsigned levels = 0;
    while (width_at(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned LEVELS = depth();

  // one row of 3:2 compressors per level, worked in place; leftovers pass through
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [WIDTH-1:0] value[COUNT];
      value = operand[lane];
      for (int unsigned level = 0; level < LEVELS; level++) begin
        for (int unsigned j = 0; j < width_at(level) / 3; j++) begin
          logic [WIDTH-1:0] x;
          logic [WIDTH-1:0] y;
          logic [WIDTH-1:0] z;
          x = value[3*j];
          y = value[3*j+1];
          z = value[3*j+2];
          value[2*j] = x ^ y ^ z;
          value[2*j+1] = ((x & y) | (x & z) | (y & z)) << 1;
        end
        for (int unsigned j = 0; j < width_at(level) % 3; j++) begin
          value[2*(width_at(level)/3)+j] = value[3*(width_at(level)/3)+j];
        end
      end
      sum[lane]   = value[0];
      carry[lane] = value[1];
    end
  end

endmodule
