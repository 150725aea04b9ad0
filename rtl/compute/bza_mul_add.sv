module bza_mul_add #(
    parameter int unsigned A_W   = 32,
    parameter int unsigned B_W   = 32,
    parameter int unsigned OUT_W = 64,
    parameter int unsigned LANES = 1
) (
    input  logic             clk,
    input  logic [  A_W-1:0] a     [LANES],
    input  logic [  B_W-1:0] b     [LANES],
    input  logic [OUT_W-1:0] addend[LANES],
    output logic [OUT_W-1:0] result[LANES]
);

  localparam int unsigned CHUNK = 16;
  localparam int unsigned A_CHUNKS = (A_W + CHUNK - 1) / CHUNK;
  localparam int unsigned B_CHUNKS = (B_W + CHUNK - 1) / CHUNK;

  logic [2*CHUNK-1:0] partial_q[LANES] [A_CHUNKS][B_CHUNKS];
  logic [  OUT_W-1:0] addend_q [LANES];

  // 16 x 16 partial products, registered
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [A_CHUNKS*CHUNK-1:0] a_wide;
      logic [B_CHUNKS*CHUNK-1:0] b_wide;
      a_wide = (A_CHUNKS * CHUNK)'(a[lane]);
      b_wide = (B_CHUNKS * CHUNK)'(b[lane]);
      for (int unsigned i = 0; i < A_CHUNKS; i++) begin
        for (int unsigned j = 0; j < B_CHUNKS; j++) begin
          partial_q[lane][i][j] <= a_wide[i*CHUNK+:CHUNK] * b_wide[j*CHUNK+:CHUNK];
        end
      end
      addend_q[lane] <= addend[lane];
    end
  end

  // the caller registers the sum
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      result[lane] = addend_q[lane];
      for (int unsigned i = 0; i < A_CHUNKS; i++) begin
        for (int unsigned j = 0; j < B_CHUNKS; j++) begin
          result[lane] = result[lane] + (OUT_W'(partial_q[lane][i][j]) << (CHUNK * (i + j)));
        end
      end
    end
  end

endmodule
