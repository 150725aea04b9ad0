module tb_compute;
  import bza_pkg::*;
  import tb_compute_model::*;

  parameter int unsigned ROWS = MAX_ROWS;

  localparam int unsigned INDEX_W = $clog2(ROWS);
  localparam int unsigned CYCLE_LIMIT = 30000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned SHOW_LIMIT = 8;
  localparam int unsigned BASE_POS = 4096;

  logic clk;
  logic rst_n;

  bza_kv_if kv ();
  bza_query_if #(.ROWS(ROWS)) query ();
  bza_drain_if #(.ROWS(ROWS)) drain ();

  bza_compute #(
      .ROWS(ROWS)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .kv   (kv.compute),
      .query(query.array),
      .drain(drain.array)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // stimulus records. lint does not follow class members through handles, and the classes
  // belong to this testbench only
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off DECLFILENAME
  class test_token;
    token_t                  tok;
    logic   [TOKEN_BITS-1:0] key;
    logic   [TOKEN_BITS-1:0] value;
    logic   [      ROWS-1:0] masked;
    longint                  score  [ROWS];
  endclass

  class test_part;
    string                   name;
    int                      qtok;
    bit                      load;
    int                      gap_percent;
    logic       [BF16_W-1:0] q_set       [ROWS] [HEAD_DIM];
    factor_t                 factor;
    test_token               tokens      [   $];
    bit                      killed;
    int                      job;
    model_row_t              state       [ROWS];
    model_acc_t              acc         [ROWS] [HEAD_DIM];
  endclass

  // stimulus and expected values, built before reset
  class test_builder;
    longint unsigned              rng;
    test_part                     parts           [   $];
    logic            [BF16_W-1:0] mirror          [ROWS] [HEAD_DIM];
    bit                           mirror_known    [ROWS];
    int                           phase_two_start;
    int                           interrupted;

    // generator seeded by name

    function longint unsigned random64();
      longint unsigned z;
      rng = rng + 64'h9E37_79B9_7F4A_7C15;
      z   = rng;
      z   = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z   = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function int pick(input int range);
      return int'(random64() % longint'(range));
    endfunction

    function void seed_from(input string name);
      rng = 64'hCBF2_9CE4_8422_2325;
      for (int i = 0; i < name.len(); i++) rng = (rng ^ longint'(name[i])) * 64'h100_0000_01B3;
    endfunction

    function logic [TOKEN_BITS-1:0] random_bits();
      logic [TOKEN_BITS-1:0] bits;
      for (int i = 0; i < TOKEN_BITS / 64; i++) bits[i*64+:64] = random64();
      return bits;
    endfunction

    // operand generators
    function logic [BF16_W-1:0] random_bf16(input int center);
      logic [7:0] exponent;
      exponent = 8'(center + pick(7) - 3);
      return {random64() % 2 == 1, exponent, 7'(random64())};
    endfunction

    function logic [FP8_W-1:0] random_e4m3(input int low, input int high);
      logic [3:0] exponent;
      logic [2:0] frac;
      exponent = 4'(low + pick(high - low + 1));
      frac = 3'(random64());
      if (exponent == 4'hF && frac == 3'h7) frac = 3'h6;
      return {random64() % 2 == 1, exponent, frac};
    endfunction

    function logic [FP8_W-1:0] special_e4m3();
      case (pick(
          6
      ))
        0: return 8'h7F;
        1: return 8'hFF;
        2: return {random64() % 2 == 1, 4'h0, 3'(random64())};
        3: return {random64() % 2 == 1, 7'h00};
        default: return random_e4m3(1, 15);
      endcase
    endfunction

    function logic [FP32_W-1:0] scale_of(input int exponent);
      return {1'b0, 8'(127 + exponent), 23'(random64())};
    endfunction

    function logic [TOKEN_BITS-1:0] random_vector(input int low, input int high);
      logic [TOKEN_BITS-1:0] bits;
      for (int d = 0; d < HEAD_DIM; d++) bits[d*8+:8] = random_e4m3(low, high);
      return bits;
    endfunction

    // q aligned with a key gives a large positive dot product
    function logic [TOKEN_BITS-1:0] aligned_key(input test_part part, input int row,
                                                input int exponent);
      logic [TOKEN_BITS-1:0] bits;
      for (int d = 0; d < HEAD_DIM; d++) begin
        bits[d*8+:8] = {part.q_set[row][d][15], 4'(exponent), 3'(random64())};
      end
      return bits;
    endfunction

    // partition builder
    function test_part start_part(input string name, input int qtok, input bit load,
                                  input int q_center, input logic [FP32_W-1:0] softmax);
      test_part part;
      part = new();
      part.name = name;
      part.qtok = qtok;
      part.load = load;
      part.gap_percent = 20;
      part.job = pick(NUM_JOBS);
      part.factor = prescale(softmax);
      for (int r = 0; r < ROWS && r < GROUP_HEADS * qtok; r++) begin
        if (load) begin
          for (int d = 0; d < HEAD_DIM; d++) mirror[r][d] = random_bf16(q_center);
          mirror_known[r] = 1'b1;
        end
        if (!mirror_known[r]) $fatal(1, "%s: row %0d of the q set was never loaded", name, r);
      end
      part.q_set = mirror;
      return part;
    endfunction

    function void set_query(input test_part part, input int row, input int dim,
                            input logic [BF16_W-1:0] value);
      if (!part.load) $fatal(1, "%s: only a loaded partition may change its q set", part.name);
      mirror[row][dim] = value;
      part.q_set[row][dim] = value;
    endfunction

    function void add_token(input test_part part, input int pos, input int mask_base,
                            input logic [TOKEN_BITS-1:0] key, input logic [TOKEN_BITS-1:0] value,
                            input logic [FP32_W-1:0] k_scale, input logic [FP32_W-1:0] v_scale);
      test_token token;
      token = new();
      token.tok = '0;
      token.tok.job = JOB_W'(part.job);
      token.tok.pos = POS_W'(pos);
      token.tok.mask_base = LEN_W'(mask_base);
      token.tok.qtok = QTOK_W'(part.qtok);
      token.tok.k_scale = k_scale;
      token.tok.v_scale = v_scale;
      token.key = key;
      token.value = value;
      part.tokens.push_back(token);
    endfunction

    function void add_kill(input test_part part, input int pos, input int mask_base);
      test_token token;
      token = new();
      token.tok = '0;
      token.tok.job = JOB_W'(part.job);
      token.tok.pos = POS_W'(pos);
      token.tok.mask_base = LEN_W'(mask_base);
      token.tok.qtok = QTOK_W'(part.qtok);
      token.tok.kill = 1'b1;
      token.key = random_bits();
      token.value = random_bits();
      part.tokens.push_back(token);
      part.killed = 1'b1;
    endfunction

    // expected scores, end states and accumulators of one partition
    function void run_model(input test_part part);
      for (int r = 0; r < ROWS; r++) begin
        part.state[r].empty = 1'b1;
        part.state[r].total.empty = 1'b1;
        for (int d = 0; d < HEAD_DIM; d++) part.acc[r][d].empty = 1'b1;
      end

      foreach (part.tokens[t]) begin
        test_token token;
        token = part.tokens[t];
        for (int r = 0; r < ROWS; r++) begin
          longint ceiling;
          longint delta;
          token.masked[r] = token.tok.kill || r / GROUP_HEADS >= part.qtok
              || int'(token.tok.pos) > int'(token.tok.mask_base) + r / GROUP_HEADS;
          token.score[r] = 0;
          if (token.masked[r]) continue;

          token.score[r] = model_score(part.q_set[r], token.key, token.tok.k_scale, part.factor);

          ceiling = (token.score[r] + (64'sd1 <<< 32) - 1) >>> 32;
          if (part.state[r].empty) begin
            part.state[r].empty   = 1'b0;
            part.state[r].ref_max = ceiling;
            part.state[r].offset  = 0;
          end else if (ceiling > part.state[r].ref_max) begin
            part.state[r].offset += ceiling - part.state[r].ref_max;
            part.state[r].ref_max = ceiling;
          end

          delta = token.score[r] - (part.state[r].ref_max <<< 32);
          if (delta >= -(longint'(PROB_FLOOR) <<< 32)) begin
            longint k;
            longint unsigned frac;
            longint unsigned sig_p;
            longint unsigned scaled;
            longint unsigned sig_pv;
            int e_pv;
            k = delta >>> 32;
            frac = longint'(delta - (k <<< 32));
            sig_p = model_exp2(frac);
            part.state[r].total = acc_add(part.state[r].total, sig_p << 4,
                                          int'(k) - 35 + int'(part.state[r].offset), 1'b0);
            scaled = sig_p * longint'({1'b1, token.tok.v_scale[22:0]});
            if (scaled >= (64'd1 << 55)) begin
              sig_pv = scaled >> 24;
              e_pv   = int'(k) + int'(token.tok.v_scale[30:23]) - 157;
            end else begin
              sig_pv = scaled >> 23;
              e_pv   = int'(k) + int'(token.tok.v_scale[30:23]) - 158;
            end
            for (int d = 0; d < HEAD_DIM; d++) begin
              int mv, ev;
              bit sv;
              decode_e4m3(token.value[d*8+:8], mv, ev, sv);
              part.acc[r][d] = acc_add(
                  part.acc[r][d],
                  sig_pv * longint'(mv),
                  e_pv + ev - 10 + int'(part.state[r].offset),
                  sv
              );
            end
          end
        end
      end
    endfunction

    function void finish_part(input test_part part);
      part.tokens[0].tok.first = 1'b1;
      part.tokens[$].tok.last  = 1'b1;
      run_model(part);
      parts.push_back(part);
    endfunction

    // test cases
    function void random_part(input string name, input int qtok, input int length, input bit load);
      test_part part;
      int k_exp;
      logic [FP32_W-1:0] k_scale;
      logic [FP32_W-1:0] v_scale;
      part  = start_part(name, qtok, load, 124 + pick(6), 32'h3DB5_04F3);
      k_exp = pick(9) - 4;
      for (int t = 0; t < length; t++) begin
        if (t % 16 == 0) begin
          k_scale = scale_of(k_exp + pick(3) - 1);
          v_scale = scale_of(pick(9) - 4);
        end
        add_token(part, BASE_POS + t, BASE_POS + 64, random_vector(3, 10), random_vector(3, 12),
                  k_scale, v_scale);
      end
      finish_part(part);
    endfunction

    function void case_random_dots();
      for (int i = 0; i < 6; i++) random_part("random_dots", 1 + pick(4), 1 + pick(24), 1'b1);
    endfunction

    function void case_cancellation();
      test_part part;
      part = start_part("cancellation", 2, 1'b1, 127, 32'h3DB5_04F3);
      for (int r = 0; r < 16 && r < ROWS; r++) begin
        for (int d = 0; d < HEAD_DIM / 2; d++) begin
          set_query(part, r, d + HEAD_DIM / 2, part.q_set[r][d] ^ 16'h8000);
        end
      end
      for (int t = 0; t < 12; t++) begin
        logic [TOKEN_BITS-1:0] key;
        key = random_vector(2, 12);
        for (int d = 0; d < HEAD_DIM / 2; d++) key[(d+HEAD_DIM/2)*8+:8] = key[d*8+:8];
        if (t % 3 != 0) begin
          for (int n = 0; n < 1 + t % 4; n++) begin
            int d;
            d = pick(HEAD_DIM);
            key[d*8+:8] = key[d*8+:8] ^ 8'(1 + pick(3));
          end
        end
        add_token(part, BASE_POS + t, BASE_POS + 64, key, random_vector(3, 12), scale_of(2),
                  scale_of(0));
      end
      finish_part(part);
    endfunction

    function void case_masks();
      for (int qtok = 1; qtok <= MAX_QTOK; qtok++) begin
        test_part part;
        int mask_base;
        mask_base = 700 + qtok;
        part = start_part("masks", qtok, 1'b1, 126, 32'h3DB5_04F3);
        for (int pos = mask_base - 3; pos < mask_base + qtok; pos++) begin
          add_token(part, pos, mask_base, random_vector(4, 9), random_vector(4, 9), scale_of(0),
                    scale_of(-1));
        end
        finish_part(part);
      end
    endfunction

    function void case_empty_row();
      test_part part;
      part = start_part("empty_row", 4, 1'b1, 126, 32'h3DB5_04F3);
      add_token(part, 903, 900, random_vector(4, 9), random_vector(4, 9), scale_of(0), scale_of(0));
      finish_part(part);
      part = start_part("empty_row", 4, 1'b1, 126, 32'h3DB5_04F3);
      for (int pos = 901; pos < 904; pos++) begin
        add_token(part, pos, 900, random_vector(4, 9), random_vector(4, 9), scale_of(0), scale_of(0
                  ));
      end
      finish_part(part);
    endfunction

    function void case_late_large();
      test_part part;
      part = start_part("late_large", 1, 1'b1, 127, 32'h3DB5_04F3);
      for (int t = 0; t < 47; t++) begin
        add_token(part, BASE_POS + t, BASE_POS + 64, random_vector(4, 8), random_vector(3, 12),
                  scale_of(-2), scale_of(0));
      end
      add_token(part, BASE_POS + 47, BASE_POS + 64, aligned_key(part, 0, 8), random_vector(3, 12),
                scale_of(-1), scale_of(0));
      finish_part(part);
    endfunction

    function void case_moving_max();
      test_part part;
      part = start_part("moving_max", 1, 1'b1, 127, 32'h3DB5_04F3);
      for (int t = 0; t < 32; t++) begin
        add_token(part, BASE_POS + t, BASE_POS + 64, aligned_key(part, t % GROUP_HEADS, 4),
                  random_vector(3, 12), scale_of(t / 3 - 6), scale_of(pick(5) - 2));
      end
      finish_part(part);
    endfunction

    function void case_kill();
      test_part part;
      part = start_part("kill", 3, 1'b1, 126, 32'h3DB5_04F3);
      for (int t = 0; t < 6; t++) begin
        add_token(part, BASE_POS + t, BASE_POS + 64, random_vector(4, 9), random_vector(4, 9),
                  scale_of(0), scale_of(0));
      end
      add_kill(part, BASE_POS + 6, BASE_POS + 64);
      finish_part(part);
      part = start_part("kill", 3, 1'b0, 126, 32'h3DB5_04F3);
      add_kill(part, BASE_POS, BASE_POS + 64);
      finish_part(part);
      random_part("kill", 3, 9, 1'b0);
    endfunction

    function void case_back_to_back();
      test_part part;
      random_part("back_to_back", 1, 40, 1'b1);
      parts[$].gap_percent = 0;
      for (int i = 0; i < 3; i++) begin
        part = start_part("back_to_back", 1, 1'b0, 126, 32'h3DB5_04F3);
        part.gap_percent = 0;
        for (int t = 0; t < 3 - i; t++) begin
          add_token(part, 100 * i + t, 500, random_vector(4, 9), random_vector(4, 9), scale_of(0),
                    scale_of(0));
        end
        finish_part(part);
      end
    endfunction

    function void case_subnormal_nan();
      test_part part;
      part = start_part("subnormal_nan", 2, 1'b1, 127, 32'h3DB5_04F3);
      for (int r = 0; r < 16 && r < ROWS; r++) begin
        for (int n = 0; n < 20; n++)
        set_query(part, r, pick(HEAD_DIM), {1'b0, 8'h00, 7'(random64())});
      end
      for (int t = 0; t < 10; t++) begin
        logic [TOKEN_BITS-1:0] key;
        logic [TOKEN_BITS-1:0] value;
        for (int d = 0; d < HEAD_DIM; d++) begin
          key[d*8+:8]   = special_e4m3();
          value[d*8+:8] = special_e4m3();
        end
        add_token(part, BASE_POS + t, BASE_POS + 64, key, value, scale_of(-3), scale_of(0));
      end
      finish_part(part);
    endfunction

    function void case_zero_q();
      test_part part;
      part = start_part("zero_q", 2, 1'b1, 127, 32'h3DB5_04F3);
      for (int r = 0; r < GROUP_HEADS; r++) begin
        for (int d = 0; d < HEAD_DIM; d++)
        set_query(part, r, d, (d % 2 == 0) ? 16'h0000 : 16'h8000);
      end
      for (int t = 0; t < 8; t++) begin
        add_token(part, BASE_POS + t, BASE_POS + 64, random_vector(4, 9), random_vector(4, 9),
                  scale_of(1), scale_of(0));
      end
      finish_part(part);
    endfunction

    function void case_extremes();
      test_part part;
      part = start_part("extremes", 1, 1'b1, 127, 32'h3DB5_04F3);
      for (int t = 0; t < 16; t++) begin
        logic [FP32_W-1:0] k_scale;
        case (t % 4)
          0: k_scale = scale_of(90);
          1: k_scale = scale_of(-120);
          2: k_scale = scale_of(12);
          default: k_scale = scale_of(pick(20) - 10);
        endcase
        add_token(part, BASE_POS + t, BASE_POS + 64, (t % 2 == 0) ? aligned_key(part, 0, 14
                  ) : random_vector(1, 15), random_vector(1, 15), k_scale, scale_of(pick(60) - 30));
      end
      finish_part(part);
    endfunction

    // about 600 equal terms take a running sum past 2^53; the next token then raises the
    // term exponent by two or three, so the add must both grow and align to the new term
    function void case_long_grow();
      test_part part;
      logic [TOKEN_BITS-1:0] key;
      logic [TOKEN_BITS-1:0] value;
      logic [FP32_W-1:0] k_scale;
      longint score;
      longint ceiling;
      longint delta;
      longint unsigned sig_p;
      model_acc_t sum;
      bit found;
      int crossing;
      part = start_part("long_grow", 1, 1'b1, 127, 32'h3DB5_04F3);
      key  = aligned_key(part, 0, 6);
      for (int d = 0; d < HEAD_DIM; d++) value[d*8+:8] = (d % 3 == 0) ? 8'hFE : 8'h7E;

      // a row 0 score in [2.2, 2.8), so doubling it raises its whole part by two or three
      found = 1'b0;
      for (int key_exp = -40; key_exp < 40 && !found; key_exp++) begin
        for (int step = 0; step < 16 && !found; step++) begin
          k_scale = {1'b0, 8'(127 + key_exp), 23'(step << 19)};
          score   = model_score(part.q_set[0], key, k_scale, part.factor);
          found   = score >= 64'sd11 <<< 30 && score < 64'sd14 <<< 30;
        end
      end
      if (!found) $fatal(1, "long_grow: no key scale gives the wanted score");

      ceiling = (score + (64'sd1 <<< 32) - 1) >>> 32;
      delta = score - (ceiling <<< 32);
      sig_p = model_exp2(longint'(delta - ((delta >>> 32) <<< 32)));
      sum.empty = 1'b1;
      crossing = 0;
      while (sum.empty || sum.value < (64'sd1 <<< 53)) begin
        sum = acc_add(sum, sig_p << 4, int'(delta >>> 32) - 35, 1'b0);
        crossing++;
      end

      for (int t = 0; t < crossing + 60; t++) begin
        logic [FP32_W-1:0] scale;
        scale = (t < crossing) ? k_scale : {k_scale[31:23] + 9'd1, k_scale[22:0]};
        add_token(part, t, 2000, key, value, scale, 32'h3F80_0000);
      end
      finish_part(part);
    endfunction

    // exact halfway cases of the dot product and score roundings
    function void case_rounding_ties();
      test_part part;
      longint unsigned sig_page;
      int shift_page;
      int page_exp;
      int trailing;
      int key_exp;
      logic [FP32_W-1:0] k_scale;
      part = start_part("rounding_ties", 1, 1'b1, 127, 32'h3DB5_04F3);

      // a single product 2^34 gives a 2^31 dot significand; the score then rounds exactly
      // half way when 2^31 * page factor is shifted right by 32 plus its trailing zeros
      key_exp = 0;
      do begin
        k_scale = {1'b0, 8'(127 + key_exp), 23'h40_0400};
        round32(longint'(part.factor.sig) * longint'({1'b1, k_scale[22:0]}), sig_page, shift_page);
        page_exp = int'(part.factor.exp) + int'(k_scale[30:23]) - 150 + shift_page;
        trailing = 0;
        while (sig_page[trailing] == 1'b0) trailing++;
        key_exp++;
      end while (101 - trailing - page_exp - 8 < 40);

      for (int r = 0; r < GROUP_HEADS; r++) begin
        for (int d = 0; d < HEAD_DIM; d++) set_query(part, r, d, 16'h0000);
      end
      for (int r = 0; r < 4; r++) begin
        set_query(part, r, r, {r % 2 == 1, 8'(101 - trailing - page_exp - 8 - r / 2), 7'h00});
      end
      // rows 4 to 7: 2^34 + 4 ties to even, 2^34 + 12 rounds up, scaled to a score near 2^10
      for (int r = 4; r < GROUP_HEADS; r++) begin
        set_query(part, r, 4, {1'b0, 8'(105 - page_exp), 7'h00});
        set_query(part, r, 5, {1'b0, 8'(73 - page_exp), 7'h00});
        set_query(part, r, 6, {r >= 6, 8'(74 - page_exp), 7'h00});
      end
      for (int t = 0; t < 8; t++) begin
        logic [TOKEN_BITS-1:0] key;
        key = '0;
        for (int d = 0; d < 4; d++) key[d*8+:8] = 8'h40;
        key[4*8+:8] = 8'h40;
        key[5*8+:8] = (t % 4 == 3) ? 8'hC0 : 8'h40;
        key[6*8+:8] = (t % 2 == 1) ? 8'h40 : 8'h00;
        add_token(part, BASE_POS + t, BASE_POS + 64, key, random_vector(3, 12), k_scale, scale_of(0
                  ));
      end
      finish_part(part);
    endfunction

    function void build_cases();
      for (int r = 0; r < ROWS; r++) mirror_known[r] = 1'b0;
      case_random_dots();
      case_cancellation();
      case_masks();
      case_empty_row();
      case_late_large();
      case_moving_max();
      case_kill();
      case_back_to_back();
      case_subnormal_nan();
      case_zero_q();
      case_extremes();
      case_long_grow();
      case_rounding_ties();
      random_part("interrupted", 4, 60, 1'b1);
      interrupted = parts.size() - 1;
      phase_two_start = parts.size();
      for (int i = 0; i < 3; i++) random_part("after_reset", 1 + pick(4), 1 + pick(20), 1'b1);
    endfunction

  endclass

  // verilator lint_on DECLFILENAME
  // verilator lint_on UNUSEDSIGNAL

  test_builder builder;
  test_part    parts           [$];
  int          phase_two_start;
  int          interrupted;
  bit          restart;

  // the agents below are testbench processes on the clock edge: they keep their own state with
  // blocking assignments and share the in-flight queues
  // verilator lint_off BLKSEQ
  // verilator lint_off MULTIDRIVENPROC

  // scoreboard, one pair of counters per process
  int          score_passed;
  int          score_failed;
  int          drain_passed;
  int          drain_failed;
  int          other_failed;
  int          cycle;

  function automatic int failures();
    return score_failed + drain_failed + other_failed;
  endfunction

  function automatic void report(input string what);
    if (failures() <= SHOW_LIMIT) $display("tb_compute: mismatch at cycle %0d: %s", cycle, what);
  endfunction

  // query loader
  int load_part;
  int load_row;
  int load_quarter;
  bit load_wait;

  always @(posedge clk) begin
    query.wr_valid <= 1'b0;
    query.commit   <= 1'b0;
    query.wr_data  <= AXI_DATA_W'(builder.random_bits());
    if (!rst_n) begin
      load_part    <= restart ? phase_two_start : 0;
      load_row     <= 0;
      load_quarter <= 0;
      load_wait    <= 1'b1;
    end else if (load_wait) begin
      load_wait <= 1'b0;
    end else if (load_part < parts.size() && query.shadow_free && builder.pick(100) >= 10) begin
      test_part part;
      part = parts[load_part];
      if (part.load && load_row < GROUP_HEADS * part.qtok && load_row < ROWS) begin
        query.wr_valid   <= 1'b1;
        query.wr_row     <= INDEX_W'(load_row);
        query.wr_quarter <= QUARTER_W'(load_quarter);
        for (int j = 0; j < LANES_PER_BEAT; j++) begin
          query.wr_data[j*BF16_W+:BF16_W] <= part.q_set[load_row][load_quarter*LANES_PER_BEAT+j];
        end
        if (load_quarter == QUARTERS - 1) begin
          load_quarter <= 0;
          load_row     <= load_row + 1;
        end else begin
          load_quarter <= load_quarter + 1;
        end
      end else begin
        query.commit <= 1'b1;
        query.factor <= part.factor;
        load_part    <= load_part + 1;
        load_row     <= 0;
        load_wait    <= 1'b1;
      end
    end
  end

  // k stream with query and drain credits
  int                         send_part;
  int                         send_token;
  int                         query_credits;
  int                         drain_credits;
  logic      [TOKEN_BITS-1:0] pending_v     [$];
  test_token                  pending_score [$];

  always @(posedge clk) begin
    kv.tok_valid <= 1'b0;
    kv.tok       <= token_t'($bits(token_t)'(builder.random_bits()));
    kv.k_data    <= builder.random_bits();
    if (!rst_n) begin
      send_part     <= restart ? phase_two_start : 0;
      send_token    <= 0;
      query_credits <= 0;
      drain_credits <= 1;
      pending_v.delete();
      pending_score.delete();
    end else begin
      int queries;
      int drains;
      queries = query_credits + int'(query.commit);
      drains  = drain_credits + int'(drain.free);
      if (send_part < parts.size()) begin
        test_part  part;
        test_token token;
        part  = parts[send_part];
        token = part.tokens[send_token];
        if ((!token.tok.first || queries > 0) && (!token.tok.last || drains > 0) && builder.pick(
                100
            ) >= part.gap_percent) begin
          kv.tok_valid <= 1'b1;
          kv.tok       <= token.tok;
          kv.k_data    <= token.key;
          if (token.tok.first) queries--;
          if (token.tok.last) drains--;
          if (!token.tok.kill) pending_v.push_back(token.value);
          pending_score.push_back(token);
          if (send_token == part.tokens.size() - 1) begin
            send_part  <= send_part + 1;
            send_token <= 0;
          end else begin
            send_token <= send_token + 1;
          end
        end
      end
      query_credits <= queries;
      drain_credits <= drains;
    end
  end

  // v data exactly V_PULL_LATENCY cycles after each v_req
  logic [TOKEN_BITS-1:0] v_line[V_PULL_LATENCY];

  always @(posedge clk) begin
    if (rst_n && kv.v_req) begin
      if (pending_v.size() == 0) begin
        other_failed++;
        report("v_req without a token waiting for v");
      end else v_line[0] <= pending_v.pop_front();
    end else begin
      v_line[0] <= builder.random_bits();
    end
    for (int i = 1; i < V_PULL_LATENCY; i++) v_line[i] <= v_line[i-1];
  end

  assign kv.v_data = v_line[V_PULL_LATENCY-1];

  // scores seen inside the array
  always @(posedge clk) begin
    if (rst_n && dut.score_bus.valid) begin
      if (pending_score.size() == 0) begin
        score_failed++;
        report("score beat without a token");
      end else begin
        test_token token;
        bit good;
        token = pending_score.pop_front();
        good  = dut.score_bus.masked == token.masked && dut.score_bus.tok == token.tok;
        for (int r = 0; r < ROWS; r++) begin
          if (!token.masked[r] && dut.score_bus.score[r] != token.score[r][SCORE_W-1:0]) begin
            good = 1'b0;
            if (failures() < SHOW_LIMIT) begin
              $display("  row %0d pos %0d: score %h, expected %h", r, token.tok.pos,
                       dut.score_bus.score[r], token.score[r][SCORE_W-1:0]);
            end
          end
        end
        if (good) begin
          score_passed++;
        end else begin
          score_failed++;
          report($sformatf("score beat of position %0d", token.tok.pos));
        end
      end
    end
  end

  // drain reader
  typedef enum logic [1:0] {
    READ_IDLE,
    READ_BUSY,
    READ_FREE,
    READ_HOLD
  } read_state_e;

  read_state_e read_state;
  int          drain_part;
  int          read_index;
  int          read_checked;
  int          read_delay;
  int          read_issued  [$];
  bit          read_moved   [$];
  bit          read_enable;
  int          read_select;
  int          read_data;
  bit          drain_good;
  bit          free_q;
  bit          free_early;
  bit          early_armed;
  bit          early_armed_q;
  bit          idle_q;
  bit          early_next;

  function automatic void check_beat(input int index);
    test_part part;
    int row;
    int quarter;
    part = parts[drain_part];
    row = index / QUARTERS;
    quarter = index % QUARTERS;
    for (int i = 0; i < LANES_PER_BEAT; i++) begin
      if (!acc_matches(drain.rd_acc[i], part.acc[row][quarter*LANES_PER_BEAT+i])) begin
        drain_good = 1'b0;
        if (failures() < SHOW_LIMIT) begin
          $display("  %s row %0d lane %0d: got %0d %h %0d, expected %0d %h %0d", part.name, row,
                   quarter * LANES_PER_BEAT + i, drain.rd_acc[i].empty, drain.rd_acc[i].value,
                   drain.rd_acc[i].exp, part.acc[row][quarter*LANES_PER_BEAT+i].empty,
                   part.acc[row][quarter*LANES_PER_BEAT+i].value,
                   part.acc[row][quarter*LANES_PER_BEAT+i].exponent);
        end
      end
    end
    if (quarter == 0) begin
      model_row_t want;
      acc_t got_sum;
      want = part.state[row];
      got_sum = acc_t'(drain.rd_state[$bits(acc_t)-1:0]);
      if (drain.rd_state.empty != want.empty || (!want.empty
          && (drain.rd_state.ref_max != want.ref_max[REF_MAX_W-1:0]
          || drain.rd_state.offset != want.offset[OFFSET_W-1:0]))
          || !acc_matches(
              got_sum, want.total
          )) begin
        drain_good = 1'b0;
        if (failures() < SHOW_LIMIT) begin
          $display("  %s row %0d state: got %0d %0d %0d sum %0d %h %0d, expected %0d %0d %0d",
                   part.name, row, drain.rd_state.empty, $signed(drain.rd_state.ref_max),
                   drain.rd_state.offset, got_sum.empty, got_sum.value, got_sum.exp, want.empty,
                   want.ref_max, want.offset);
          $display("    sum expected %0d %h %0d", want.total.empty, want.total.value,
                   want.total.exponent);
        end
      end
    end
  endfunction

  // Every other kill set is freed in its load cycle, the first cycle of drain.valid, so
  // free is combinational there. It is formed from registered copies of the reader state
  // to avoid a race with the blocking updates of the reader.
  assign free_early = early_armed_q && idle_q && drain.valid;
  assign drain.free = free_q || free_early;

  function automatic bit arm_early();
    if (drain_part >= parts.size() || !parts[drain_part].killed) return 1'b0;
    early_next = !early_next;
    return !early_next;
  endfunction

  // The drain read moves in cycles with rd_enable set, and the data of an address is on
  // rd_acc after its second move. The model follows the drives one cycle late.
  always @(posedge clk) begin
    free_q           <= 1'b0;
    drain.rd_row     <= INDEX_W'(builder.random64());
    drain.rd_quarter <= QUARTER_W'(builder.random64());
    read_enable = builder.pick(100) >= 15;
    drain.rd_enable <= read_enable;
    if (!rst_n) begin
      read_state = READ_IDLE;
      drain_part = restart ? phase_two_start : 0;
      read_issued.delete();
      read_moved.delete();
      read_select = -1;
      read_data = -1;
      early_next = 1'b0;
      early_armed = arm_early();
    end else begin
      if (read_issued.size() == 2) begin
        int index;
        index = read_issued.pop_front();
        if (read_moved.pop_front()) begin
          read_data   = read_select;
          read_select = index;
        end
        if (read_data >= 0) begin
          check_beat(read_data);
          read_checked++;
          read_data = -1;
        end
      end
      read_moved.push_back(read_enable);
      case (read_state)
        READ_IDLE: begin
          read_issued.push_back(-1);
          if (drain.valid) begin
            test_part  part;
            test_token last;
            if (drain_part >= parts.size()) $fatal(1, "tb_compute: drain with no partition left");
            part = parts[drain_part];
            last = part.tokens[$];
            drain_good = drain.kill == part.killed && drain.tok == last.tok;
            if (!drain_good && failures() < SHOW_LIMIT) begin
              $display("  %s drain: kill %0d pos %0d", part.name, drain.kill, drain.tok.pos);
            end
            read_index   = 0;
            read_checked = 0;
            read_delay   = builder.pick(8);
            read_state   = part.killed ? READ_FREE : READ_BUSY;
            if (early_armed) begin
              if (drain_good) drain_passed++;
              else begin
                drain_failed++;
                report($sformatf("drain of %s, freed in its load cycle", part.name));
              end
              drain_part++;
              read_state = READ_HOLD;
            end
          end
        end
        READ_BUSY: begin
          if (read_enable && read_index < ROWS * QUARTERS && builder.pick(100) >= 10) begin
            drain.rd_row     <= INDEX_W'(read_index / QUARTERS);
            drain.rd_quarter <= QUARTER_W'(read_index % QUARTERS);
            read_issued.push_back(read_index);
            read_index++;
          end else begin
            read_issued.push_back(-1);
          end
          if (read_checked == ROWS * QUARTERS) read_state = READ_FREE;
        end
        READ_FREE: begin
          read_issued.push_back(-1);
          if (read_delay == 0) begin
            if (drain_good) begin
              drain_passed++;
            end else begin
              drain_failed++;
              report($sformatf("drain of %s", parts[drain_part].name));
            end
            free_q <= 1'b1;
            drain_part++;
            read_state = READ_HOLD;
          end else begin
            read_delay--;
          end
        end
        default: begin
          read_issued.push_back(-1);
          read_state  = READ_IDLE;
          early_armed = arm_early();
        end
      endcase
    end
    idle_q        <= read_state == READ_IDLE;
    early_armed_q <= early_armed;
  end

  // verilator lint_on MULTIDRIVENPROC
  // verilator lint_on BLKSEQ

  // progress watchdog
  localparam int unsigned STALL_LIMIT = 10000;

  logic progress;
  int unsigned stall_cycles = 0;

  assign progress = kv.tok_valid || query.commit || drain.free;

  always @(posedge clk) begin
    if (!rst_n || progress) stall_cycles <= 0;
    else stall_cycles <= stall_cycles + 1;
    if (stall_cycles >= STALL_LIMIT)
      $fatal(1, "tb_compute: no progress for %0d cycles", STALL_LIMIT);
  end

  // run
  initial begin
    string seed_name;
    restart = 1'b0;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "compute-unit-first";
    builder = new();
    builder.seed_from(seed_name);
    builder.build_cases();
    parts = builder.parts;
    interrupted = builder.interrupted;
    phase_two_start = builder.phase_two_start;
    $display("tb_compute: %0d rows, %0d partitions, seed %s", ROWS, parts.size(), seed_name);

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // reset with the interrupted partition half way through the array
    wait (drain_part == interrupted && send_part == interrupted && send_token >= 30);
    repeat (12) @(posedge clk);
    restart = 1'b1;
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    wait (drain_part == parts.size());
    repeat (40) @(posedge clk);
    if (pending_v.size() != 0 || pending_score.size() != 0) begin
      other_failed++;
      report("tokens left in flight");
    end
    $display("tb_compute: %0d passed, %0d failed", score_passed + drain_passed, failures());
    if (failures() != 0) $fatal(1, "tb_compute: failed");
    $finish;
  end

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= CYCLE_LIMIT) begin
      $display("tb_compute: sending %0d.%0d, loading %0d, draining %0d, credits %0d %0d",
               send_part, send_token, load_part, drain_part, query_credits, drain_credits);
      $fatal(1, "tb_compute: watchdog expired after %0d cycles", cycle);
    end
  end

endmodule
