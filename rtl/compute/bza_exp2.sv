module bza_exp2
  import bza_pkg::*;
  import bza_compute_pkg::*;
#(
    parameter int unsigned LANES = 1
) (
    input  logic                  clk,
    input  logic [SCORE_FRAC-1:0] frac[LANES],
    output logic [     SIG_W-1:0] sig [LANES]
);

  localparam int unsigned WIDE = 2 * SIG_W;

  logic [EXP2_INDEX_W-1:0] index_q    [  1:6] [LANES];
  logic [ EXP2_REST_W-1:0] rest       [LANES];
  logic [ EXP2_REST_W-1:0] rest_q     [  1:4] [LANES];
  logic [       SIG_W-1:0] h3         [LANES];
  logic [        WIDE-1:0] h2_addend  [LANES];
  logic [        WIDE-1:0] h1_addend  [LANES];
  logic [        WIDE-1:0] zero_addend[LANES];
  logic [        WIDE-1:0] cubic      [LANES];
  logic [        WIDE-1:0] square     [LANES];
  logic [        WIDE-1:0] linear     [LANES];
  logic [        WIDE-1:0] scaled     [LANES];
  logic [        WIDE-1:0] table_shift[LANES];
  logic [       SIG_W-1:0] h2_q       [LANES];
  logic [       SIG_W-1:0] h1_q       [LANES];
  logic [ EXP2_REST_W-1:0] poly_q     [LANES];
  logic [       SIG_W-1:0] table_value[LANES];

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rest[lane] = frac[lane][EXP2_REST_W-1:0];
      h3[lane] = EXP2_H3;
      h2_addend[lane] = {EXP2_H2, 32'h0};
      h1_addend[lane] = {EXP2_H1, 32'h0};
      zero_addend[lane] = '0;
      table_shift[lane] = {table_value[lane], 32'h0};
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      index_q[1][lane] <= frac[lane][SCORE_FRAC-1-:EXP2_INDEX_W];
      rest_q[1][lane]  <= rest[lane];
    end
    for (int unsigned s = 2; s <= 6; s++) index_q[s] <= index_q[s-1];
    for (int unsigned s = 2; s <= 4; s++) rest_q[s] <= rest_q[s-1];
  end

  // h2 = H2 + r * H3 / 2^32
  bza_mul_add #(
      .A_W  (EXP2_REST_W),
      .B_W  (SIG_W),
      .OUT_W(WIDE),
      .LANES(LANES)
  ) u_cubic (
      .clk   (clk),
      .a     (rest),
      .b     (h3),
      .addend(h2_addend),
      .result(cubic)
  );

  // h1 = H1 + r * h2 / 2^32
  bza_mul_add #(
      .A_W  (EXP2_REST_W),
      .B_W  (SIG_W),
      .OUT_W(WIDE),
      .LANES(LANES)
  ) u_square (
      .clk   (clk),
      .a     (rest_q[2]),
      .b     (h2_q),
      .addend(h1_addend),
      .result(square)
  );

  // E - 2^32 = r * h1 / 2^32
  bza_mul_add #(
      .A_W  (EXP2_REST_W),
      .B_W  (SIG_W),
      .OUT_W(WIDE),
      .LANES(LANES)
  ) u_linear (
      .clk   (clk),
      .a     (rest_q[4]),
      .b     (h1_q),
      .addend(zero_addend),
      .result(linear)
  );

  // sig = T[i] * E / 2^32
  bza_exp2_table #(
      .LANES(LANES)
  ) u_table (
      .index(index_q[6]),
      .value(table_value)
  );

  bza_mul_add #(
      .A_W  (SIG_W),
      .B_W  (EXP2_REST_W),
      .OUT_W(WIDE),
      .LANES(LANES)
  ) u_scale (
      .clk   (clk),
      .a     (table_value),
      .b     (poly_q),
      .addend(table_shift),
      .result(scaled)
  );

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      h2_q[lane]   <= cubic[lane][WIDE-1-:SIG_W];
      h1_q[lane]   <= square[lane][WIDE-1-:SIG_W];
      poly_q[lane] <= linear[lane][SIG_W+:EXP2_REST_W];
      sig[lane]    <= scaled[lane][WIDE-1-:SIG_W];
    end
  end

  logic unused_low;
  always_comb begin
    unused_low = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      unused_low ^= ^{cubic[lane][SIG_W-1:0], square[lane][SIG_W-1:0],
                      linear[lane][WIDE-1:SIG_W+EXP2_REST_W], linear[lane][SIG_W-1:0],
                      scaled[lane][SIG_W-1:0]};
    end
  end

endmodule
