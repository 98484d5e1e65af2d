// Binary16 by binary32 product over the subarray length in three stages.
module hk_cov_fmul
  import hk_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  f16_t factor_i,
    input  f32_t value_i,
    output f32_t product_o
);

  `include "hk_assert.svh"

  localparam int unsigned PROD_W = 35;  // 11 by 24 significand bits
  localparam int unsigned LZC_W = $clog2(PROD_W + 1);
  // biased exponent of the product with its top bit at PROD_W-1: binary16 and
  // binary32 biases, fraction widths and the division by the subarray length
  localparam int unsigned EXP_OFFSET = 15 + 10 + 23 - (PROD_W - 1) + HK_SUB_LOG2;

  typedef logic signed [HK_EXP_W-1:0] exp_t;

  // ---------------------------------------------------------------------------
  // STAGE 1: CLASSIFY AND MULTIPLY
  // ---------------------------------------------------------------------------
  logic                       factor_nan;
  logic                       factor_inf;
  logic                       factor_zero;
  logic                       value_nan;
  logic                       value_inf;
  logic                       value_zero;
  logic        [        10:0] factor_sig;
  logic        [        23:0] value_sig;
  logic        [         4:0] factor_exp;
  logic        [         7:0] value_exp;

  logic        [  PROD_W-1:0] prod_q;
  logic signed [HK_EXP_W-1:0] exp_q;
  logic                       sign_q;
  logic                       nan_q;
  logic                       inf_q;
  logic                       zero_q;

  always_comb begin
    factor_nan  = (&factor_i[14:10]) && (|factor_i[9:0]);
    factor_inf  = (&factor_i[14:10]) && !(|factor_i[9:0]);
    factor_zero = (factor_i[14:0] == 15'h0);
    value_nan   = (&value_i[30:23]) && (|value_i[22:0]);
    value_inf   = (&value_i[30:23]) && !(|value_i[22:0]);
    value_zero  = (value_i[30:0] == 31'h0);
    factor_sig  = {factor_i[14:10] != 5'h00, factor_i[9:0]};
    value_sig   = {value_i[30:23] != 8'h00, value_i[22:0]};
    factor_exp  = (factor_i[14:10] == 5'h00) ? 5'h01 : factor_i[14:10];
    value_exp   = (value_i[30:23] == 8'h00) ? 8'h01 : value_i[30:23];
  end

  always_ff @(posedge clk_i) begin
    prod_q <= PROD_W'(factor_sig) * PROD_W'(value_sig);
    exp_q  <= exp_t'(factor_exp) + exp_t'(value_exp) - exp_t'(EXP_OFFSET);
    sign_q <= factor_i[15] ^ value_i[31];
    nan_q  <= factor_nan || value_nan || (factor_zero && value_inf) || (factor_inf && value_zero);
    inf_q  <= factor_inf || value_inf;
    zero_q <= factor_zero || value_zero;
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: COUNT LEADING ZEROS
  // ---------------------------------------------------------------------------
  logic        [   LZC_W-1:0] lzc_d;
  logic        [  PROD_W-1:0] prod2_q;
  logic        [   LZC_W-1:0] lzc_q;
  logic signed [HK_EXP_W-1:0] norm_exp_q;
  logic                       sign2_q;
  logic                       nan2_q;
  logic                       inf2_q;
  logic                       zero2_q;

  always_comb begin
    lzc_d = LZC_W'(PROD_W);
    for (int unsigned bit_index = 0; bit_index < PROD_W; bit_index++) begin
      if (prod_q[bit_index]) begin
        lzc_d = LZC_W'(PROD_W - 1 - bit_index);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    prod2_q <= prod_q;
    lzc_q <= lzc_d;
    norm_exp_q <= exp_q - exp_t'(lzc_d);
    sign2_q <= sign_q;
    nan2_q <= nan_q;
    inf2_q <= inf_q;
    zero2_q <= zero_q;
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: ROUND
  // ---------------------------------------------------------------------------
  hk_fp_round #(
      .WIDTH(PROD_W)
  ) u_round (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .sign_i  (sign2_q),
      .mag_i   (prod2_q),
      .lzc_i   (lzc_q),
      .exp_i   (norm_exp_q),
      .nan_i   (nan2_q),
      .inf_i   (inf2_q),
      .zero_i  (zero2_q),
      .result_o(product_o)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(ZeroProduct, !(nan2_q || inf2_q) |-> zero2_q == (prod2_q == '0))

endmodule
