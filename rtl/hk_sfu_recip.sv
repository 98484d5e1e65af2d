// Pipelined binary32 reciprocal and reciprocal square root with an exact rounding check.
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
  localparam int unsigned StIn = 1;  // input register
  localparam int unsigned StUnpack = 2;  // class, normalized significand
  localparam int unsigned StSeed = 3;  // table seed, result exponent
  localparam int unsigned StSeedProd = 4;  // significand times seed power
  localparam int unsigned StDelta = 5;  // 1 - m*y0^k
  localparam int unsigned StSquare = 6;  // delta^2
  localparam int unsigned StCube = 7;  // delta^3, first series terms
  localparam int unsigned StSeries = 8;  // series sum
  localparam int unsigned StScale = 9;  // y0 times the series
  localparam int unsigned StCand = 10;  // truncated candidate, midpoint
  localparam int unsigned StMidSq = 11;  // midpoint squared in two halves
  localparam int unsigned StMidPow = 12;  // midpoint or its square
  localparam int unsigned StCheck = 13;  // remainder partial products
  localparam int unsigned CoreLat = 14;  // result register

  // ---------------------------------------------------------------------------
  // WIDTHS AND FIXED-POINT UNITS
  // ---------------------------------------------------------------------------
  localparam int unsigned SigW = 24;  // normalized significand 1.23
  localparam int unsigned ExpW = 10;  // unbiased exponents
  localparam int unsigned MantW = 25;  // m or 2m, units 2^-23
  localparam int unsigned SeedW = 12;  // y0, units 2^-12
  localparam int unsigned PowW = 2 * SeedW;  // y0^2 or y0, units 2^-24
  localparam int unsigned HalfW = PowW / 2;
  localparam int unsigned SeedProdW = MantW + HalfW;  // units 2^-47
  localparam int unsigned SeedTotalW = MantW + PowW;
  localparam int unsigned DeltaRawW = 41;  // units 2^-47, |delta| < 2^-7
  localparam int unsigned DeltaW = 34;  // units 2^-40
  localparam int unsigned DeltaShortW = 17;  // units 2^-23
  localparam int unsigned DeltaSqW = 26;  // units 2^-40
  localparam int unsigned DeltaCoarseW = 11;  // units 2^-17
  localparam int unsigned DeltaSqCoarseW = 12;  // units 2^-26
  localparam int unsigned CubeFullW = DeltaCoarseW + DeltaSqCoarseW;  // units 2^-43
  localparam int unsigned CubeW = 20;  // units 2^-40
  localparam int unsigned SeriesW = 36;  // units 2^-40
  localparam int unsigned SeriesShortW = 28;  // units 2^-32
  localparam int unsigned ScaleW = SeedW + 1 + SeriesShortW;  // units 2^-44
  localparam int unsigned ApproxW = 46;  // units 2^-44
  localparam int unsigned MidW = 25;  // units 2^-25
  localparam int unsigned MidLowW = 13;
  localparam int unsigned MidHighW = MidW - MidLowW;
  localparam int unsigned MidSqLowW = MidW + MidLowW;
  localparam int unsigned MidSqHighW = MidW + MidHighW;
  localparam int unsigned MidPowW = 2 * MidW;  // units 2^-50 or 2^-25
  localparam int unsigned ChunkW = 13;
  localparam int unsigned TopChunkW = MidPowW - 3 * ChunkW;
  localparam int unsigned PartW = MantW + ChunkW;
  localparam int unsigned RemW = 54;  // remainder modulus bits
  localparam int unsigned Part2W = RemW - 2 * ChunkW;
  localparam int unsigned Part3W = RemW - 3 * ChunkW;

  localparam int unsigned SeedEntries = 256;
  localparam logic [7:0] ExpOnes = 8'hff;
  localparam logic [30:0] InfMag = 31'h7f80_0000;
  localparam logic [22:0] HalfMant = 23'h40_0000;
  localparam logic [RemW-1:0] RecipOne = RemW'(1) << 48;
  localparam logic signed [ExpW-1:0] Bias = ExpW'(127);
  localparam logic signed [ExpW-1:0] MinNormalExp = -ExpW'(126);
  localparam logic signed [ExpW-1:0] MaxExp = ExpW'(127);
  localparam logic signed [ExpW-1:0] OneExp = ExpW'(1);

  // ---------------------------------------------------------------------------
  // SEED TABLES
  // ---------------------------------------------------------------------------
  // Both tables are evaluated at elaboration. Reciprocal entry i is the
  // integer nearest to 2^12 * 2 / (m_lo + m_hi) over m in [1 + i/256,
  // 1 + (i+1)/256). Square-root entry {odd, j} is the integer nearest to
  // 2^12 * sqrt(2 / (m_lo + m_hi)) over m in [1 + j/128, 1 + (j+1)/128), or
  // over 2m for an odd exponent, with its exact square beside it.
  function automatic logic [SeedEntries*SeedW-1:0] recip_seed_table();
    logic [SeedEntries*SeedW-1:0] table_bits;
    longint unsigned denominator;
    for (int unsigned idx = 0; idx < SeedEntries; idx++) begin
      denominator = 64'(513 + 2 * idx);
      table_bits[idx*SeedW+:SeedW] = SeedW'(((64'd1 << 22) + denominator) / (2 * denominator));
    end
    return table_bits;
  endfunction

  function automatic longint unsigned nearest_root(input longint unsigned value);
    longint unsigned root;
    longint unsigned trial;
    root = 0;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      trial = root | (64'd1 << bit_index);
      if (trial * trial <= value) root = trial;
    end
    if (4 * value >= (2 * root + 1) * (2 * root + 1)) root = root + 1;
    return root;
  endfunction

  // part 0 is y0, parts 1 and 2 are the low and high halves of y0^2
  function automatic logic [SeedEntries*SeedW-1:0] rsqrt_seed_table(input int unsigned part);
    logic [SeedEntries*SeedW-1:0] table_bits;
    longint unsigned numerator;
    longint unsigned denominator;
    longint unsigned root;
    longint unsigned square;
    logic [SeedW-1:0] entry;
    int unsigned interval;
    for (int unsigned idx = 0; idx < SeedEntries; idx++) begin
      interval = idx % (SeedEntries / 2);
      numerator = (idx >= SeedEntries / 2) ? 64'd1 << 31 : 64'd1 << 32;
      denominator = 64'(257 + 2 * interval);
      root = nearest_root(numerator / denominator);
      square = root * root;
      if (part == 0) entry = SeedW'(root);
      else if (part == 1) entry = SeedW'(square);
      else entry = SeedW'(square >> SeedW);
      table_bits[idx*SeedW+:SeedW] = entry;
    end
    return table_bits;
  endfunction

  // Each table stays within the synthesis limit of 4096 bits for one
  // inferred memory, so it is built from logic.
  localparam logic [SeedEntries*SeedW-1:0] RecipSeeds = recip_seed_table();
  localparam logic [SeedEntries*SeedW-1:0] RsqrtSeeds = rsqrt_seed_table(0);
  localparam logic [SeedEntries*SeedW-1:0] RsqrtSquaresLow = rsqrt_seed_table(1);
  localparam logic [SeedEntries*SeedW-1:0] RsqrtSquaresHigh = rsqrt_seed_table(2);

  function automatic logic [4:0] leading_zeros(input logic [22:0] value);
    logic [4:0] count;
    count = 5'd23;
    for (int unsigned bit_index = 0; bit_index < 23; bit_index++) begin
      if (value[bit_index]) count = 5'(22 - bit_index);
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // CONTROL PIPELINE
  // ---------------------------------------------------------------------------
  logic             valid_q[StIn:CoreLat];
  logic [TAG_W-1:0] tag_q  [StIn:CoreLat];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned st = StIn; st <= CoreLat; st++) begin
        valid_q[st] <= 1'b0;
        tag_q[st]   <= '0;
      end
    end else begin
      valid_q[StIn] <= valid_i;
      tag_q[StIn]   <= tag_i;
      for (int unsigned st = StIn + 1; st <= CoreLat; st++) begin
        valid_q[st] <= valid_q[st-1];
        tag_q[st]   <= tag_q[st-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INPUT
  // ---------------------------------------------------------------------------
  sfu_op_e op_q[StIn:StCheck];
  f32_t    in_x_q;

  always_ff @(posedge clk_i) begin
    op_q[StIn] <= op_i;
    for (int unsigned st = StIn + 1; st <= StCheck; st++) op_q[st] <= op_q[st-1];
    in_x_q <= x_i;
  end

  // ---------------------------------------------------------------------------
  // UNPACK AND NORMALIZE
  // ---------------------------------------------------------------------------
  logic                   exp_zero;
  logic                   exp_ones;
  logic                   frac_zero;
  logic        [     4:0] unpack_lead;
  logic        [SigW-1:0] unpack_sig;
  logic signed [ExpW-1:0] subnormal_exp;
  logic signed [ExpW-1:0] normal_exp;
  logic signed [ExpW-1:0] unpack_exp;
  logic                   unpack_special;
  f32_t                   unpack_special_res;

  assign exp_zero = in_x_q[30:23] == 8'h00;
  assign exp_ones = in_x_q[30:23] == ExpOnes;
  assign frac_zero = in_x_q[22:0] == 23'h0;
  assign unpack_lead = leading_zeros(in_x_q[22:0]);

  // subnormal 0.f * 2^-126 becomes 1.f' * 2^(-127 - lead)
  assign unpack_sig = exp_zero ? {in_x_q[22:0], 1'b0} << unpack_lead : {1'b1, in_x_q[22:0]};
  assign subnormal_exp = -Bias - $signed(ExpW'(unpack_lead));
  assign normal_exp = $signed(ExpW'(in_x_q[30:23])) - Bias;
  assign unpack_exp = exp_zero ? subnormal_exp : normal_exp;

  always_comb begin
    unpack_special     = 1'b1;
    unpack_special_res = HK_F32_QNAN;
    if (exp_ones && !frac_zero) begin
      unpack_special_res = HK_F32_QNAN;
    end else if (exp_zero && frac_zero) begin
      unpack_special_res = {in_x_q[31], InfMag};
    end else if (op_q[StIn] == SFU_RSQRT && in_x_q[31]) begin
      unpack_special_res = HK_F32_QNAN;
    end else if (exp_ones) begin
      unpack_special_res = {in_x_q[31], 31'h0};
    end else begin
      unpack_special = 1'b0;
    end
  end

  logic                   unp_sign_q;
  logic                   unp_special_q;
  f32_t                   unp_special_res_q;
  logic        [SigW-1:0] unp_sig_q;
  logic signed [ExpW-1:0] unp_exp_q;

  always_ff @(posedge clk_i) begin
    unp_sign_q        <= in_x_q[31];
    unp_special_q     <= unpack_special;
    unp_special_res_q <= unpack_special_res;
    unp_sig_q         <= unpack_sig;
    unp_exp_q         <= unpack_exp;
  end

  // ---------------------------------------------------------------------------
  // SEED AND RESULT EXPONENT
  // ---------------------------------------------------------------------------
  logic                    seed_odd;
  logic        [      7:0] recip_index;
  logic        [      7:0] rsqrt_index;
  logic        [SeedW-1:0] recip_seed;
  logic signed [ ExpW-1:0] even_exp;
  logic        [SeedW-1:0] seed_value;
  logic        [ PowW-1:0] seed_pow;
  logic        [MantW-1:0] seed_mant;
  logic signed [ ExpW-1:0] seed_scale;  // result is y * 2^scale, y in (1/2, 1]
  logic                    seed_exact;
  logic signed [ ExpW-1:0] result_exp;
  logic                    seed_subnormal;
  logic                    seed_overflow;
  logic        [      7:0] seed_field;
  logic        [      1:0] seed_denorm;
  logic                    seed_special;
  f32_t                    seed_special_res;

  assign seed_odd    = unp_exp_q[0];
  assign even_exp    = unp_exp_q - $signed(ExpW'(seed_odd));
  assign recip_index = unp_sig_q[22:15];
  assign rsqrt_index = {seed_odd, unp_sig_q[22:16]};
  assign recip_seed  = RecipSeeds[recip_index*SeedW+:SeedW];

  always_comb begin
    if (op_q[StUnpack] == SFU_RSQRT) begin
      seed_value = RsqrtSeeds[rsqrt_index*SeedW+:SeedW];
      seed_pow = {
        RsqrtSquaresHigh[rsqrt_index*SeedW+:SeedW], RsqrtSquaresLow[rsqrt_index*SeedW+:SeedW]
      };
      seed_mant = seed_odd ? {unp_sig_q, 1'b0} : {1'b0, unp_sig_q};
      seed_scale = -(even_exp >>> 1);
      seed_exact = (unp_sig_q[22:0] == 23'h0) && !seed_odd;
    end else begin
      seed_value = recip_seed;
      seed_pow   = {recip_seed, HalfW'(0)};
      seed_mant  = {1'b0, unp_sig_q};
      seed_scale = -unp_exp_q;
      seed_exact = unp_sig_q[22:0] == 23'h0;
    end
  end

  // An exact power of two is final here, and so is the overflowing reciprocal
  // of a small subnormal. Otherwise the result exponent is scale - 1, and the
  // two lowest exponents of a reciprocal come out subnormal.
  assign result_exp     = seed_exact ? seed_scale : seed_scale - OneExp;
  assign seed_subnormal = result_exp < MinNormalExp;
  assign seed_overflow  = result_exp > MaxExp;
  assign seed_field     = seed_subnormal ? 8'h00 : 8'($unsigned(result_exp + Bias));
  assign seed_denorm    = seed_subnormal ? 2'($unsigned(MinNormalExp - result_exp)) : 2'd0;
  assign seed_special   = unp_special_q || seed_exact || seed_overflow;

  always_comb begin
    if (unp_special_q) begin
      seed_special_res = unp_special_res_q;
    end else if (seed_overflow) begin
      seed_special_res = {unp_sign_q, InfMag};
    end else begin
      seed_special_res = {unp_sign_q, seed_field, seed_subnormal ? HalfMant : 23'h0};
    end
  end

  logic             special_q    [ StSeed:StCheck];
  f32_t             special_res_q[ StSeed:StCheck];
  logic [MantW-1:0] mant_q       [StSeed:StMidPow];
  logic [SeedW-1:0] seed_q       [ StSeed:StScale];
  logic             sign_q       [ StSeed:StScale];
  logic [      7:0] field_q      [ StSeed:StScale];
  logic [      1:0] denorm_q     [ StSeed:StScale];
  logic [ PowW-1:0] seed_pow_q;

  always_ff @(posedge clk_i) begin
    special_q[StSeed]     <= seed_special;
    special_res_q[StSeed] <= seed_special_res;
    mant_q[StSeed]        <= seed_mant;
    seed_q[StSeed]        <= seed_value;
    sign_q[StSeed]        <= unp_sign_q;
    field_q[StSeed]       <= seed_field;
    denorm_q[StSeed]      <= seed_denorm;
    seed_pow_q            <= seed_pow;
    for (int unsigned st = StSeed + 1; st <= StCheck; st++) begin
      special_q[st]     <= special_q[st-1];
      special_res_q[st] <= special_res_q[st-1];
    end
    for (int unsigned st = StSeed + 1; st <= StMidPow; st++) mant_q[st] <= mant_q[st-1];
    for (int unsigned st = StSeed + 1; st <= StScale; st++) begin
      seed_q[st]   <= seed_q[st-1];
      sign_q[st]   <= sign_q[st-1];
      field_q[st]  <= field_q[st-1];
      denorm_q[st] <= denorm_q[st-1];
    end
  end

  // ---------------------------------------------------------------------------
  // SIGNIFICAND TIMES SEED POWER
  // ---------------------------------------------------------------------------
  logic [SeedProdW-1:0] seed_prod_low_q;
  logic [SeedProdW-1:0] seed_prod_high_q;

  always_ff @(posedge clk_i) begin
    seed_prod_low_q  <= SeedProdW'(mant_q[StSeed]) * SeedProdW'(seed_pow_q[HalfW-1:0]);
    seed_prod_high_q <= SeedProdW'(mant_q[StSeed]) * SeedProdW'(seed_pow_q[PowW-1:HalfW]);
  end

  // ---------------------------------------------------------------------------
  // DELTA
  // ---------------------------------------------------------------------------
  // m*y0^k lies within 2^-7 of one, so delta = 1 - m*y0^k is formed modulo
  // 2^-6 and read as a signed number. Its bits below 2^-40 are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ DeltaRawW-1:0] delta_raw;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SeedTotalW-1:0] seed_prod_total;

  assign seed_prod_total = SeedTotalW'(seed_prod_low_q) + {seed_prod_high_q, HalfW'(0)};
  assign delta_raw = -seed_prod_total[DeltaRawW-1:0];

  logic signed [DeltaW-1:0] delta_q[StDelta:StSquare];

  always_ff @(posedge clk_i) begin
    delta_q[StDelta]  <= $signed(delta_raw[DeltaRawW-1-:DeltaW]);
    delta_q[StSquare] <= delta_q[StDelta];
  end

  // ---------------------------------------------------------------------------
  // SERIES
  // ---------------------------------------------------------------------------
  // 1/m = y0 / (1 - delta) and 1/sqrt(m) = y0 / sqrt(1 - delta), expanded to
  // the cubic term. Each power is formed from a shortened delta.
  logic signed [  DeltaShortW-1:0] delta_short;
  logic signed [2*DeltaShortW-1:0] delta_sq_full;
  logic signed [     DeltaSqW-1:0] delta_sq_q;

  assign delta_short   = $signed(delta_q[StDelta][DeltaW-1-:DeltaShortW]);
  assign delta_sq_full = delta_short * delta_short;

  always_ff @(posedge clk_i) begin
    delta_sq_q <= DeltaSqW'(delta_sq_full >>> 6);
  end

  logic signed [  DeltaCoarseW-1:0] delta_coarse;
  logic signed [DeltaSqCoarseW-1:0] delta_sq_coarse;
  logic signed [     CubeFullW-1:0] cube_full;
  logic signed [       SeriesW-1:0] delta_wide;
  logic signed [       SeriesW-1:0] delta_sq_wide;
  logic signed [       SeriesW-1:0] series_low;

  assign delta_coarse = $signed(delta_q[StSquare][DeltaW-1-:DeltaCoarseW]);
  assign delta_sq_coarse = DeltaSqCoarseW'(delta_sq_q >>> 14);
  assign cube_full = CubeFullW'(delta_sq_coarse) * CubeFullW'(delta_coarse);
  assign delta_wide = SeriesW'(delta_q[StSquare]);
  assign delta_sq_wide = SeriesW'(delta_sq_q);
  assign series_low      = (op_q[StSquare] == SFU_RSQRT) ?
      (delta_wide >>> 1) + (delta_sq_wide >>> 2) + (delta_sq_wide >>> 3) :
      delta_wide + delta_sq_wide;

  logic signed [SeriesW-1:0] series_low_q;
  logic signed [  CubeW-1:0] cube_q;

  always_ff @(posedge clk_i) begin
    series_low_q <= series_low;
    cube_q       <= CubeW'(cube_full >>> 3);
  end

  logic signed [SeriesW-1:0] cube_wide;
  logic signed [SeriesW-1:0] series_sum;
  logic signed [SeriesW-1:0] series_q;

  assign cube_wide = SeriesW'(cube_q);
  assign series_sum = (op_q[StCube] == SFU_RSQRT) ?
      series_low_q + (cube_wide >>> 2) + (cube_wide >>> 4) : series_low_q + cube_wide;

  always_ff @(posedge clk_i) begin
    series_q <= series_sum;
  end

  // ---------------------------------------------------------------------------
  // APPROXIMATION AND CANDIDATE
  // ---------------------------------------------------------------------------
  logic signed [SeriesShortW-1:0] series_short;
  logic signed [      ScaleW-1:0] scale_q;

  assign series_short = SeriesShortW'(series_q >>> (SeriesW - SeriesShortW));

  always_ff @(posedge clk_i) begin
    scale_q <= $signed(ScaleW'(seed_q[StSeries])) * ScaleW'(series_short);
  end

  // y = y0 + y0*E is within 2^-29 of the exact value, so the correctly rounded
  // result is the truncation q or q + ulp, and the midpoint between decides.
  logic [ApproxW-1:0] approx;
  logic [   SigW-1:0] cand_sig;
  logic [   SigW-1:0] cand_kept;
  logic [   MidW-1:0] cand_mid;
  logic [   SigW-1:0] cand_shifted;
  f32_t               cand_res;

  assign approx       = ApproxW'({seed_q[StScale], 32'h0}) + $unsigned(ApproxW'(scale_q));
  assign cand_sig     = approx[43-:SigW];
  assign cand_shifted = cand_sig >> denorm_q[StScale];
  assign cand_kept    = cand_shifted << denorm_q[StScale];
  assign cand_mid     = {cand_kept, 1'b0} | (MidW'(1'b1) << denorm_q[StScale]);
  assign cand_res     = {sign_q[StScale], field_q[StScale], cand_shifted[22:0]};

  logic [MidW-1:0] mid_q     [ StCand:StMidSq];
  f32_t            cand_res_q[ StCand:StCheck];
  f32_t            cand_up_q [StMidSq:StCheck];

  always_ff @(posedge clk_i) begin
    mid_q[StCand]      <= cand_mid;
    mid_q[StMidSq]     <= mid_q[StCand];
    cand_res_q[StCand] <= cand_res;
    for (int unsigned st = StCand + 1; st <= StCheck; st++) cand_res_q[st] <= cand_res_q[st-1];
    cand_up_q[StMidSq] <= {cand_res_q[StCand][31], cand_res_q[StCand][30:0] + 31'd1};
    for (int unsigned st = StMidSq + 1; st <= StCheck; st++) cand_up_q[st] <= cand_up_q[st-1];
  end

  // ---------------------------------------------------------------------------
  // ROUNDING CHECK
  // ---------------------------------------------------------------------------
  // With h the midpoint of q and q + ulp, the reciprocal rounds up when
  // m*h < 1 and the square root when m*h^2 < 1. Both products lie within
  // 2^-21 of one, so they are formed modulo 2^54 of their units.
  logic [ MidSqLowW-1:0] mid_sq_low_q;
  logic [MidSqHighW-1:0] mid_sq_high_q;

  always_ff @(posedge clk_i) begin
    mid_sq_low_q  <= MidSqLowW'(mid_q[StCand]) * MidSqLowW'(mid_q[StCand][MidLowW-1:0]);
    mid_sq_high_q <= MidSqHighW'(mid_q[StCand]) * MidSqHighW'(mid_q[StCand][MidW-1:MidLowW]);
  end

  logic [MidPowW-1:0] mid_pow_q;

  always_ff @(posedge clk_i) begin
    if (op_q[StMidSq] == SFU_RSQRT) begin
      mid_pow_q <= MidPowW'(mid_sq_low_q) + {mid_sq_high_q, MidLowW'(0)};
    end else begin
      mid_pow_q <= MidPowW'(mid_q[StMidSq]);
    end
  end

  logic [ PartW-1:0] part0_q;
  logic [ PartW-1:0] part1_q;
  logic [Part2W-1:0] part2_q;
  logic [Part3W-1:0] part3_q;

  // the upper two partial products count modulo 2^54 only
  always_ff @(posedge clk_i) begin
    part0_q <= PartW'(mant_q[StMidPow]) * PartW'(mid_pow_q[0+:ChunkW]);
    part1_q <= PartW'(mant_q[StMidPow]) * PartW'(mid_pow_q[ChunkW+:ChunkW]);
    part2_q <= Part2W'(mant_q[StMidPow]) * Part2W'(mid_pow_q[2*ChunkW+:ChunkW]);
    part3_q <= Part3W'(mant_q[StMidPow]) * Part3W'(mid_pow_q[MidPowW-1-:TopChunkW]);
  end

  // One is 2^48 in reciprocal units, and 2^73 is zero modulo 2^54.
  logic [RemW-1:0] remainder;
  logic            round_up;

  assign remainder = RemW'(part0_q) + RemW'({part1_q, ChunkW'(0)}) +
      {part2_q, (2 * ChunkW)'(0)} + {part3_q, (3 * ChunkW)'(0)} -
      ((op_q[StCheck] == SFU_RSQRT) ? RemW'(0) : RecipOne);
  assign round_up = remainder[RemW-1];

  f32_t res_q;

  always_ff @(posedge clk_i) begin
    if (special_q[StCheck]) begin
      res_q <= special_res_q[StCheck];
    end else if (round_up) begin
      res_q <= cand_up_q[StCheck];
    end else begin
      res_q <= cand_res_q[StCheck];
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT DELAY
  // ---------------------------------------------------------------------------
  if (LATENCY < CoreLat) begin : g_latency_check
    $error("hk_sfu_recip needs LATENCY of at least %0d", CoreLat);
  end

  if (LATENCY > CoreLat) begin : g_delay
    localparam int unsigned Extra = LATENCY - CoreLat;
    logic             extra_valid_q[Extra];
    logic [TAG_W-1:0] extra_tag_q  [Extra];
    f32_t             extra_res_q  [Extra];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned idx = 0; idx < Extra; idx++) begin
          extra_valid_q[idx] <= 1'b0;
          extra_tag_q[idx]   <= '0;
        end
      end else begin
        extra_valid_q[0] <= valid_q[CoreLat];
        extra_tag_q[0]   <= tag_q[CoreLat];
        for (int unsigned idx = 1; idx < Extra; idx++) begin
          extra_valid_q[idx] <= extra_valid_q[idx-1];
          extra_tag_q[idx]   <= extra_tag_q[idx-1];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      extra_res_q[0] <= res_q;
      for (int unsigned idx = 1; idx < Extra; idx++) extra_res_q[idx] <= extra_res_q[idx-1];
    end

    assign valid_o = extra_valid_q[Extra-1];
    assign tag_o   = extra_tag_q[Extra-1];
    assign res_o   = extra_res_q[Extra-1];
  end else begin : g_direct
    assign valid_o = valid_q[CoreLat];
    assign tag_o   = tag_q[CoreLat];
    assign res_o   = res_q;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic [   ApproxW-1:0] approx_top;
  logic [SeedTotalW-41:0] seed_prod_top;

  assign approx_top    = approx >> 43;
  assign seed_prod_top = seed_prod_total[SeedTotalW-1:40];

  `HK_ASSERT(a_fixed_latency, valid_i |-> ##LATENCY valid_o)
  // the seed keeps |delta| below 2^-7, so the modular delta is exact
  `HK_ASSERT(
      a_delta_bounded,
      valid_q[StSeedProd] && !special_q[StSeedProd] |-> seed_prod_top inside {9'd127, 9'd128})
  `HK_ASSERT(a_candidate_normalized,
             valid_q[StScale] && !special_q[StScale] |-> approx_top == ApproxW'(1'b1))
  `HK_ASSERT(a_remainder_bounded,
             valid_q[StCheck] && !special_q[StCheck] |-> remainder[RemW-1] == remainder[RemW-2])

endmodule
