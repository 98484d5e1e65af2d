// Real unit of a lane that rounds s1*a*b + s2*c*d + e to binary32 once.
module hk_cfma_real
  import hk_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic         [HK_LANE_STAGES-1:0] enable_i,     // stage k loads with enable_i[k-1]
    input  f16_t                              a_i,
    input  f16_t                              b_i,
    input  logic                              negate_ab_i,
    input  f16_t                              c_i,
    input  f16_t                              d_i,
    input  logic                              negate_cd_i,
    input  f32_t                              e_i,
    output f32_t                              result_o,
    output lane_status_t                      status_o
);

  `include "hk_assert.svh"

  // ---------------------------------------------------------------------------
  // WIDTHS AND WINDOW
  // ---------------------------------------------------------------------------
  localparam int unsigned HALF_EXP_W = 5;
  localparam int unsigned HALF_MAN_W = 10;
  localparam int unsigned HALF_SIG_W = HALF_MAN_W + 1;
  localparam int unsigned HALF_SIGN = HALF_EXP_W + HALF_MAN_W;
  localparam int unsigned PROD_W = 2 * HALF_SIG_W;
  localparam int unsigned CSA_COUNT = HALF_SIG_W - 2;
  localparam int unsigned CSA_ROWS = HALF_SIG_W + 2 * CSA_COUNT;
  localparam int unsigned PROD_EXP_W = HALF_EXP_W + 1;
  localparam int unsigned PROD_EXP_MIN = 2;
  localparam int unsigned PROD_EXP_MAX = 60;
  localparam int unsigned ALIGN_W = PROD_W + PROD_EXP_MAX - PROD_EXP_MIN;
  localparam int unsigned PSUM_W = ALIGN_W + 1;
  localparam int unsigned SINGLE_EXP_W = 8;
  localparam int unsigned SINGLE_MAN_W = 23;
  localparam int unsigned SINGLE_SIG_W = SINGLE_MAN_W + 1;
  localparam int unsigned SINGLE_SIGN = SINGLE_EXP_W + SINGLE_MAN_W;
  localparam logic [SINGLE_EXP_W-1:0] SINGLE_EXP_MAX = '1;

  // Window bit i weighs 2^(i-75). The product sum sits at bits 27 to 107 and
  // bit 0 collects the addend bits below 2^-74 as a sticky bit.
  localparam int unsigned WIN_W = 134;
  localparam int unsigned WIN_PSUM_POS = 27;
  localparam int unsigned WIN_STICKY_LIMIT = 107;  // lowest leading bit with a sticky is 26
  localparam int unsigned WIN_EXP_BIAS = 185;  // biased exponent of window bit 133
  localparam int unsigned WIN_SIG_LSB = WIN_W - SINGLE_SIG_W;

  // The addend is shifted on its own 2^-149 grid. At exponent 185 and above
  // the product sum is below a quarter ulp of the addend, so it shrinks to a
  // sticky bit and the addend stays at the position of exponent 184.
  localparam int unsigned ADDEND_EXP_BIG = 185;
  localparam int unsigned ADDEND_EXP_TOP = ADDEND_EXP_BIG - 1;
  localparam int unsigned FIELD_W = ADDEND_EXP_TOP - 1 + SINGLE_SIG_W;
  localparam int unsigned FIELD_STICKY_W = 75;
  localparam int unsigned OFFSET_W = 7;

  localparam int unsigned SHIFT_W = $clog2(WIN_W);
  localparam int unsigned EXP_W = 10;

  // ---------------------------------------------------------------------------
  // STAGE 1: CLASSIFY AND MULTIPLY
  // ---------------------------------------------------------------------------
  f16_t [3:0] half;
  logic [3:0] half_nan;
  logic [3:0] half_inf;
  logic [3:0] half_zero;
  logic [3:0][HALF_SIG_W-1:0] half_sig;
  logic [3:0][HALF_EXP_W-1:0] half_exp;

  assign half = {d_i, c_i, b_i, a_i};

  // operand classes
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      half_nan[i] = (half[i][HALF_MAN_W+:HALF_EXP_W] == '1) && (half[i][HALF_MAN_W-1:0] != '0);
      half_inf[i] = (half[i][HALF_MAN_W+:HALF_EXP_W] == '1) && (half[i][HALF_MAN_W-1:0] == '0);
      half_zero[i] = half[i][HALF_SIGN-1:0] == '0;
      half_sig[i] = {half[i][HALF_MAN_W+:HALF_EXP_W] != '0, half[i][HALF_MAN_W-1:0]};
      half_exp[i]  = (half[i][HALF_MAN_W+:HALF_EXP_W] == '0) ? HALF_EXP_W'(1) : half[i][HALF_MAN_W+:HALF_EXP_W];
    end
  end

  // Stage 1 starts late behind the operand ports, so it holds no carry chain.
  // Each product leaves it as a carry-save pair, and stage 2 adds the pair.
  logic [PROD_W-1:0] csa_row[2][CSA_ROWS];
  logic [1:0][PROD_W-1:0] prod_sum_d;
  logic [1:0][PROD_W-1:0] prod_carry_d;
  logic [1:0][PROD_EXP_W-1:0] prod_exp_d;
  logic [1:0] prod_sign_d;
  logic [1:0] prod_invalid;
  logic [1:0] prod_nan;
  logic [1:0] prod_inf;

  // Each compressor takes the three oldest rows. Carries out of the top bit
  // drop, because the pair only has to add up modulo 2^22.
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      for (int unsigned row = 0; row < HALF_SIG_W; row++) begin
        csa_row[j][row] = half_sig[2*j+1][row] ? PROD_W'(half_sig[2*j]) << row : '0;
      end
      for (int unsigned step = 0; step < CSA_COUNT; step++) begin
        csa_row[j][HALF_SIG_W+2*step] = csa_row[j][3*step] ^ csa_row[j][3*step+1] ^
            csa_row[j][3*step+2];
        csa_row[j][HALF_SIG_W+2*step+1] = ((csa_row[j][3*step] & csa_row[j][3*step+1]) |
            (csa_row[j][3*step] & csa_row[j][3*step+2]) |
            (csa_row[j][3*step+1] & csa_row[j][3*step+2])) << 1;
      end
      prod_sum_d[j]   = csa_row[j][CSA_ROWS-2];
      prod_carry_d[j] = csa_row[j][CSA_ROWS-1];
    end
  end

  // product exponents and classes
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      prod_exp_d[j] = PROD_EXP_W'(half_exp[2*j]) + PROD_EXP_W'(half_exp[2*j+1]);
      prod_invalid[j] = (half_inf[2*j] && half_zero[2*j+1]) || (half_zero[2*j] && half_inf[2*j+1]);
      prod_nan[j] = half_nan[2*j] || half_nan[2*j+1] || prod_invalid[j];
      prod_inf[j] = (half_inf[2*j] || half_inf[2*j+1]) && !prod_nan[j];
    end
  end

  // product signs
  assign prod_sign_d[0] = a_i[HALF_SIGN] ^ b_i[HALF_SIGN] ^ negate_ab_i;
  assign prod_sign_d[1] = c_i[HALF_SIGN] ^ d_i[HALF_SIGN] ^ negate_cd_i;

  // special cases
  logic addend_nan;
  logic addend_inf;
  logic inf_positive;
  logic inf_negative;
  logic special_nan_d;
  logic special_inf_d;
  logic invalid_d;

  assign addend_nan = (e_i[SINGLE_MAN_W+:SINGLE_EXP_W] == '1) && (e_i[SINGLE_MAN_W-1:0] != '0);
  assign addend_inf = (e_i[SINGLE_MAN_W+:SINGLE_EXP_W] == '1) && (e_i[SINGLE_MAN_W-1:0] == '0);
  assign inf_positive = (prod_inf[0] && !prod_sign_d[0]) || (prod_inf[1] && !prod_sign_d[1]) ||
      (addend_inf && !e_i[SINGLE_SIGN]);
  assign inf_negative = (prod_inf[0] && prod_sign_d[0]) || (prod_inf[1] && prod_sign_d[1]) ||
      (addend_inf && e_i[SINGLE_SIGN]);
  assign invalid_d = (|prod_invalid) || (inf_positive && inf_negative);
  assign special_nan_d = (|prod_nan) || addend_nan || (inf_positive && inf_negative);
  assign special_inf_d = inf_positive || inf_negative;

  // stage 1 registers
  logic [1:0][PROD_W-1:0] prod_sum_q;
  logic [1:0][PROD_W-1:0] prod_carry_q;
  logic [1:0][PROD_EXP_W-1:0] prod_exp_q;
  logic [1:0] prod_sign_q;
  f32_t mul_addend_q;
  logic mul_nan_q;
  logic mul_inf_q;
  logic mul_inf_sign_q;
  logic mul_invalid_q;

  always_ff @(posedge clk_i) begin
    if (enable_i[0]) begin
      prod_sum_q <= prod_sum_d;
      prod_carry_q <= prod_carry_d;
      prod_exp_q <= prod_exp_d;
      prod_sign_q <= prod_sign_d;
      mul_addend_q <= e_i;
      mul_nan_q <= special_nan_d;
      mul_inf_q <= special_inf_d;
      mul_inf_sign_q <= inf_negative;
      mul_invalid_q <= invalid_d;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: PRODUCT SUM AND ADDEND ALIGNMENT
  // ---------------------------------------------------------------------------
  // exact sum on 2^-48 grid
  logic [1:0][PROD_W-1:0] prod;
  logic [1:0][ALIGN_W-1:0] aligned;
  logic psum_subtract;
  logic [PSUM_W:0] psum_first;
  logic [PSUM_W-1:0] psum_second;
  logic psum_negative;
  logic [PSUM_W-1:0] psum_d;
  logic psum_sign_d;
  logic psum_nonzero_d;
  logic products_negative_zero;

  // resolve and align products
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      prod[j] = prod_sum_q[j] + prod_carry_q[j];
      aligned[j] = ALIGN_W'(prod[j]) << (prod_exp_q[j] - PROD_EXP_W'(PROD_EXP_MIN));
    end
  end

  // signed product sum
  assign psum_subtract = prod_sign_q[0] ^ prod_sign_q[1];
  assign psum_first = (PSUM_W + 1)'(aligned[0]) +
      (psum_subtract ? ~(PSUM_W + 1)'(aligned[1]) : (PSUM_W + 1)'(aligned[1])) +
      (PSUM_W + 1)'(psum_subtract);
  assign psum_second = PSUM_W'(aligned[1]) - PSUM_W'(aligned[0]);
  assign psum_negative = psum_subtract && psum_first[PSUM_W];
  assign psum_d = psum_negative ? psum_second : psum_first[PSUM_W-1:0];
  assign psum_sign_d = psum_negative ? prod_sign_q[1] : prod_sign_q[0];
  assign psum_nonzero_d = ((prod[0] != '0) || (prod[1] != '0)) &&
      !(psum_subtract && (aligned[0] == aligned[1]));
  assign products_negative_zero = (prod[0] == '0) && prod_sign_q[0] &&
      (prod[1] == '0) && prod_sign_q[1];

  // addend placement
  logic [SINGLE_EXP_W-1:0] addend_exp;
  logic [SINGLE_SIG_W-1:0] addend_sig;
  logic addend_big;
  logic [SINGLE_EXP_W-1:0] addend_shift;
  logic [FIELD_W-1:0] addend_field;
  logic [WIN_W-1:0] addend_win_d;
  logic [OFFSET_W-1:0] offset_d;
  logic addend_zero;

  // addend window
  assign addend_exp = (mul_addend_q[SINGLE_MAN_W+:SINGLE_EXP_W] == '0) ? SINGLE_EXP_W'(1) : mul_addend_q[SINGLE_MAN_W+:SINGLE_EXP_W];
  assign addend_sig = {
    mul_addend_q[SINGLE_MAN_W+:SINGLE_EXP_W] != '0, mul_addend_q[SINGLE_MAN_W-1:0]
  };
  assign addend_big = addend_exp >= SINGLE_EXP_W'(ADDEND_EXP_BIG);
  assign addend_shift = (addend_big ? SINGLE_EXP_W'(ADDEND_EXP_TOP) : addend_exp) - 1'b1;
  assign addend_field = FIELD_W'(addend_sig) << addend_shift;
  assign addend_win_d = {
    1'b0, addend_field[FIELD_W-1:FIELD_STICKY_W], |addend_field[FIELD_STICKY_W-1:0]
  };
  assign offset_d = addend_big ? OFFSET_W'(addend_exp - SINGLE_EXP_W'(ADDEND_EXP_TOP)) : '0;
  assign addend_zero = mul_addend_q[SINGLE_SIGN-1:0] == '0;

  // zero product sum bypass
  logic direct_d;
  f32_t direct_value_d;

  always_comb begin
    if (mul_nan_q) begin
      direct_value_d = HK_F32_QNAN;
    end else if (mul_inf_q) begin
      direct_value_d = {mul_inf_sign_q, SINGLE_EXP_MAX, SINGLE_MAN_W'(0)};
    end else if (addend_zero) begin
      direct_value_d = {products_negative_zero && mul_addend_q[SINGLE_SIGN], SINGLE_SIGN'(0)};
    end else begin
      direct_value_d = mul_addend_q;
    end
  end

  assign direct_d = mul_nan_q || mul_inf_q || !psum_nonzero_d;

  // stage 2 registers
  logic [PSUM_W-1:0] psum_q;
  logic psum_sign_q;
  logic psum_nonzero_q;
  logic [WIN_W-1:0] addend_win_q;
  logic addend_sign_q;
  logic addend_big_q;
  logic [OFFSET_W-1:0] psum_offset_q;
  logic psum_direct_q;
  f32_t psum_direct_value_q;
  logic psum_nan_q;
  logic psum_invalid_q;

  always_ff @(posedge clk_i) begin
    if (enable_i[1]) begin
      psum_q <= psum_d;
      psum_sign_q <= psum_sign_d;
      psum_nonzero_q <= psum_nonzero_d;
      addend_win_q <= addend_win_d;
      addend_sign_q <= mul_addend_q[SINGLE_SIGN];
      addend_big_q <= addend_big;
      psum_offset_q <= offset_d;
      psum_direct_q <= direct_d;
      psum_direct_value_q <= direct_value_d;
      psum_nan_q <= mul_nan_q;
      psum_invalid_q <= mul_invalid_q;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: ADDEND SUM
  // ---------------------------------------------------------------------------
  logic [WIN_W-1:0] psum_win;
  logic sum_subtract;
  logic [WIN_W:0] sum_first;
  logic [WIN_W-1:0] sum_second;
  logic sum_negative;
  logic [WIN_W-1:0] sum_d;
  logic sum_sign_d;

  assign psum_win = addend_big_q ? WIN_W'(psum_nonzero_q) : WIN_W'(psum_q) << WIN_PSUM_POS;
  assign sum_subtract = psum_sign_q ^ addend_sign_q;
  assign sum_first = (WIN_W + 1)'(psum_win) +
      (sum_subtract ? ~(WIN_W + 1)'(addend_win_q) : (WIN_W + 1)'(addend_win_q)) +
      (WIN_W + 1)'(sum_subtract);
  assign sum_second = addend_win_q - psum_win;
  assign sum_negative = sum_subtract && sum_first[WIN_W];
  assign sum_d = sum_negative ? sum_second : sum_first[WIN_W-1:0];
  assign sum_sign_d = sum_negative ? addend_sign_q : psum_sign_q;

  logic [WIN_W-1:0] sum_q;
  logic sum_sign_q;
  logic [OFFSET_W-1:0] sum_offset_q;
  logic sum_direct_q;
  f32_t sum_direct_value_q;
  logic sum_nan_q;
  logic sum_invalid_q;

  always_ff @(posedge clk_i) begin
    if (enable_i[2]) begin
      sum_q <= sum_d;
      sum_sign_q <= sum_sign_d;
      sum_offset_q <= psum_offset_q;
      sum_direct_q <= psum_direct_q;
      sum_direct_value_q <= psum_direct_value_q;
      sum_nan_q <= psum_nan_q;
      sum_invalid_q <= psum_invalid_q;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 4: LEADING-ZERO COUNT
  // ---------------------------------------------------------------------------
  logic [SHIFT_W-1:0] lzc_count_d;
  logic lzc_zero_d;

  hk_cfma_lzc #(
      .WIDTH(WIN_W)
  ) u_lzc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(sum_q),
      .count_o(lzc_count_d),
      .zero_o (lzc_zero_d)
  );

  logic [WIN_W-1:0] lzc_sum_q;
  logic [SHIFT_W-1:0] lzc_shift_q;
  logic lzc_zero_q;
  logic lzc_sign_q;
  logic [OFFSET_W-1:0] lzc_offset_q;
  logic lzc_direct_q;
  f32_t lzc_direct_value_q;
  logic lzc_nan_q;
  logic lzc_invalid_q;

  always_ff @(posedge clk_i) begin
    if (enable_i[3]) begin
      lzc_sum_q <= sum_q;
      lzc_shift_q <= lzc_count_d;
      lzc_zero_q <= lzc_zero_d;
      lzc_sign_q <= sum_sign_q;
      lzc_offset_q <= sum_offset_q;
      lzc_direct_q <= sum_direct_q;
      lzc_direct_value_q <= sum_direct_value_q;
      lzc_nan_q <= sum_nan_q;
      lzc_invalid_q <= sum_invalid_q;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 5: NORMALIZE
  // ---------------------------------------------------------------------------
  logic [WIN_W-1:0] normalized;
  logic [EXP_W-1:0] norm_exp_d;

  assign normalized = lzc_sum_q << lzc_shift_q;
  assign norm_exp_d = EXP_W'(WIN_EXP_BIAS) + EXP_W'(lzc_offset_q) - EXP_W'(lzc_shift_q);

  logic [SINGLE_SIG_W-1:0] norm_sig_q;
  logic norm_round_q;
  logic norm_sticky_q;
  logic [EXP_W-1:0] norm_exp_q;
  logic norm_zero_q;
  logic norm_sign_q;
  logic norm_direct_q;
  f32_t norm_direct_value_q;
  logic norm_nan_q;
  logic norm_invalid_q;

  always_ff @(posedge clk_i) begin
    if (enable_i[4]) begin
      norm_sig_q <= normalized[WIN_W-1:WIN_SIG_LSB];
      norm_round_q <= normalized[WIN_SIG_LSB-1];
      norm_sticky_q <= |normalized[WIN_SIG_LSB-2:0];
      norm_exp_q <= norm_exp_d;
      norm_zero_q <= lzc_zero_q;
      norm_sign_q <= lzc_sign_q;
      norm_direct_q <= lzc_direct_q;
      norm_direct_value_q <= lzc_direct_value_q;
      norm_nan_q <= lzc_nan_q;
      norm_invalid_q <= lzc_invalid_q;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 6: ROUND AND PACK
  // ---------------------------------------------------------------------------
  logic round_up;
  logic [SINGLE_SIG_W:0] rounded;
  logic [EXP_W-1:0] round_exp;
  f32_t result_d;
  lane_status_t status_d;

  assign round_up  = norm_round_q && (norm_sticky_q || norm_sig_q[0]);
  assign rounded   = (SINGLE_SIG_W + 1)'(norm_sig_q) + (SINGLE_SIG_W + 1)'(round_up);
  assign round_exp = norm_exp_q + EXP_W'(rounded[SINGLE_SIG_W]);

  always_comb begin
    if (norm_direct_q) begin
      result_d = norm_direct_value_q;
    end else if (norm_zero_q) begin
      result_d = '0;
    end else begin
      result_d = {norm_sign_q, round_exp[SINGLE_EXP_W-1:0], rounded[SINGLE_MAN_W-1:0]};
    end
  end

  // Finite terms never overflow, because the products stay below 2^33, far
  // under half an ulp of the largest addend (2^103). The status has no
  // overflow bit and NoFiniteOverflow checks the claim.
  assign status_d = '{invalid: norm_invalid_q, nan: norm_nan_q};

  always_ff @(posedge clk_i) begin
    if (enable_i[5]) begin
      result_o <= result_d;
      status_o <= status_d;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  for (genvar j = 0; j < 2; j++) begin : g_prod_check
    `HK_ASSERT(ProductExpInRange,
               enable_i[1] && !mul_nan_q && !mul_inf_q |->
               prod_exp_q[j] >= PROD_EXP_W'(PROD_EXP_MIN) &&
               prod_exp_q[j] <= PROD_EXP_W'(PROD_EXP_MAX))
  end

  `HK_ASSERT(WindowHoldsSum, enable_i[2] && !sum_subtract |-> !sum_first[WIN_W])
  `HK_ASSERT(
      StickyOnlyUnderLargeSum,
      enable_i[4] && !lzc_direct_q && lzc_sum_q[0] |-> lzc_shift_q <= SHIFT_W'(WIN_STICKY_LIMIT))
  `HK_ASSERT(NoFiniteOverflow,
             enable_i[5] && !norm_direct_q && !norm_zero_q |-> round_exp < EXP_W'(SINGLE_EXP_MAX))
  `HK_ASSERT(NormalizedLeadingOne,
             enable_i[5] && !norm_direct_q && !norm_zero_q |-> norm_sig_q[SINGLE_SIG_W-1])

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // operand facts for covers
  logic [               3:0] half_subnormal;
  logic                      subnormal_d;
  logic                      term_nonzero_d;
  logic                      result_normal;
  logic [HK_LANE_STAGES-2:0] subnormal_q;
  logic [HK_LANE_STAGES-2:0] term_nonzero_q;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      half_subnormal[i] = (half[i][HALF_MAN_W+:HALF_EXP_W] == '0) && !half_zero[i];
    end
  end

  assign subnormal_d = |half_subnormal;
  assign term_nonzero_d = (!half_zero[0] && !half_zero[1]) || (!half_zero[2] && !half_zero[3]) ||
      (e_i[SINGLE_SIGN-1:0] != '0);
  assign result_normal = (result_d[SINGLE_MAN_W+:SINGLE_EXP_W] != '0) &&
      (result_d[SINGLE_MAN_W+:SINGLE_EXP_W] != SINGLE_EXP_MAX);

  always_ff @(posedge clk_i) begin
    if (enable_i[0]) begin
      subnormal_q[0] <= subnormal_d;
      term_nonzero_q[0] <= term_nonzero_d;
    end
    for (int unsigned stage = 1; stage < HK_LANE_STAGES - 1; stage++) begin
      if (enable_i[stage]) begin
        subnormal_q[stage] <= subnormal_q[stage-1];
        term_nonzero_q[stage] <= term_nonzero_q[stage-1];
      end
    end
  end

  `HK_COVER(CfmaSubnormalOperand, enable_i[5] && subnormal_q[4] && result_normal)
  `HK_COVER(CfmaCancelZero, enable_i[5] && term_nonzero_q[4] && result_d == '0)
`endif

endmodule
