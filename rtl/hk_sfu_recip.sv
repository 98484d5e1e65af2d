// Pipelined binary32 reciprocal and reciprocal square root, correctly rounded.
module hk_sfu_recip
  import hk_pkg::*;
#(
    parameter int unsigned TAG_W   = 1,
    parameter int unsigned LATENCY = 14
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                valid_i,
    input  logic    [TAG_W-1:0] tag_i,
    input  sfu_op_e             op_i,
    input  f32_t                x_i,
    output logic                valid_o,
    output logic    [TAG_W-1:0] tag_o,
    output f32_t                res_o
);

  `include "hk_assert.svh"

  // ---------------------------------------------------------------------------
  // STAGES
  // ---------------------------------------------------------------------------
  localparam int unsigned ST_IN = 1;  // input register
  localparam int unsigned ST_UNPACK = 2;  // class, normalized significand
  localparam int unsigned ST_SEED = 3;  // table seed, result exponent
  localparam int unsigned ST_SEED_PROD = 4;  // significand times seed power
  localparam int unsigned ST_DELTA = 5;  // 1 - m*y0^k
  localparam int unsigned ST_SQUARE = 6;  // delta^2
  localparam int unsigned ST_CUBE = 7;  // delta^3, first series terms
  localparam int unsigned ST_SERIES = 8;  // series sum
  localparam int unsigned ST_SCALE = 9;  // y0 times the series
  localparam int unsigned ST_CAND = 10;  // truncated candidate, midpoint
  localparam int unsigned ST_MID_SQ = 11;  // midpoint squared in two halves
  localparam int unsigned ST_MID_POW = 12;  // midpoint or its square
  localparam int unsigned ST_CHECK = 13;  // remainder partial products
  localparam int unsigned CORE_LAT = 14;  // result register

  // ---------------------------------------------------------------------------
  // WIDTHS AND FIXED-POINT UNITS
  // ---------------------------------------------------------------------------
  localparam int unsigned SIG_W = 24;  // normalized significand 1.23
  localparam int unsigned EXP_W = 10;  // unbiased exponents
  localparam int unsigned MANT_W = 25;  // m or 2m, units 2^-23
  localparam int unsigned SEED_W = 12;  // y0, units 2^-12
  localparam int unsigned POW_W = 2 * SEED_W;  // y0^2 or y0, units 2^-24
  localparam int unsigned HALF_W = POW_W / 2;
  localparam int unsigned SEED_PROD_W = MANT_W + HALF_W;  // units 2^-47
  localparam int unsigned SEED_TOTAL_W = MANT_W + POW_W;
  localparam int unsigned DELTA_RAW_W = 41;  // units 2^-47, |delta| < 2^-7
  localparam int unsigned DELTA_W = 34;  // units 2^-40
  localparam int unsigned DELTA_SHORT_W = 17;  // units 2^-23
  localparam int unsigned DELTA_SQ_W = 26;  // units 2^-40
  localparam int unsigned DELTA_COARSE_W = 11;  // units 2^-17
  localparam int unsigned DELTA_SQ_COARSE_W = 12;  // units 2^-26
  localparam int unsigned CUBE_FULL_W = DELTA_COARSE_W + DELTA_SQ_COARSE_W;  // units 2^-43
  localparam int unsigned CUBE_W = 20;  // units 2^-40
  localparam int unsigned SERIES_W = 36;  // units 2^-40
  localparam int unsigned SERIES_SHORT_W = 28;  // units 2^-32
  localparam int unsigned SCALE_W = SEED_W + 1 + SERIES_SHORT_W;  // units 2^-44
  localparam int unsigned APPROX_W = 46;  // units 2^-44
  localparam int unsigned MID_W = 25;  // units 2^-25
  localparam int unsigned MID_LOW_W = 13;
  localparam int unsigned MID_HIGH_W = MID_W - MID_LOW_W;
  localparam int unsigned MID_SQ_LOW_W = MID_W + MID_LOW_W;
  localparam int unsigned MID_SQ_HIGH_W = MID_W + MID_HIGH_W;
  localparam int unsigned MID_POW_W = 2 * MID_W;  // units 2^-50 or 2^-25
  localparam int unsigned CHUNK_W = 13;
  localparam int unsigned TOP_CHUNK_W = MID_POW_W - 3 * CHUNK_W;
  localparam int unsigned PART_W = MANT_W + CHUNK_W;
  localparam int unsigned REM_W = 54;  // remainder modulus bits
  localparam int unsigned PART2_W = REM_W - 2 * CHUNK_W;
  localparam int unsigned PART3_W = REM_W - 3 * CHUNK_W;

  localparam int unsigned SEED_ENTRIES = 256;
  localparam logic [7:0] EXP_ONES = 8'hff;
  localparam logic [30:0] INF_MAG = 31'h7f80_0000;
  localparam logic [22:0] HALF_MANT = 23'h40_0000;
  localparam logic [REM_W-1:0] RECIP_ONE = REM_W'(1) << 48;
  localparam logic signed [EXP_W-1:0] BIAS = EXP_W'(127);
  localparam logic signed [EXP_W-1:0] MIN_NORMAL_EXP = -EXP_W'(126);
  localparam logic signed [EXP_W-1:0] MAX_EXP = EXP_W'(127);
  localparam logic signed [EXP_W-1:0] ONE_EXP = EXP_W'(1);

  // ---------------------------------------------------------------------------
  // SEED TABLES
  // ---------------------------------------------------------------------------
  // Both tables are evaluated at elaboration. Reciprocal entry i is the
  // integer nearest to 2^12 * 2 / (m_lo + m_hi) over m in [1 + i/256,
  // 1 + (i+1)/256). Square-root entry {odd, j} is the integer nearest to
  // 2^12 * sqrt(2 / (m_lo + m_hi)) over m in [1 + j/128, 1 + (j+1)/128), or
  // over 2m for an odd exponent, with its exact square beside it.
  function automatic logic [SEED_ENTRIES*SEED_W-1:0] recip_seed_table();
    logic [SEED_ENTRIES*SEED_W-1:0] table_bits;
    longint unsigned denominator;
    for (int unsigned idx = 0; idx < SEED_ENTRIES; idx++) begin
      denominator = 64'(513 + 2 * idx);
      table_bits[idx*SEED_W+:SEED_W] = SEED_W'(((64'd1 << 22) + denominator) / (2 * denominator));
    end
    return table_bits;
  endfunction

  function automatic longint unsigned nearest_root(input longint unsigned value);
    longint unsigned root;
    longint unsigned trial;
    root = 0;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      trial = root | (64'd1 << bit_index);
      if (trial * trial <= value) begin
        root = trial;
      end
    end
    if (4 * value >= (2 * root + 1) * (2 * root + 1)) begin
      root = root + 1;
    end
    return root;
  endfunction

  // part 0 is y0, parts 1 and 2 are the low and high halves of y0^2
  function automatic logic [SEED_ENTRIES*SEED_W-1:0] rsqrt_seed_table(input int unsigned part);
    logic [SEED_ENTRIES*SEED_W-1:0] table_bits;
    longint unsigned numerator;
    longint unsigned denominator;
    longint unsigned root;
    longint unsigned square;
    logic [SEED_W-1:0] entry;
    int unsigned interval;
    for (int unsigned idx = 0; idx < SEED_ENTRIES; idx++) begin
      interval = idx % (SEED_ENTRIES / 2);
      numerator = (idx >= SEED_ENTRIES / 2) ? 64'd1 << 31 : 64'd1 << 32;
      denominator = 64'(257 + 2 * interval);
      root = nearest_root(numerator / denominator);
      square = root * root;
      if (part == 0) begin
        entry = SEED_W'(root);
      end else if (part == 1) begin
        entry = SEED_W'(square);
      end else begin
        entry = SEED_W'(square >> SEED_W);
      end
      table_bits[idx*SEED_W+:SEED_W] = entry;
    end
    return table_bits;
  endfunction

  // Each table stays within the synthesis limit of 4096 bits for one
  // inferred memory, so it is built from logic.
  localparam logic [SEED_ENTRIES*SEED_W-1:0] RECIP_SEEDS = recip_seed_table();
  localparam logic [SEED_ENTRIES*SEED_W-1:0] RSQRT_SEEDS = rsqrt_seed_table(0);
  localparam logic [SEED_ENTRIES*SEED_W-1:0] RSQRT_SQUARES_LOW = rsqrt_seed_table(1);
  localparam logic [SEED_ENTRIES*SEED_W-1:0] RSQRT_SQUARES_HIGH = rsqrt_seed_table(2);

  function automatic logic [4:0] leading_zeros(input logic [22:0] value);
    logic [4:0] count;
    count = 5'd23;
    for (int unsigned bit_index = 0; bit_index < 23; bit_index++) begin
      if (value[bit_index]) begin
        count = 5'(22 - bit_index);
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // CONTROL PIPELINE
  // ---------------------------------------------------------------------------
  logic             valid_q[ST_IN:CORE_LAT];
  logic [TAG_W-1:0] tag_q  [ST_IN:CORE_LAT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned st = ST_IN; st <= CORE_LAT; st++) begin
        valid_q[st] <= 1'b0;
        tag_q[st]   <= '0;
      end
    end else begin
      valid_q[ST_IN] <= valid_i;
      tag_q[ST_IN]   <= tag_i;
      for (int unsigned st = ST_IN + 1; st <= CORE_LAT; st++) begin
        valid_q[st] <= valid_q[st-1];
        tag_q[st]   <= tag_q[st-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INPUT
  // ---------------------------------------------------------------------------
  sfu_op_e op_q[ST_IN:ST_CHECK];
  f32_t    in_x_q;

  always_ff @(posedge clk_i) begin
    op_q[ST_IN] <= op_i;
    for (int unsigned st = ST_IN + 1; st <= ST_CHECK; st++) begin
      op_q[st] <= op_q[st-1];
    end
    in_x_q <= x_i;
  end

  // ---------------------------------------------------------------------------
  // UNPACK AND NORMALIZE
  // ---------------------------------------------------------------------------
  logic                    exp_zero;
  logic                    exp_ones;
  logic                    frac_zero;
  logic        [      4:0] unpack_lead;
  logic        [SIG_W-1:0] unpack_sig;
  logic signed [EXP_W-1:0] subnormal_exp;
  logic signed [EXP_W-1:0] normal_exp;
  logic signed [EXP_W-1:0] unpack_exp;
  logic                    unpack_special;
  f32_t                    unpack_special_res;

  assign exp_zero = in_x_q[30:23] == 8'h00;
  assign exp_ones = in_x_q[30:23] == EXP_ONES;
  assign frac_zero = in_x_q[22:0] == 23'h0;
  assign unpack_lead = leading_zeros(in_x_q[22:0]);

  // subnormal normalization
  assign unpack_sig = exp_zero ? {in_x_q[22:0], 1'b0} << unpack_lead : {1'b1, in_x_q[22:0]};
  assign subnormal_exp = -BIAS - $signed(EXP_W'(unpack_lead));
  assign normal_exp = $signed(EXP_W'(in_x_q[30:23])) - BIAS;
  assign unpack_exp = exp_zero ? subnormal_exp : normal_exp;

  always_comb begin
    unpack_special     = 1'b1;
    unpack_special_res = HK_F32_QNAN;
    if (exp_ones && !frac_zero) begin
      unpack_special_res = HK_F32_QNAN;
    end else if (exp_zero && frac_zero) begin
      unpack_special_res = {in_x_q[31], INF_MAG};
    end else if (op_q[ST_IN] == SFU_RSQRT && in_x_q[31]) begin
      unpack_special_res = HK_F32_QNAN;
    end else if (exp_ones) begin
      unpack_special_res = {in_x_q[31], 31'h0};
    end else begin
      unpack_special = 1'b0;
    end
  end

  logic                    unpacked_sign_q;
  logic                    unpacked_special_q;
  f32_t                    unpacked_special_res_q;
  logic        [SIG_W-1:0] unpacked_sig_q;
  logic signed [EXP_W-1:0] unpacked_exp_q;

  always_ff @(posedge clk_i) begin
    unpacked_sign_q        <= in_x_q[31];
    unpacked_special_q     <= unpack_special;
    unpacked_special_res_q <= unpack_special_res;
    unpacked_sig_q         <= unpack_sig;
    unpacked_exp_q         <= unpack_exp;
  end

  // ---------------------------------------------------------------------------
  // SEED AND RESULT EXPONENT
  // ---------------------------------------------------------------------------
  logic                     seed_odd;
  logic        [       7:0] recip_index;
  logic        [       7:0] rsqrt_index;
  logic        [SEED_W-1:0] recip_seed;
  logic signed [ EXP_W-1:0] even_exp;
  logic        [SEED_W-1:0] seed_value;
  logic        [ POW_W-1:0] seed_pow;
  logic        [MANT_W-1:0] seed_mant;
  logic signed [ EXP_W-1:0] seed_scale;  // result is y * 2^scale, y in (1/2, 1]
  logic                     seed_exact;
  logic signed [ EXP_W-1:0] result_exp;
  logic                     seed_subnormal;
  logic                     seed_overflow;
  logic        [       7:0] seed_field;
  logic        [       1:0] seed_denorm;
  logic                     seed_special;
  f32_t                     seed_special_res;

  assign seed_odd    = unpacked_exp_q[0];
  assign even_exp    = unpacked_exp_q - $signed(EXP_W'(seed_odd));
  assign recip_index = unpacked_sig_q[22:15];
  assign rsqrt_index = {seed_odd, unpacked_sig_q[22:16]};
  assign recip_seed  = RECIP_SEEDS[recip_index*SEED_W+:SEED_W];

  always_comb begin
    if (op_q[ST_UNPACK] == SFU_RSQRT) begin
      seed_value = RSQRT_SEEDS[rsqrt_index*SEED_W+:SEED_W];
      seed_pow = {
        RSQRT_SQUARES_HIGH[rsqrt_index*SEED_W+:SEED_W],
        RSQRT_SQUARES_LOW[rsqrt_index*SEED_W+:SEED_W]
      };
      seed_mant = seed_odd ? {unpacked_sig_q, 1'b0} : {1'b0, unpacked_sig_q};
      seed_scale = -(even_exp >>> 1);
      seed_exact = (unpacked_sig_q[22:0] == 23'h0) && !seed_odd;
    end else begin
      seed_value = recip_seed;
      seed_pow   = {recip_seed, HALF_W'(0)};
      seed_mant  = {1'b0, unpacked_sig_q};
      seed_scale = -unpacked_exp_q;
      seed_exact = unpacked_sig_q[22:0] == 23'h0;
    end
  end

  // An exact power of two is final here, and so is the overflowing reciprocal
  // of a small subnormal. Otherwise the result exponent is scale - 1, and the
  // two lowest exponents of a reciprocal come out subnormal.
  assign result_exp     = seed_exact ? seed_scale : seed_scale - ONE_EXP;
  assign seed_subnormal = result_exp < MIN_NORMAL_EXP;
  assign seed_overflow  = result_exp > MAX_EXP;
  assign seed_field     = seed_subnormal ? 8'h00 : 8'($unsigned(result_exp + BIAS));
  assign seed_denorm    = seed_subnormal ? 2'($unsigned(MIN_NORMAL_EXP - result_exp)) : 2'd0;
  assign seed_special   = unpacked_special_q || seed_exact || seed_overflow;

  always_comb begin
    if (unpacked_special_q) begin
      seed_special_res = unpacked_special_res_q;
    end else if (seed_overflow) begin
      seed_special_res = {unpacked_sign_q, INF_MAG};
    end else begin
      seed_special_res = {unpacked_sign_q, seed_field, seed_subnormal ? HALF_MANT : 23'h0};
    end
  end

  logic              special_q    [  ST_SEED:ST_CHECK];
  f32_t              special_res_q[  ST_SEED:ST_CHECK];
  logic [MANT_W-1:0] mant_q       [ST_SEED:ST_MID_POW];
  logic [SEED_W-1:0] seed_q       [  ST_SEED:ST_SCALE];
  logic              sign_q       [  ST_SEED:ST_SCALE];
  logic [       7:0] field_q      [  ST_SEED:ST_SCALE];
  logic [       1:0] denorm_q     [  ST_SEED:ST_SCALE];
  logic [ POW_W-1:0] seed_pow_q;

  always_ff @(posedge clk_i) begin
    special_q[ST_SEED]     <= seed_special;
    special_res_q[ST_SEED] <= seed_special_res;
    mant_q[ST_SEED]        <= seed_mant;
    seed_q[ST_SEED]        <= seed_value;
    sign_q[ST_SEED]        <= unpacked_sign_q;
    field_q[ST_SEED]       <= seed_field;
    denorm_q[ST_SEED]      <= seed_denorm;
    seed_pow_q             <= seed_pow;
    for (int unsigned st = ST_SEED + 1; st <= ST_CHECK; st++) begin
      special_q[st]     <= special_q[st-1];
      special_res_q[st] <= special_res_q[st-1];
    end
    for (int unsigned st = ST_SEED + 1; st <= ST_MID_POW; st++) begin
      mant_q[st] <= mant_q[st-1];
    end
    for (int unsigned st = ST_SEED + 1; st <= ST_SCALE; st++) begin
      seed_q[st]   <= seed_q[st-1];
      sign_q[st]   <= sign_q[st-1];
      field_q[st]  <= field_q[st-1];
      denorm_q[st] <= denorm_q[st-1];
    end
  end

  // ---------------------------------------------------------------------------
  // SIGNIFICAND TIMES SEED POWER
  // ---------------------------------------------------------------------------
  logic [SEED_PROD_W-1:0] seed_prod_low_q;
  logic [SEED_PROD_W-1:0] seed_prod_high_q;

  always_ff @(posedge clk_i) begin
    seed_prod_low_q  <= SEED_PROD_W'(mant_q[ST_SEED]) * SEED_PROD_W'(seed_pow_q[HALF_W-1:0]);
    seed_prod_high_q <= SEED_PROD_W'(mant_q[ST_SEED]) * SEED_PROD_W'(seed_pow_q[POW_W-1:HALF_W]);
  end

  // ---------------------------------------------------------------------------
  // DELTA
  // ---------------------------------------------------------------------------
  // m*y0^k lies within 2^-7 of one, so delta = 1 - m*y0^k is formed modulo
  // 2^-6 and read as a signed number. Its bits below 2^-40 are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ DELTA_RAW_W-1:0] delta_raw;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SEED_TOTAL_W-1:0] seed_prod_total;

  assign seed_prod_total = SEED_TOTAL_W'(seed_prod_low_q) + {seed_prod_high_q, HALF_W'(0)};
  assign delta_raw = -seed_prod_total[DELTA_RAW_W-1:0];

  logic signed [DELTA_W-1:0] delta_q[ST_DELTA:ST_SQUARE];

  always_ff @(posedge clk_i) begin
    delta_q[ST_DELTA]  <= $signed(delta_raw[DELTA_RAW_W-1-:DELTA_W]);
    delta_q[ST_SQUARE] <= delta_q[ST_DELTA];
  end

  // ---------------------------------------------------------------------------
  // SERIES
  // ---------------------------------------------------------------------------
  // cubic series in delta
  logic signed [  DELTA_SHORT_W-1:0] delta_short;
  logic signed [2*DELTA_SHORT_W-1:0] delta_sq_full;
  logic signed [     DELTA_SQ_W-1:0] delta_sq_q;

  assign delta_short   = $signed(delta_q[ST_DELTA][DELTA_W-1-:DELTA_SHORT_W]);
  assign delta_sq_full = delta_short * delta_short;

  always_ff @(posedge clk_i) begin
    delta_sq_q <= DELTA_SQ_W'(delta_sq_full >>> 6);
  end

  logic signed [   DELTA_COARSE_W-1:0] delta_coarse;
  logic signed [DELTA_SQ_COARSE_W-1:0] delta_sq_coarse;
  logic signed [      CUBE_FULL_W-1:0] cube_full;
  logic signed [         SERIES_W-1:0] delta_wide;
  logic signed [         SERIES_W-1:0] delta_sq_wide;
  logic signed [         SERIES_W-1:0] series_low;

  assign delta_coarse = $signed(delta_q[ST_SQUARE][DELTA_W-1-:DELTA_COARSE_W]);
  assign delta_sq_coarse = DELTA_SQ_COARSE_W'(delta_sq_q >>> 14);
  assign cube_full = CUBE_FULL_W'(delta_sq_coarse) * CUBE_FULL_W'(delta_coarse);
  assign delta_wide = SERIES_W'(delta_q[ST_SQUARE]);
  assign delta_sq_wide = SERIES_W'(delta_sq_q);
  assign series_low      = (op_q[ST_SQUARE] == SFU_RSQRT) ?
      (delta_wide >>> 1) + (delta_sq_wide >>> 2) + (delta_sq_wide >>> 3) :
      delta_wide + delta_sq_wide;

  logic signed [SERIES_W-1:0] series_low_q;
  logic signed [  CUBE_W-1:0] cube_q;

  always_ff @(posedge clk_i) begin
    series_low_q <= series_low;
    cube_q       <= CUBE_W'(cube_full >>> 3);
  end

  logic signed [SERIES_W-1:0] cube_wide;
  logic signed [SERIES_W-1:0] series_sum;
  logic signed [SERIES_W-1:0] series_q;

  assign cube_wide = SERIES_W'(cube_q);
  assign series_sum = (op_q[ST_CUBE] == SFU_RSQRT) ?
      series_low_q + (cube_wide >>> 2) + (cube_wide >>> 4) : series_low_q + cube_wide;

  always_ff @(posedge clk_i) begin
    series_q <= series_sum;
  end

  // ---------------------------------------------------------------------------
  // APPROXIMATION AND CANDIDATE
  // ---------------------------------------------------------------------------
  logic signed [SERIES_SHORT_W-1:0] series_short;
  logic signed [       SCALE_W-1:0] scale_q;

  assign series_short = SERIES_SHORT_W'(series_q >>> (SERIES_W - SERIES_SHORT_W));

  always_ff @(posedge clk_i) begin
    scale_q <= $signed(SCALE_W'(seed_q[ST_SERIES])) * SCALE_W'(series_short);
  end

  // y = y0 + y0*E is within 2^-29 of the exact value, so the correctly rounded
  // result is the truncation q or q + ulp, and the midpoint between decides.
  logic [APPROX_W-1:0] approx;
  logic [   SIG_W-1:0] cand_sig;
  logic [   SIG_W-1:0] cand_kept;
  logic [   MID_W-1:0] cand_mid;
  logic [   SIG_W-1:0] cand_shifted;
  f32_t                cand_res;

  assign approx       = APPROX_W'({seed_q[ST_SCALE], 32'h0}) + $unsigned(APPROX_W'(scale_q));
  assign cand_sig     = approx[43-:SIG_W];
  assign cand_shifted = cand_sig >> denorm_q[ST_SCALE];
  assign cand_kept    = cand_shifted << denorm_q[ST_SCALE];
  assign cand_mid     = {cand_kept, 1'b0} | (MID_W'(1'b1) << denorm_q[ST_SCALE]);
  assign cand_res     = {sign_q[ST_SCALE], field_q[ST_SCALE], cand_shifted[22:0]};

  logic [MID_W-1:0] mid_q     [ ST_CAND:ST_MID_SQ];
  f32_t             cand_res_q[  ST_CAND:ST_CHECK];
  f32_t             cand_up_q [ST_MID_SQ:ST_CHECK];

  always_ff @(posedge clk_i) begin
    mid_q[ST_CAND]      <= cand_mid;
    mid_q[ST_MID_SQ]    <= mid_q[ST_CAND];
    cand_res_q[ST_CAND] <= cand_res;
    for (int unsigned st = ST_CAND + 1; st <= ST_CHECK; st++) begin
      cand_res_q[st] <= cand_res_q[st-1];
    end
    cand_up_q[ST_MID_SQ] <= {cand_res_q[ST_CAND][31], cand_res_q[ST_CAND][30:0] + 31'd1};
    for (int unsigned st = ST_MID_SQ + 1; st <= ST_CHECK; st++) begin
      cand_up_q[st] <= cand_up_q[st-1];
    end
  end

  // ---------------------------------------------------------------------------
  // ROUNDING CHECK
  // ---------------------------------------------------------------------------
  // With h the midpoint of q and q + ulp, the reciprocal rounds up when
  // m*h < 1 and the square root when m*h^2 < 1. Both products lie within
  // 2^-21 of one, so they are formed modulo 2^54 of their units.
  logic [ MID_SQ_LOW_W-1:0] mid_sq_low_q;
  logic [MID_SQ_HIGH_W-1:0] mid_sq_high_q;

  always_ff @(posedge clk_i) begin
    mid_sq_low_q <= MID_SQ_LOW_W'(mid_q[ST_CAND]) * MID_SQ_LOW_W'(mid_q[ST_CAND][MID_LOW_W-1:0]);
    mid_sq_high_q <= MID_SQ_HIGH_W'(mid_q[ST_CAND]) * MID_SQ_HIGH_W'(mid_q[ST_CAND][MID_W-1:MID_LOW_W]);
  end

  logic [MID_POW_W-1:0] mid_pow_q;

  always_ff @(posedge clk_i) begin
    if (op_q[ST_MID_SQ] == SFU_RSQRT) begin
      mid_pow_q <= MID_POW_W'(mid_sq_low_q) + {mid_sq_high_q, MID_LOW_W'(0)};
    end else begin
      mid_pow_q <= MID_POW_W'(mid_q[ST_MID_SQ]);
    end
  end

  logic [ PART_W-1:0] part0_q;
  logic [ PART_W-1:0] part1_q;
  logic [PART2_W-1:0] part2_q;
  logic [PART3_W-1:0] part3_q;

  // products modulo 2^54
  always_ff @(posedge clk_i) begin
    part0_q <= PART_W'(mant_q[ST_MID_POW]) * PART_W'(mid_pow_q[0+:CHUNK_W]);
    part1_q <= PART_W'(mant_q[ST_MID_POW]) * PART_W'(mid_pow_q[CHUNK_W+:CHUNK_W]);
    part2_q <= PART2_W'(mant_q[ST_MID_POW]) * PART2_W'(mid_pow_q[2*CHUNK_W+:CHUNK_W]);
    part3_q <= PART3_W'(mant_q[ST_MID_POW]) * PART3_W'(mid_pow_q[MID_POW_W-1-:TOP_CHUNK_W]);
  end

  // One is 2^48 in reciprocal units, and 2^73 is zero modulo 2^54.
  logic [REM_W-1:0] remainder;
  logic             round_up;

  assign remainder = REM_W'(part0_q) + REM_W'({part1_q, CHUNK_W'(0)}) +
      {part2_q, (2 * CHUNK_W)'(0)} + {part3_q, (3 * CHUNK_W)'(0)} -
      ((op_q[ST_CHECK] == SFU_RSQRT) ? REM_W'(0) : RECIP_ONE);
  assign round_up = remainder[REM_W-1];

  f32_t res_q;

  always_ff @(posedge clk_i) begin
    if (special_q[ST_CHECK]) begin
      res_q <= special_res_q[ST_CHECK];
    end else if (round_up) begin
      res_q <= cand_up_q[ST_CHECK];
    end else begin
      res_q <= cand_res_q[ST_CHECK];
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT DELAY
  // ---------------------------------------------------------------------------
  if (LATENCY < CORE_LAT) begin : g_latency_check
    $error("hk_sfu_recip needs LATENCY of at least %0d", CORE_LAT);
  end

  if (LATENCY > CORE_LAT) begin : g_delay
    localparam int unsigned EXTRA = LATENCY - CORE_LAT;
    logic             extra_valid_q[EXTRA];
    logic [TAG_W-1:0] extra_tag_q  [EXTRA];
    f32_t             extra_res_q  [EXTRA];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned idx = 0; idx < EXTRA; idx++) begin
          extra_valid_q[idx] <= 1'b0;
          extra_tag_q[idx]   <= '0;
        end
      end else begin
        extra_valid_q[0] <= valid_q[CORE_LAT];
        extra_tag_q[0]   <= tag_q[CORE_LAT];
        for (int unsigned idx = 1; idx < EXTRA; idx++) begin
          extra_valid_q[idx] <= extra_valid_q[idx-1];
          extra_tag_q[idx]   <= extra_tag_q[idx-1];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      extra_res_q[0] <= res_q;
      for (int unsigned idx = 1; idx < EXTRA; idx++) begin
        extra_res_q[idx] <= extra_res_q[idx-1];
      end
    end

    assign valid_o = extra_valid_q[EXTRA-1];
    assign tag_o   = extra_tag_q[EXTRA-1];
    assign res_o   = extra_res_q[EXTRA-1];
  end else begin : g_direct
    assign valid_o = valid_q[CORE_LAT];
    assign tag_o   = tag_q[CORE_LAT];
    assign res_o   = res_q;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic [   APPROX_W-1:0] approx_top;
  logic [SEED_TOTAL_W-41:0] seed_prod_top;

  assign approx_top    = approx >> 43;
  assign seed_prod_top = seed_prod_total[SEED_TOTAL_W-1:40];

  `HK_ASSERT(FixedLatency, valid_i |-> ##LATENCY valid_o)
  // delta within seed bound
  `HK_ASSERT(
      DeltaBounded,
      valid_q[ST_SEED_PROD] && !special_q[ST_SEED_PROD] |-> seed_prod_top inside {9'd127, 9'd128})
  `HK_ASSERT(CandidateNormalized,
             valid_q[ST_SCALE] && !special_q[ST_SCALE] |-> approx_top == APPROX_W'(1'b1))
  `HK_ASSERT(RemainderBounded,
             valid_q[ST_CHECK] && !special_q[ST_CHECK] |-> remainder[REM_W-1] == remainder[REM_W-2])

endmodule
