// Complex binary16 calibration multiply with exact products and one rounding.
module hk_snap_cal
  import hk_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic  [HK_ROW_IDX_W-1:0] index_i,
    input  cf16_t                    u_i,
    input  cf16_t                    g_i,
    output logic                     valid_o,
    output logic  [HK_ROW_IDX_W-1:0] index_o,
    output cf16_t                    x_o,
    output logic                     nonfinite_o
);

  `include "hk_assert.svh"

  // Every finite product is an integer multiple of 2^-48 below 2^80, so each
  // part is summed exactly in fixed point before its single rounding.
  localparam int unsigned MAN_W = 11;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned FIX_W = 80;
  localparam int unsigned SUM_W = FIX_W + 1;
  localparam int unsigned LOW_W = 41;
  localparam int unsigned HIGH_W = FIX_W - LOW_W;
  localparam int unsigned TREE_W = 128;
  localparam int unsigned INDEX_W = $clog2(TREE_W);
  localparam int unsigned EXP_W = 6;
  localparam int unsigned TERMS = 4;
  localparam int unsigned PARTS = 2;
  // the binary16 LSB of a subnormal is 2^-24, bit 24 of the fixed point sum
  localparam int unsigned SUBNORMAL_LSB = 24;
  localparam int unsigned NORMAL_LEAD = SUBNORMAL_LSB + MAN_W - 1;
  localparam logic [15:0] MAG_INF = 16'h7c00;
  // two exponent fields of 1 put a product of significands at 2^-48
  localparam logic [SHIFT_W-1:0] SHIFT_BIAS = SHIFT_W'(2);

  typedef struct packed {
    logic nan;
    logic infinite;
    logic infinite_sign;
    logic zero_sign;
  } special_t;

  // ---------------------------------------------------------------------------
  // OPERAND HELPERS
  // ---------------------------------------------------------------------------
  // Classification helpers look at some bits of their argument only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MAN_W-1:0] significand(input f16_t value);
    return {value[14:10] != 5'h00, value[9:0]};
  endfunction

  function automatic logic [4:0] exponent(input f16_t value);
    return (value[14:10] == 5'h00) ? 5'h01 : value[14:10];
  endfunction

  function automatic logic is_nan(input f16_t value);
    return (value[14:10] == 5'h1f) && (value[9:0] != '0);
  endfunction

  function automatic logic is_inf(input f16_t value);
    return (value[14:10] == 5'h1f) && (value[9:0] == '0);
  endfunction

  function automatic logic is_zero(input f16_t value);
    return value[14:0] == '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // shift to the 2^-48 grid
  function automatic logic [SHIFT_W-1:0] product_shift(input f16_t first, input f16_t second);
    return SHIFT_W'(exponent(first)) + SHIFT_W'(exponent(second)) - SHIFT_BIAS;
  endfunction

  // leading and trailing one trees
  function automatic logic [INDEX_W-1:0] highest_one(input logic [SUM_W-1:0] value);
    logic [TREE_W-1:0] node_valid;
    logic [TREE_W-1:0][INDEX_W-1:0] node_index;
    node_valid = TREE_W'(value);
    for (int unsigned leaf = 0; leaf < TREE_W; leaf++) begin
      node_index[leaf] = INDEX_W'(leaf);
    end
    for (int unsigned level = 0; level < INDEX_W; level++) begin
      for (int unsigned node = 0; node < (TREE_W >> (level + 1)); node++) begin
        node_index[node] = node_valid[2*node+1] ? node_index[2*node+1] : node_index[2*node];
        node_valid[node] = node_valid[2*node+1] || node_valid[2*node];
      end
    end
    return node_index[0];
  endfunction

  function automatic logic [INDEX_W-1:0] lowest_one(input logic [SUM_W-1:0] value);
    logic [TREE_W-1:0] node_valid;
    logic [TREE_W-1:0][INDEX_W-1:0] node_index;
    node_valid = TREE_W'(value);
    for (int unsigned leaf = 0; leaf < TREE_W; leaf++) begin
      node_index[leaf] = INDEX_W'(leaf);
    end
    for (int unsigned level = 0; level < INDEX_W; level++) begin
      for (int unsigned node = 0; node < (TREE_W >> (level + 1)); node++) begin
        node_index[node] = node_valid[2*node] ? node_index[2*node] : node_index[2*node+1];
        node_valid[node] = node_valid[2*node+1] || node_valid[2*node];
      end
    end
    return node_index[0];
  endfunction

  // ---------------------------------------------------------------------------
  // STAGE A: ALIGNED PRODUCTS
  // ---------------------------------------------------------------------------
  // real terms 0-1, imaginary 2-3
  f16_t     [TERMS-1:0] factor_a;
  f16_t     [TERMS-1:0] factor_b;
  logic     [TERMS-1:0] term_negate;
  logic     [TERMS-1:0] term_sign;
  logic     [TERMS-1:0] term_zero;
  logic     [TERMS-1:0] term_inf;
  logic     [TERMS-1:0] term_nan;
  special_t [PARTS-1:0] special_d;

  assign factor_a    = {u_i.im, u_i.re, u_i.im, u_i.re};
  assign factor_b    = {g_i.re, g_i.im, g_i.im, g_i.re};
  assign term_negate = 4'b0010;

  always_comb begin
    for (int unsigned term = 0; term < TERMS; term++) begin
      term_sign[term] = factor_a[term][15] ^ factor_b[term][15] ^ term_negate[term];
      term_zero[term] = is_zero(factor_a[term]) || is_zero(factor_b[term]);
      term_inf[term] = is_inf(factor_a[term]) || is_inf(factor_b[term]);
      // invalid or NaN term
      term_nan[term] = is_nan(factor_a[term]) || is_nan(factor_b[term]) ||
          (term_zero[term] && term_inf[term]);
    end
    for (int unsigned part = 0; part < PARTS; part++) begin
      special_d[part].nan = term_nan[2*part] || term_nan[2*part+1] ||
          (term_inf[2*part] && term_inf[2*part+1] && (term_sign[2*part] != term_sign[2*part+1]));
      special_d[part].infinite = term_inf[2*part] || term_inf[2*part+1];
      special_d[part].infinite_sign = term_inf[2*part] ? term_sign[2*part] : term_sign[2*part+1];
      special_d[part].zero_sign = term_zero[2*part] && term_zero[2*part+1] &&
          term_sign[2*part] && term_sign[2*part+1];
    end
  end

  logic                                   a_valid_q;
  logic     [HK_ROW_IDX_W-1:0]            a_index_q;
  logic     [       TERMS-1:0][FIX_W-1:0] a_term_q;
  logic     [       TERMS-1:0]            a_sign_q;
  special_t [       PARTS-1:0]            a_special_q;

  // products on the sum grid
  always_ff @(posedge clk_i) begin
    for (int unsigned term = 0; term < TERMS; term++) begin
      a_term_q[term] <= FIX_W'(significand(factor_a[term]) * significand(factor_b[term])) <<
          product_shift(factor_a[term], factor_b[term]);
    end
    a_index_q   <= index_i;
    a_sign_q    <= term_sign;
    a_special_q <= special_d;
  end

  // ---------------------------------------------------------------------------
  // STAGE B: EXACT SUM, LOW HALF
  // ---------------------------------------------------------------------------
  // The sum and both differences are split over two stages at bit LOW_W, so
  // that no carry chain is longer than 41 bits.
  logic [PARTS-1:0][LOW_W-1:0] sum_low_d;
  logic [PARTS-1:0]            sum_carry_d;
  logic [PARTS-1:0][LOW_W-1:0] ahead_low_d;
  logic [PARTS-1:0]            ahead_carry_d;
  logic [PARTS-1:0][LOW_W-1:0] behind_low_d;
  logic [PARTS-1:0]            behind_carry_d;

  always_comb begin
    for (int unsigned part = 0; part < PARTS; part++) begin
      logic [LOW_W-1:0] first;
      logic [LOW_W-1:0] second;
      first = a_term_q[2*part][LOW_W-1:0];
      second = a_term_q[2*part+1][LOW_W-1:0];
      {sum_carry_d[part], sum_low_d[part]} = {1'b0, first} + {1'b0, second};
      {ahead_carry_d[part], ahead_low_d[part]} = {1'b0, first} + {1'b0, ~second} + 1'b1;
      {behind_carry_d[part], behind_low_d[part]} = {1'b0, second} + {1'b0, ~first} + 1'b1;
    end
  end

  logic                                    b_valid_q;
  logic     [HK_ROW_IDX_W-1:0]             b_index_q;
  logic     [       PARTS-1:0][ LOW_W-1:0] b_sum_low_q;
  logic     [       PARTS-1:0]             b_sum_carry_q;
  logic     [       PARTS-1:0][ LOW_W-1:0] b_ahead_low_q;
  logic     [       PARTS-1:0]             b_ahead_carry_q;
  logic     [       PARTS-1:0][ LOW_W-1:0] b_behind_low_q;
  logic     [       PARTS-1:0]             b_behind_carry_q;
  logic     [       TERMS-1:0][HIGH_W-1:0] b_high_q;
  logic     [       TERMS-1:0]             b_sign_q;
  special_t [       PARTS-1:0]             b_special_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned term = 0; term < TERMS; term++) begin
      b_high_q[term] <= a_term_q[term][FIX_W-1:LOW_W];
    end
    b_sum_low_q      <= sum_low_d;
    b_sum_carry_q    <= sum_carry_d;
    b_ahead_low_q    <= ahead_low_d;
    b_ahead_carry_q  <= ahead_carry_d;
    b_behind_low_q   <= behind_low_d;
    b_behind_carry_q <= behind_carry_d;
    b_sign_q         <= a_sign_q;
    b_index_q        <= a_index_q;
    b_special_q      <= a_special_q;
  end

  // ---------------------------------------------------------------------------
  // STAGE C: EXACT SUM, HIGH HALF
  // ---------------------------------------------------------------------------
  // sign-magnitude sum
  logic [PARTS-1:0][SUM_W-1:0] sum_d;
  logic [PARTS-1:0]            sum_sign_d;

  always_comb begin
    for (int unsigned part = 0; part < PARTS; part++) begin
      logic [HIGH_W-1:0] first;
      logic [HIGH_W-1:0] second;
      logic [  HIGH_W:0] sum_high;
      logic [  HIGH_W:0] ahead_high;
      logic [HIGH_W-1:0] behind_high;
      first = b_high_q[2*part];
      second = b_high_q[2*part+1];
      sum_high = {1'b0, first} + {1'b0, second} + (HIGH_W + 1)'(b_sum_carry_q[part]);
      ahead_high = {1'b0, first} + {1'b0, ~second} + (HIGH_W + 1)'(b_ahead_carry_q[part]);
      behind_high = second + ~first + HIGH_W'(b_behind_carry_q[part]);
      if (b_sign_q[2*part] == b_sign_q[2*part+1]) begin
        sum_d[part]      = {sum_high, b_sum_low_q[part]};
        sum_sign_d[part] = b_sign_q[2*part];
      end else if (ahead_high[HIGH_W]) begin
        sum_d[part]      = {1'b0, ahead_high[HIGH_W-1:0], b_ahead_low_q[part]};
        sum_sign_d[part] = b_sign_q[2*part];
      end else begin
        sum_d[part]      = {1'b0, behind_high[HIGH_W-1:0], b_behind_low_q[part]};
        sum_sign_d[part] = b_sign_q[2*part+1];
      end
    end
  end

  logic                                   c_valid_q;
  logic     [HK_ROW_IDX_W-1:0]            c_index_q;
  logic     [       PARTS-1:0][SUM_W-1:0] c_sum_q;
  logic     [       PARTS-1:0]            c_sign_q;
  special_t [       PARTS-1:0]            c_special_q;

  always_ff @(posedge clk_i) begin
    c_sum_q     <= sum_d;
    c_sign_q    <= sum_sign_d;
    c_index_q   <= b_index_q;
    c_special_q <= b_special_q;
  end

  // ---------------------------------------------------------------------------
  // STAGE D: LEADING AND TRAILING ONES
  // ---------------------------------------------------------------------------
  // The kept bits start at the leading one less ten, but never below the
  // subnormal LSB, so the alignment is a fixed 23 plus the exponent base.
  logic [PARTS-1:0][  EXP_W-1:0] exp_base_d;
  logic [PARTS-1:0][INDEX_W-1:0] trail_d;
  logic [PARTS-1:0]              zero_d;

  always_comb begin
    for (int unsigned part = 0; part < PARTS; part++) begin
      logic [INDEX_W-1:0] lead;
      lead = highest_one(c_sum_q[part]);
      trail_d[part] = lowest_one(c_sum_q[part]);
      exp_base_d[part] = (lead > INDEX_W'(NORMAL_LEAD)) ? EXP_W'(lead - INDEX_W'(NORMAL_LEAD)) : '0;
      zero_d[part] = c_sum_q[part] == '0;
    end
  end

  logic                                     d_valid_q;
  logic     [HK_ROW_IDX_W-1:0]              d_index_q;
  logic     [       PARTS-1:0][  SUM_W-1:0] d_sum_q;
  logic     [       PARTS-1:0][  EXP_W-1:0] d_exp_base_q;
  logic     [       PARTS-1:0][INDEX_W-1:0] d_trail_q;
  logic     [       PARTS-1:0]              d_zero_q;
  logic     [       PARTS-1:0]              d_sign_q;
  special_t [       PARTS-1:0]              d_special_q;

  always_ff @(posedge clk_i) begin
    d_sum_q      <= c_sum_q;
    d_exp_base_q <= exp_base_d;
    d_trail_q    <= trail_d;
    d_zero_q     <= zero_d;
    d_sign_q     <= c_sign_q;
    d_index_q    <= c_index_q;
    d_special_q  <= c_special_q;
  end

  // ---------------------------------------------------------------------------
  // STAGE E: ALIGN
  // ---------------------------------------------------------------------------
  logic [PARTS-1:0][MAN_W-1:0] kept_d;
  logic [PARTS-1:0]            round_d;
  logic [PARTS-1:0]            sticky_d;

  always_comb begin
    for (int unsigned part = 0; part < PARTS; part++) begin
      logic [INDEX_W-1:0] round_pos;
      logic [    MAN_W:0] aligned;
      round_pos = INDEX_W'(SUBNORMAL_LSB - 1) + INDEX_W'(d_exp_base_q[part]);
      aligned = (MAN_W + 1)'((d_sum_q[part] >> (SUBNORMAL_LSB - 1)) >> d_exp_base_q[part]);
      kept_d[part] = aligned[MAN_W:1];
      round_d[part] = aligned[0];
      sticky_d[part] = d_trail_q[part] < round_pos;
    end
  end

  logic                                   e_valid_q;
  logic     [HK_ROW_IDX_W-1:0]            e_index_q;
  logic     [       PARTS-1:0][EXP_W-1:0] e_exp_base_q;
  logic     [       PARTS-1:0][MAN_W-1:0] e_kept_q;
  logic     [       PARTS-1:0]            e_round_q;
  logic     [       PARTS-1:0]            e_sticky_q;
  logic     [       PARTS-1:0]            e_zero_q;
  logic     [       PARTS-1:0]            e_sign_q;
  special_t [       PARTS-1:0]            e_special_q;

  always_ff @(posedge clk_i) begin
    e_exp_base_q <= d_exp_base_q;
    e_kept_q     <= kept_d;
    e_round_q    <= round_d;
    e_sticky_q   <= sticky_d;
    e_zero_q     <= d_zero_q;
    e_sign_q     <= d_sign_q;
    e_index_q    <= d_index_q;
    e_special_q  <= d_special_q;
  end

  // ---------------------------------------------------------------------------
  // STAGE F: ROUND AND PACK
  // ---------------------------------------------------------------------------
  f16_t [PARTS-1:0] part_value;
  logic [PARTS-1:0] part_nonfinite;

  always_comb begin
    for (int unsigned part = 0; part < PARTS; part++) begin
      logic [16:0] magnitude;
      logic        round_up;
      round_up = e_round_q[part] && (e_sticky_q[part] || e_kept_q[part][0]);
      // carry into exponent field
      magnitude = {1'b0, e_exp_base_q[part], 10'h000} + 17'(e_kept_q[part]) + 17'(round_up);
      part_nonfinite[part] = 1'b1;
      if (e_special_q[part].nan) begin
        part_value[part] = HK_F16_QNAN;
      end else if (e_special_q[part].infinite) begin
        part_value[part] = {e_special_q[part].infinite_sign, MAG_INF[14:0]};
      end else if (e_zero_q[part]) begin
        part_value[part] = {e_special_q[part].zero_sign, 15'h0000};
        part_nonfinite[part] = 1'b0;
      end else if (magnitude >= 17'(MAG_INF)) begin
        part_value[part] = {e_sign_q[part], MAG_INF[14:0]};
      end else begin
        part_value[part] = {e_sign_q[part], magnitude[14:0]};
        part_nonfinite[part] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // VALID PIPE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
    end else begin
      a_valid_q <= valid_i;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q;
      e_valid_q <= d_valid_q;
    end
  end

  assign valid_o     = e_valid_q;
  assign index_o     = e_index_q;
  assign x_o         = '{re: part_value[0], im: part_value[1]};
  assign nonfinite_o = |part_nonfinite;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(CalFixedLatency, valid_i |-> ##5 valid_o)
  `HK_ASSERT(CalIndexCarried, valid_i |-> ##5 index_o == $past(index_i, 5))

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // subnormal rounding to normal
  logic [PARTS-1:0] subnormal_to_normal;

  always_comb begin
    for (int unsigned part = 0; part < PARTS; part++) begin
      subnormal_to_normal[part] = !e_special_q[part].nan && !e_special_q[part].infinite &&
          !e_zero_q[part] && e_exp_base_q[part] == '0 && !e_kept_q[part][MAN_W-1] &&
          part_value[part][14:0] == 15'h0400;
    end
  end

  `HK_COVER(SnapRowNan, valid_o && (is_nan(x_o.re) || is_nan(x_o.im)))
  `HK_COVER(SnapRowInf, valid_o && (is_inf(x_o.re) || is_inf(x_o.im)))
  `HK_COVER(SnapCalSubnormalToNormal, valid_o && subnormal_to_normal != '0)
`endif

endmodule
