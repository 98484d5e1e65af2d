// Binary32 sum scaled by a power of two with one rounding, three stages.
module hk_cov_fadd
  import hk_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  f32_t                       a_i,
    input  f32_t                       b_i,
    input  logic signed [HK_EXP_W-1:0] scale_i,
    output f32_t                       sum_o
);

  `include "hk_assert.svh"

  localparam int unsigned SIG_W = 27;  // hidden bit, fraction, guard, round, sticky
  localparam int unsigned SUM_W = SIG_W + 1;
  localparam int unsigned LZC_W = $clog2(SUM_W + 1);
  localparam int unsigned ALIGN_W = 5;
  localparam int unsigned ALIGN_MAX = 2 ** ALIGN_W - 1;
  localparam int unsigned WIDE_W = SIG_W + ALIGN_MAX;

  typedef logic signed [HK_EXP_W-1:0] exp_t;

  // ---------------------------------------------------------------------------
  // STAGE 1: CLASSIFY, ORDER AND ALIGN
  // ---------------------------------------------------------------------------
  logic                       a_nan;
  logic                       b_nan;
  logic                       a_inf;
  logic                       b_inf;
  logic                       swap;
  f32_t                       major;
  logic        [        30:0] minor;
  logic        [         7:0] major_exp;
  logic        [         7:0] minor_exp;
  logic        [         7:0] exp_diff;
  logic        [ ALIGN_W-1:0] align_shift;
  logic        [  WIDE_W-1:0] minor_wide;
  logic        [   SIG_W-1:0] major_sig_d;
  logic        [   SIG_W-1:0] minor_sig_d;
  logic signed [HK_EXP_W-1:0] exp_d;
  logic                       nan_d;
  logic                       inf_d;

  logic        [   SIG_W-1:0] major_sig_q;
  logic        [   SIG_W-1:0] minor_sig_q;
  logic                       sub_q;
  logic                       major_sign_q;
  logic                       zero_sign_q;
  logic signed [HK_EXP_W-1:0] exp_q;
  logic                       nan_q;
  logic                       inf_q;

  always_comb begin
    a_nan = (&a_i[30:23]) && (|a_i[22:0]);
    b_nan = (&b_i[30:23]) && (|b_i[22:0]);
    a_inf = (&a_i[30:23]) && !(|a_i[22:0]);
    b_inf = (&b_i[30:23]) && !(|b_i[22:0]);
    nan_d = a_nan || b_nan || (a_inf && b_inf && (a_i[31] != b_i[31]));
    inf_d = a_inf || b_inf;

    swap = b_i[30:0] > a_i[30:0];
    major = swap ? b_i : a_i;
    minor = swap ? a_i[30:0] : b_i[30:0];
    major_exp = (major[30:23] == 8'h00) ? 8'h01 : major[30:23];
    minor_exp = (minor[30:23] == 8'h00) ? 8'h01 : minor[30:23];
    exp_diff = major_exp - minor_exp;
    align_shift = (exp_diff > 8'(ALIGN_MAX)) ? ALIGN_W'(ALIGN_MAX) : exp_diff[ALIGN_W-1:0];

    // minor operand sticky fold
    minor_wide = {minor[30:23] != 8'h00, minor[22:0], 3'b000, {ALIGN_MAX{1'b0}}} >> align_shift;
    minor_sig_d = minor_wide[WIDE_W-1-:SIG_W] | SIG_W'(|minor_wide[ALIGN_MAX-1:0]);
    major_sig_d = {major[30:23] != 8'h00, major[22:0], 3'b000};
    exp_d = exp_t'(major_exp) + exp_t'(1) + scale_i;
  end

  always_ff @(posedge clk_i) begin
    major_sig_q <= major_sig_d;
    minor_sig_q <= minor_sig_d;
    sub_q <= a_i[31] ^ b_i[31];
    major_sign_q <= major[31];
    zero_sign_q <= a_i[31] & b_i[31];
    exp_q <= exp_d;
    nan_q <= nan_d;
    inf_q <= inf_d;
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: ADD AND COUNT LEADING ZEROS
  // ---------------------------------------------------------------------------
  logic        [   SUM_W-1:0] sum_d;
  logic        [   LZC_W-1:0] lzc_d;
  logic                       zero_d;

  logic        [   SUM_W-1:0] sum_q;
  logic        [   LZC_W-1:0] lzc_q;
  logic signed [HK_EXP_W-1:0] norm_exp_q;
  logic                       sign_q;
  logic                       zero_q;
  logic                       nan2_q;
  logic                       inf2_q;

  always_comb begin
    if (sub_q) begin
      sum_d = {1'b0, major_sig_q} - {1'b0, minor_sig_q};
    end else begin
      sum_d = {1'b0, major_sig_q} + {1'b0, minor_sig_q};
    end
    zero_d = (sum_d == '0);
    lzc_d  = LZC_W'(SUM_W);
    for (int unsigned bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (sum_d[bit_index]) begin
        lzc_d = LZC_W'(SUM_W - 1 - bit_index);
      end
    end
  end

  // sign of an exact zero
  always_ff @(posedge clk_i) begin
    sum_q <= sum_d;
    lzc_q <= lzc_d;
    norm_exp_q <= exp_q - exp_t'(lzc_d);
    sign_q <= (zero_d && !inf_q) ? zero_sign_q : major_sign_q;
    zero_q <= zero_d;
    nan2_q <= nan_q;
    inf2_q <= inf_q;
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: ROUND
  // ---------------------------------------------------------------------------
  hk_fp_round #(
      .WIDTH(SUM_W)
  ) u_round (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .sign_i  (sign_q),
      .mag_i   (sum_q),
      .lzc_i   (lzc_q),
      .exp_i   (norm_exp_q),
      .nan_i   (nan2_q),
      .inf_i   (inf2_q),
      .zero_i  (zero_q),
      .result_o(sum_o)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // larger magnitude leads
  `HK_ASSERT(NoBorrow, !(nan_q || inf_q) && sub_q |-> major_sig_q >= minor_sig_q)

endmodule
