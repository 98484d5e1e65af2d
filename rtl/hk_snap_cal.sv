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
  localparam int unsigned ManW = 11;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned FixW = 80;
  localparam int unsigned SumW = FixW + 1;
  localparam int unsigned LowW = 41;
  localparam int unsigned HighW = FixW - LowW;
  localparam int unsigned TreeW = 128;
  localparam int unsigned IndexW = $clog2(TreeW);
  localparam int unsigned ExpW = 6;
  localparam int unsigned Terms = 4;
  localparam int unsigned Parts = 2;
  // the binary16 LSB of a subnormal is 2^-24, bit 24 of the fixed point sum
  localparam int unsigned SubnormalLsb = 24;
  localparam int unsigned NormalLead = SubnormalLsb + ManW - 1;
  localparam logic [15:0] MagInf = 16'h7c00;
  // two exponent fields of 1 put a product of significands at 2^-48
  localparam logic [ShiftW-1:0] ShiftBias = ShiftW'(2);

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
  function automatic logic [ManW-1:0] significand(input f16_t value);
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

  // left shift that puts a product of significands on the 2^-48 grid
  function automatic logic [ShiftW-1:0] product_shift(input f16_t first, input f16_t second);
    return ShiftW'(exponent(first)) + ShiftW'(exponent(second)) - ShiftBias;
  endfunction

  // highest and lowest set bit, by trees of valid and index pairs
  function automatic logic [IndexW-1:0] highest_one(input logic [SumW-1:0] value);
    logic [TreeW-1:0] node_valid;
    logic [TreeW-1:0][IndexW-1:0] node_index;
    node_valid = TreeW'(value);
    for (int unsigned leaf = 0; leaf < TreeW; leaf++) begin
      node_index[leaf] = IndexW'(leaf);
    end
    for (int unsigned level = 0; level < IndexW; level++) begin
      for (int unsigned node = 0; node < (TreeW >> (level + 1)); node++) begin
        node_index[node] = node_valid[2*node+1] ? node_index[2*node+1] : node_index[2*node];
        node_valid[node] = node_valid[2*node+1] || node_valid[2*node];
      end
    end
    return node_index[0];
  endfunction

  function automatic logic [IndexW-1:0] lowest_one(input logic [SumW-1:0] value);
    logic [TreeW-1:0] node_valid;
    logic [TreeW-1:0][IndexW-1:0] node_index;
    node_valid = TreeW'(value);
    for (int unsigned leaf = 0; leaf < TreeW; leaf++) begin
      node_index[leaf] = IndexW'(leaf);
    end
    for (int unsigned level = 0; level < IndexW; level++) begin
      for (int unsigned node = 0; node < (TreeW >> (level + 1)); node++) begin
        node_index[node] = node_valid[2*node] ? node_index[2*node] : node_index[2*node+1];
        node_valid[node] = node_valid[2*node+1] || node_valid[2*node];
      end
    end
    return node_index[0];
  endfunction

  // ---------------------------------------------------------------------------
  // STAGE A: ALIGNED PRODUCTS
  // ---------------------------------------------------------------------------
  // terms 0 and 1 form the real part (ur*gr - ui*gi), 2 and 3 the imaginary
  // part (ur*gi + ui*gr)
  f16_t     [Terms-1:0] factor_a;
  f16_t     [Terms-1:0] factor_b;
  logic     [Terms-1:0] term_negate;
  logic     [Terms-1:0] term_sign;
  logic     [Terms-1:0] term_zero;
  logic     [Terms-1:0] term_inf;
  logic     [Terms-1:0] term_nan;
  special_t [Parts-1:0] special_d;

  assign factor_a    = {u_i.im, u_i.re, u_i.im, u_i.re};
  assign factor_b    = {g_i.re, g_i.im, g_i.im, g_i.re};
  assign term_negate = 4'b0010;

  always_comb begin
    for (int unsigned term = 0; term < Terms; term++) begin
      term_sign[term] = factor_a[term][15] ^ factor_b[term][15] ^ term_negate[term];
      term_zero[term] = is_zero(factor_a[term]) || is_zero(factor_b[term]);
      term_inf[term] = is_inf(factor_a[term]) || is_inf(factor_b[term]);
      // a NaN factor or zero times infinity
      term_nan[term] = is_nan(factor_a[term]) || is_nan(factor_b[term]) ||
          (term_zero[term] && term_inf[term]);
    end
    for (int unsigned part = 0; part < Parts; part++) begin
      special_d[part].nan = term_nan[2*part] || term_nan[2*part+1] ||
          (term_inf[2*part] && term_inf[2*part+1] && (term_sign[2*part] != term_sign[2*part+1]));
      special_d[part].infinite = term_inf[2*part] || term_inf[2*part+1];
      special_d[part].infinite_sign = term_inf[2*part] ? term_sign[2*part] : term_sign[2*part+1];
      special_d[part].zero_sign = term_zero[2*part] && term_zero[2*part+1] &&
          term_sign[2*part] && term_sign[2*part+1];
    end
  end

  logic                                  a_valid_q;
  logic     [HK_ROW_IDX_W-1:0]           a_index_q;
  logic     [       Terms-1:0][FixW-1:0] a_term_q;
  logic     [       Terms-1:0]           a_sign_q;
  special_t [       Parts-1:0]           a_special_q;

  // each product lands on the 2^-48 grid of the exact sum
  always_ff @(posedge clk_i) begin
    for (int unsigned term = 0; term < Terms; term++) begin
      a_term_q[term] <= FixW'(significand(factor_a[term]) * significand(factor_b[term])) <<
          product_shift(factor_a[term], factor_b[term]);
    end
    a_index_q   <= index_i;
    a_sign_q    <= term_sign;
    a_special_q <= special_d;
  end

  // ---------------------------------------------------------------------------
  // STAGE B: EXACT SUM, LOW HALF
  // ---------------------------------------------------------------------------
  // The sum and both differences are split over two stages at bit LowW, so
  // that no carry chain is longer than 41 bits.
  logic [Parts-1:0][LowW-1:0] sum_low_d;
  logic [Parts-1:0]           sum_carry_d;
  logic [Parts-1:0][LowW-1:0] ahead_low_d;
  logic [Parts-1:0]           ahead_carry_d;
  logic [Parts-1:0][LowW-1:0] behind_low_d;
  logic [Parts-1:0]           behind_carry_d;

  always_comb begin
    for (int unsigned part = 0; part < Parts; part++) begin
      logic [LowW-1:0] first;
      logic [LowW-1:0] second;
      first = a_term_q[2*part][LowW-1:0];
      second = a_term_q[2*part+1][LowW-1:0];
      {sum_carry_d[part], sum_low_d[part]} = {1'b0, first} + {1'b0, second};
      {ahead_carry_d[part], ahead_low_d[part]} = {1'b0, first} + {1'b0, ~second} + 1'b1;
      {behind_carry_d[part], behind_low_d[part]} = {1'b0, second} + {1'b0, ~first} + 1'b1;
    end
  end

  logic                                   b_valid_q;
  logic     [HK_ROW_IDX_W-1:0]            b_index_q;
  logic     [       Parts-1:0][ LowW-1:0] b_sum_low_q;
  logic     [       Parts-1:0]            b_sum_carry_q;
  logic     [       Parts-1:0][ LowW-1:0] b_ahead_low_q;
  logic     [       Parts-1:0]            b_ahead_carry_q;
  logic     [       Parts-1:0][ LowW-1:0] b_behind_low_q;
  logic     [       Parts-1:0]            b_behind_carry_q;
  logic     [       Terms-1:0][HighW-1:0] b_high_q;
  logic     [       Terms-1:0]            b_sign_q;
  special_t [       Parts-1:0]            b_special_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned term = 0; term < Terms; term++) begin
      b_high_q[term] <= a_term_q[term][FixW-1:LowW];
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
  // Terms of one sign add. Otherwise the larger term minus the smaller gives
  // the magnitude, and the carry out of first minus second tells which one
  // is larger.
  logic [Parts-1:0][SumW-1:0] sum_d;
  logic [Parts-1:0]           sum_sign_d;

  always_comb begin
    for (int unsigned part = 0; part < Parts; part++) begin
      logic [HighW-1:0] first;
      logic [HighW-1:0] second;
      logic [  HighW:0] sum_high;
      logic [  HighW:0] ahead_high;
      logic [HighW-1:0] behind_high;
      first = b_high_q[2*part];
      second = b_high_q[2*part+1];
      sum_high = {1'b0, first} + {1'b0, second} + (HighW + 1)'(b_sum_carry_q[part]);
      ahead_high = {1'b0, first} + {1'b0, ~second} + (HighW + 1)'(b_ahead_carry_q[part]);
      behind_high = second + ~first + HighW'(b_behind_carry_q[part]);
      if (b_sign_q[2*part] == b_sign_q[2*part+1]) begin
        sum_d[part]      = {sum_high, b_sum_low_q[part]};
        sum_sign_d[part] = b_sign_q[2*part];
      end else if (ahead_high[HighW]) begin
        sum_d[part]      = {1'b0, ahead_high[HighW-1:0], b_ahead_low_q[part]};
        sum_sign_d[part] = b_sign_q[2*part];
      end else begin
        sum_d[part]      = {1'b0, behind_high[HighW-1:0], b_behind_low_q[part]};
        sum_sign_d[part] = b_sign_q[2*part+1];
      end
    end
  end

  logic                                  c_valid_q;
  logic     [HK_ROW_IDX_W-1:0]           c_index_q;
  logic     [       Parts-1:0][SumW-1:0] c_sum_q;
  logic     [       Parts-1:0]           c_sign_q;
  special_t [       Parts-1:0]           c_special_q;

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
  logic [Parts-1:0][  ExpW-1:0] exp_base_d;
  logic [Parts-1:0][IndexW-1:0] trail_d;
  logic [Parts-1:0]             zero_d;

  always_comb begin
    for (int unsigned part = 0; part < Parts; part++) begin
      logic [IndexW-1:0] lead;
      lead = highest_one(c_sum_q[part]);
      trail_d[part] = lowest_one(c_sum_q[part]);
      exp_base_d[part] = (lead > IndexW'(NormalLead)) ? ExpW'(lead - IndexW'(NormalLead)) : '0;
      zero_d[part] = c_sum_q[part] == '0;
    end
  end

  logic                                    d_valid_q;
  logic     [HK_ROW_IDX_W-1:0]             d_index_q;
  logic     [       Parts-1:0][  SumW-1:0] d_sum_q;
  logic     [       Parts-1:0][  ExpW-1:0] d_exp_base_q;
  logic     [       Parts-1:0][IndexW-1:0] d_trail_q;
  logic     [       Parts-1:0]             d_zero_q;
  logic     [       Parts-1:0]             d_sign_q;
  special_t [       Parts-1:0]             d_special_q;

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
  logic [Parts-1:0][ManW-1:0] kept_d;
  logic [Parts-1:0]           round_d;
  logic [Parts-1:0]           sticky_d;

  always_comb begin
    for (int unsigned part = 0; part < Parts; part++) begin
      logic [IndexW-1:0] round_pos;
      logic [    ManW:0] aligned;
      round_pos = IndexW'(SubnormalLsb - 1) + IndexW'(d_exp_base_q[part]);
      aligned = (ManW + 1)'((d_sum_q[part] >> (SubnormalLsb - 1)) >> d_exp_base_q[part]);
      kept_d[part] = aligned[ManW:1];
      round_d[part] = aligned[0];
      sticky_d[part] = d_trail_q[part] < round_pos;
    end
  end

  logic                                  e_valid_q;
  logic     [HK_ROW_IDX_W-1:0]           e_index_q;
  logic     [       Parts-1:0][ExpW-1:0] e_exp_base_q;
  logic     [       Parts-1:0][ManW-1:0] e_kept_q;
  logic     [       Parts-1:0]           e_round_q;
  logic     [       Parts-1:0]           e_sticky_q;
  logic     [       Parts-1:0]           e_zero_q;
  logic     [       Parts-1:0]           e_sign_q;
  special_t [       Parts-1:0]           e_special_q;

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
  f16_t [Parts-1:0] part_value;
  logic [Parts-1:0] part_nonfinite;

  always_comb begin
    for (int unsigned part = 0; part < Parts; part++) begin
      logic [16:0] magnitude;
      logic        round_up;
      round_up = e_round_q[part] && (e_sticky_q[part] || e_kept_q[part][0]);
      // a carry out of the kept bits moves into the exponent field
      magnitude = {1'b0, e_exp_base_q[part], 10'h000} + 17'(e_kept_q[part]) + 17'(round_up);
      part_nonfinite[part] = 1'b1;
      if (e_special_q[part].nan) begin
        part_value[part] = HK_F16_QNAN;
      end else if (e_special_q[part].infinite) begin
        part_value[part] = {e_special_q[part].infinite_sign, MagInf[14:0]};
      end else if (e_zero_q[part]) begin
        part_value[part] = {e_special_q[part].zero_sign, 15'h0000};
        part_nonfinite[part] = 1'b0;
      end else if (magnitude >= 17'(MagInf)) begin
        part_value[part] = {e_sign_q[part], MagInf[14:0]};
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
  `HK_ASSERT(a_cal_fixed_latency, valid_i |-> ##5 valid_o)
  `HK_ASSERT(a_cal_index_carried, valid_i |-> ##5 index_o == $past(index_i, 5))

endmodule
