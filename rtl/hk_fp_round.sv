// Final normalize, round-to-nearest-even and pack stage of a binary32 result.
module hk_fp_round
  import hk_pkg::*;
#(
    parameter  int unsigned WIDTH = 28,
    localparam int unsigned LZC_W = $clog2(WIDTH + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       sign_i,
    input  logic        [   WIDTH-1:0] mag_i,
    input  logic        [   LZC_W-1:0] lzc_i,
    input  logic signed [HK_EXP_W-1:0] exp_i,    // biased exponent of mag_i << lzc_i
    input  logic                       nan_i,
    input  logic                       inf_i,
    input  logic                       zero_i,
    output f32_t                       result_o
);

  `include "hk_assert.svh"

  localparam int unsigned SHIFT_W = $clog2(WIDTH + 1);
  localparam logic signed [HK_EXP_W-1:0] EXP_ONE = 1;
  localparam logic signed [HK_EXP_W-1:0] EXP_MAX = 254;
  localparam logic signed [HK_EXP_W-1:0] SHIFT_SAT = HK_EXP_W'(WIDTH);

  logic        [   WIDTH-1:0] norm;
  logic signed [HK_EXP_W-1:0] shift_full;
  logic        [ SHIFT_W-1:0] denorm_shift;
  logic        [ 2*WIDTH-1:0] denorm_wide;
  logic        [   WIDTH-1:0] denorm;
  logic                       lost;
  logic        [        22:0] mant;
  logic                       guard;
  logic                       sticky;
  logic                       round_up;
  logic        [         7:0] exp_field;
  logic        [        30:0] rounded;
  f32_t                       result_d;

  // ---------------------------------------------------------------------------
  // NORMALIZE AND ROUND
  // ---------------------------------------------------------------------------
  // denormalize below normal range
  always_comb begin
    norm = mag_i << lzc_i;
    shift_full = EXP_ONE - exp_i;
    if (exp_i >= EXP_ONE) begin
      denorm_shift = '0;
    end else if (shift_full > SHIFT_SAT) begin
      denorm_shift = SHIFT_W'(WIDTH);
    end else begin
      denorm_shift = shift_full[SHIFT_W-1:0];
    end
    denorm_wide = {norm, {WIDTH{1'b0}}} >> denorm_shift;
    denorm = denorm_wide[2*WIDTH-1-:WIDTH];
    lost = |denorm_wide[WIDTH-1:0];
    mant = denorm[WIDTH-2-:23];
    guard = denorm[WIDTH-25];
    sticky = (|denorm[WIDTH-26:0]) | lost;
    round_up = guard & (sticky | mant[0]);
    exp_field = (exp_i >= EXP_ONE) ? exp_i[7:0] : 8'h00;
    rounded = {exp_field, mant} + 31'(round_up);

    if (nan_i) begin
      result_d = HK_F32_QNAN;
    end else if (inf_i) begin
      result_d = {sign_i, 8'hff, 23'h0};
    end else if (zero_i) begin
      result_d = {sign_i, 31'h0};
    end else if (exp_i > EXP_MAX) begin
      result_d = {sign_i, 8'hff, 23'h0};
    end else begin
      result_d = {sign_i, rounded};
    end
  end

  always_ff @(posedge clk_i) begin
    result_o <= result_d;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  if (WIDTH < 26) begin : g_width_check
    $error("hk_fp_round: WIDTH must leave guard and sticky bits below 24");
  end

  `HK_ASSERT(NormalizedInput, !(nan_i || inf_i || zero_i) |-> norm[WIDTH-1])

endmodule
