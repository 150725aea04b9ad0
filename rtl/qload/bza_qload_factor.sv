module bza_qload_factor
  import bza_pkg::*;
#(
    parameter int unsigned TAG_W = 2
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic [7:0] scale_exp,
    input logic [22:0] scale_frac,

    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output factor_t factor
);

  localparam int unsigned MANT_W = 24;
  localparam int unsigned HALF_W = MANT_W / 2;
  localparam int unsigned PART_W = HALF_W + SIG_W;
  localparam int unsigned PRODUCT_W = MANT_W + SIG_W;
  localparam int unsigned HEAD_BITS = SIG_W + 2;

  // the two 12 x 32 halves of the significand product
  logic p1_valid;
  logic [TAG_W-1:0] p1_tag;
  logic [7:0] p1_exp;
  logic [PART_W-1:0] p1_low;
  logic [PART_W-1:0] p1_high;

  logic [MANT_W-1:0] mant;

  assign mant = {1'b1, scale_frac};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      p1_tag  <= in_tag;
      p1_exp  <= scale_exp;
      p1_low  <= PART_W'(mant[HALF_W-1:0]) * PART_W'(LOG2E_SIG);
      p1_high <= PART_W'(mant[MANT_W-1:HALF_W]) * PART_W'(LOG2E_SIG);
    end
  end

  // leading bits of the full product
  logic p2_valid;
  logic [TAG_W-1:0] p2_tag;
  logic [7:0] p2_exp;
  logic [HEAD_BITS-1:0] p2_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= p1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_valid) begin
      p2_tag <= p1_tag;
      p2_exp <= p1_exp;
      p2_head <= HEAD_BITS'(((PRODUCT_W'(p1_high) << HALF_W) + PRODUCT_W'(p1_low)) >>
                            (PRODUCT_W - HEAD_BITS));
    end
  end

  // round to 32 significant bits
  logic top;
  logic [SIG_W-1:0] kept;
  logic guard;
  logic [SIG_W-1:0] rounded;
  logic signed [EXP_W-1:0] base_exp;

  // the product of two normalized significands is 55 or 56 bits long
  assign top = p2_head[HEAD_BITS-1];
  assign kept = top ? p2_head[HEAD_BITS-1-:SIG_W] : p2_head[HEAD_BITS-2-:SIG_W];
  assign guard = top ? p2_head[HEAD_BITS-SIG_W-1] : p2_head[0];

  // LOG2E_SIG is odd, and no 24-bit significand times it is an exact tie or rounds up to
  // 2^32, so round to nearest even is the guard bit added with no carry out
  assign rounded = kept + SIG_W'(guard);

  // value = sig * 2^(E - 181 + bit length - 32)
  assign base_exp = $signed({{(EXP_W - 8) {1'b0}}, p2_exp}) - EXP_W'(top ? 157 : 158);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid) begin
      out_tag <= p2_tag;
      factor.sig <= rounded;
      factor.exp <= base_exp;
    end
  end

endmodule
