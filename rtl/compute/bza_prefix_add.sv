module bza_prefix_add #(
    parameter int unsigned WIDTH = 56,
    parameter int unsigned LANES = 1
) (
    input  logic [WIDTH-1:0] a  [LANES],
    input  logic [WIDTH-1:0] b  [LANES],
    output logic [WIDTH-1:0] sum[LANES]
);

  function automatic logic [WIDTH-1:0] odd_positions();
    logic [WIDTH-1:0] mask;
    for (int unsigned i = 0; i < WIDTH; i++) mask[i] = i[0];
    return mask;
  endfunction

  localparam logic [WIDTH-1:0] ODD = odd_positions();
  localparam int unsigned SPANS = $clog2(WIDTH) - 1;

  // han-carlson: kogge-stone over the odd positions, one extra level for the even ones
  function automatic logic [WIDTH-1:0] add(input logic [WIDTH-1:0] x, input logic [WIDTH-1:0] y);
    logic [WIDTH-1:0] half_sum;
    logic [WIDTH-1:0] gen;
    logic [WIDTH-1:0] prop;
    half_sum = x ^ y;
    gen = x & y;
    prop = half_sum;

    gen = gen | (ODD & prop & (gen << 1));
    prop = prop & (~ODD | (prop << 1));

    for (int unsigned level = 0; level < SPANS; level++) begin
      logic [WIDTH-1:0] select;
      select = ODD & ({WIDTH{1'b1}} << (2 << level));
      gen = gen | (select & prop & (gen << (2 << level)));
      prop = prop & (~select | (prop << (2 << level)));
    end

    gen = gen | (~ODD & prop & (gen << 1));
    return half_sum ^ (gen << 1);
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) sum[i] = add(a[i], b[i]);
  end

endmodule
