package tb_compute_model;
  import bza_pkg::*;

  localparam longint SCORE_LIMIT = (64'sd1 <<< (SCORE_W - 1)) - 1;
  localparam longint GROW_LIMIT = 64'sd1 <<< 53;
  localparam longint ACC_LIMIT = 64'sd1 <<< (ACC_W - 1);

  typedef struct {
    bit     empty;
    longint value;
    int     exponent;
  } model_acc_t;

  typedef struct {
    bit         empty;
    longint     ref_max;
    longint     offset;
    model_acc_t total;
  } model_row_t;

  // T[i] = round(2^(i/64) * 2^31), half up; no entry is near a tie, so doubles suffice
  function automatic longint unsigned exp2_entry(input longint unsigned index);
    real value;
    real frac;
    /*verilator no_inline_task*/
    value = (2.0 ** (real'(index) / 64.0)) * (2.0 ** 31);
    frac  = value - $floor(value);
    if (frac > 0.4999 && frac < 0.5001)
      $fatal(1, "exp2 table entry %0d is too close to a tie", index);
    return longint'($floor(value + 0.5));
  endfunction

  function automatic void decode_query(input logic [BF16_W-1:0] code, output int mant,
                                       output int exponent, output bit sign);
    /*verilator no_inline_task*/
    sign = code[15];
    exponent = int'(code[14:7]);
    mant = (exponent == 0) ? 0 : 128 + int'(code[6:0]);
  endfunction

  function automatic void decode_e4m3(input logic [FP8_W-1:0] code, output int mant,
                                      output int exponent, output bit sign);
    /*verilator no_inline_task*/
    sign = code[7];
    if (code[6:0] == 7'h7F) begin
      mant = 0;
      exponent = 1;
    end else if (code[6:3] == 4'd0) begin
      mant = int'(code[2:0]);
      exponent = 1;
    end else begin
      mant = 8 + int'(code[2:0]);
      exponent = int'(code[6:3]);
    end
  endfunction

  function automatic int bit_length(input longint unsigned value);
    /*verilator no_inline_task*/
    for (int i = 63; i >= 0; i--) if (value[i]) return i + 1;
    return 0;
  endfunction

  // RNE_32: value is close to sig * 2^shift, 2^31 <= sig < 2^32
  function automatic void round32(input longint unsigned value, output longint unsigned sig,
                                  output int shift);
    int length;
    longint unsigned rest;
    longint unsigned half;
    /*verilator no_inline_task*/
    length = bit_length(value);
    if (length <= 32) begin
      sig   = value << (32 - length);
      shift = length - 32;
      return;
    end
    shift = length - 32;
    sig   = value >> shift;
    rest  = value & ((64'd1 << shift) - 1);
    half  = 64'd1 << (shift - 1);
    if (rest > half || (rest == half && sig[0])) sig++;
    if (sig == (64'd1 << 32)) begin
      sig = 64'd1 << 31;
      shift++;
    end
  endfunction

  // RNE_0 of value / 2^shift for shift >= 1
  function automatic longint unsigned round_shift(input longint unsigned value, input int shift);
    logic [127:0] wide;
    logic [127:0] quot;
    logic [127:0] rest;
    logic [127:0] half;
    /*verilator no_inline_task*/
    if (shift >= 127) return 0;
    wide = 128'(value);
    quot = wide >> shift;
    rest = wide - (quot << shift);
    half = 128'd1 << (shift - 1);
    if (rest > half || (rest == half && quot[0])) quot++;
    return quot[63:0];
  endfunction

  function automatic longint model_score(input logic [BF16_W-1:0] query[HEAD_DIM],
                                         input logic [TOKEN_BITS-1:0] key,
                                         input logic [FP32_W-1:0] key_scale, input factor_t factor);
    int              prod       [HEAD_DIM];
    int              position   [HEAD_DIM];
    bit              negative   [HEAD_DIM];
    int              top;
    longint          dot;
    longint unsigned sig_dot;
    longint unsigned sig_page;
    longint unsigned magnitude;
    int              shift_dot;
    int              shift_page;
    int              scale;
    /*verilator no_inline_task*/

    if (key_scale[31]) $fatal(1, "key scale must be positive");
    top = -1;
    for (int d = 0; d < HEAD_DIM; d++) begin
      int mq, eq, mk, ek;
      bit sq, sk;
      decode_query(query[d], mq, eq, sq);
      decode_e4m3(key[d*8+:8], mk, ek, sk);
      prod[d] = mq * mk;
      position[d] = eq + ek;
      negative[d] = sq ^ sk;
      if (prod[d] != 0 && position[d] > top) top = position[d];
    end

    dot = 0;
    for (int d = 0; d < HEAD_DIM; d++) begin
      if (prod[d] != 0) begin
        int distance;
        longint term;
        distance = top - position[d];
        term = (distance >= 36) ? 0 : (longint'(prod[d]) << DOT_GUARD) >>> distance;
        dot += negative[d] ? -term : term;
      end
    end
    if (dot == 0) return 0;

    round32(dot < 0 ? -dot : dot, sig_dot, shift_dot);
    round32(longint'(factor.sig) * longint'({1'b1, key_scale[22:0]}), sig_page, shift_page);
    scale = (top - 168 + shift_dot) +
        (int'($signed(factor.exp)) + int'(key_scale[30:23]) - 150 + shift_page) + 32;
    if (scale >= 0) magnitude = SCORE_LIMIT;
    else magnitude = round_shift(sig_dot * sig_page, -scale);
    if (magnitude > SCORE_LIMIT) magnitude = SCORE_LIMIT;
    return dot < 0 ? -longint'(magnitude) : longint'(magnitude);
  endfunction

  function automatic longint unsigned model_exp2(input longint unsigned frac);
    longint unsigned index;
    longint unsigned rest;
    longint unsigned h2;
    longint unsigned h1;
    longint unsigned e;
    logic [127:0] wide;
    /*verilator no_inline_task*/
    index = frac >> 26;
    rest = frac & 64'h3FF_FFFF;
    h2 = 64'h3D7F_7BFF + ((rest * 64'h0E35_846C) >> 32);
    h1 = 64'hB172_17F8 + ((rest * h2) >> 32);
    e = (64'd1 << 32) + ((rest * h1) >> 32);
    wide = 128'(exp2_entry(index)) * 128'(e);
    return 64'(wide >> 32);
  endfunction

  function automatic longint shift_right(input longint value, input int shift);
    /*verilator no_inline_task*/
    if (shift >= 63) return (value < 0) ? -1 : 0;
    return value >>> shift;
  endfunction

  function automatic model_acc_t acc_add(input model_acc_t acc, input longint unsigned magnitude,
                                         input int exponent, input bit negative);
    longint term;
    int     term_exp;
    int     grow;
    int     target;
    /*verilator no_inline_task*/
    if (magnitude == 0) return acc;
    term = longint'(magnitude) << TERM_SHIFT;
    if (negative) term = -term;
    term_exp = exponent - TERM_SHIFT;
    if (acc.empty) begin
      acc.empty = 1'b0;
      acc.value = term;
      acc.exponent = term_exp;
      return acc;
    end
    grow = (acc.value >= GROW_LIMIT || acc.value < -GROW_LIMIT) ? 1 : 0;
    target = (acc.exponent + grow > term_exp) ? acc.exponent + grow : term_exp;
    acc.value = shift_right(acc.value, target - acc.exponent) +
        shift_right(term, target - term_exp);
    acc.exponent = target;
    if (acc.value >= ACC_LIMIT || acc.value < -ACC_LIMIT) $fatal(1, "model accumulator overflow");
    return acc;
  endfunction

  function automatic bit acc_matches(input acc_t got, input model_acc_t want);
    /*verilator no_inline_task*/
    if (want.empty) return got.empty;
    return !got.empty && got.value == want.value[ACC_W-1:0]
        && got.exp == want.exponent[ACC_EXP_W-1:0];
  endfunction

  // pre-scale factor of a softmax scale, as the query loader forms it
  function automatic factor_t prescale(input logic [FP32_W-1:0] softmax_scale);
    longint unsigned sig;
    int shift;
    factor_t factor;
    /*verilator no_inline_task*/
    if (softmax_scale[31]) $fatal(1, "softmax scale must be positive");
    round32(longint'({1'b1, softmax_scale[22:0]}) * longint'(LOG2E_SIG), sig, shift);
    if (sig >> SIG_W != 0) $fatal(1, "pre-scale significand out of range");
    factor.sig = SIG_W'(sig);
    factor.exp = EXP_W'(int'(softmax_scale[30:23]) - 181 + shift);
    return factor;
  endfunction

endpackage
