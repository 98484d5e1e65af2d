// Shared parameters, types and number-format helpers of Hakea-RSP.
package hk_pkg;

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
`ifdef HK_PROOF_SIZE
  localparam int unsigned HK_ROW_LEN = 8;
  localparam int unsigned HK_SUB_LEN = 4;
  localparam int unsigned HK_LANES = 2;
  localparam int unsigned HK_ANGLES = 8;
  localparam int unsigned HK_QUEUE_DEPTH = 4;
`else
  localparam int unsigned HK_ROW_LEN = 48;
`ifdef HK_LAYOUT_SUB_LEN
  // hk_cov and hk_chol_factor layouts only
  localparam int unsigned HK_SUB_LEN = `HK_LAYOUT_SUB_LEN;
`else
  localparam int unsigned HK_SUB_LEN = 16;
`endif
`ifdef HK_LAYOUT_LANES
  // single-unit layouts only
  localparam int unsigned HK_LANES = `HK_LAYOUT_LANES;
`else
  localparam int unsigned HK_LANES = 8;
`endif
`ifdef HK_LAYOUT_ANGLES
  // substitution layout only
  localparam int unsigned HK_ANGLES = `HK_LAYOUT_ANGLES;
`else
  localparam int unsigned HK_ANGLES = 128;
`endif
  localparam int unsigned HK_QUEUE_DEPTH = 32;
`endif
`ifdef HK_LAYOUT_CHANNELS
  // hk_iqc layout only
  localparam int unsigned HK_CHANNELS = `HK_LAYOUT_CHANNELS;
`else
  localparam int unsigned HK_CHANNELS = 16;
`endif
  localparam int unsigned HK_PEAKS = 4;
  localparam int unsigned HK_SNAPSHOTS = HK_ROW_LEN - HK_SUB_LEN + 1;

  // derived counts
  localparam int unsigned HK_ELEMS = HK_SUB_LEN * (HK_SUB_LEN + 1) / 2;
  localparam int unsigned HK_ELEMS_PER_LANE = (HK_ELEMS + HK_LANES - 1) / HK_LANES;
  localparam int unsigned HK_MIRROR_STEPS = (HK_ELEMS + HK_SUB_LEN / 2) / 2;
  localparam int unsigned HK_CHAINS = HK_ANGLES / HK_LANES;
  localparam int unsigned HK_SUB_STEPS = HK_SUB_LEN * (HK_SUB_LEN - 1) / 2 + 2 * HK_SUB_LEN;
  localparam int unsigned HK_STEER_WORDS = HK_ANGLES * HK_SUB_LEN;
  localparam int unsigned HK_STEER_DEPTH = HK_CHAINS * HK_SUB_LEN;
  localparam int unsigned HK_SUB_LOG2 = $clog2(HK_SUB_LEN);

  // ---------------------------------------------------------------------------
  // LANE TIMING AND ISSUE PERIODS
  // ---------------------------------------------------------------------------
  localparam int unsigned HK_LANE_STAGES = 6;
  // Shortest spacing of two dependent issues on one lane, counting the
  // operand store read ahead of issue and the write-back after the result.
  localparam int unsigned HK_LANE_LOOP = 9;
  localparam int unsigned HK_COV_PERIOD =
      (HK_ELEMS_PER_LANE > HK_LANE_LOOP) ? HK_ELEMS_PER_LANE : HK_LANE_LOOP;
  localparam int unsigned HK_SUB_PERIOD = (HK_CHAINS > HK_LANE_LOOP) ? HK_CHAINS : HK_LANE_LOOP;
  localparam int unsigned HK_SFU_LAT = 14;

  // ---------------------------------------------------------------------------
  // CYCLE BUDGET
  // ---------------------------------------------------------------------------
  // static phase lengths
  localparam int unsigned HK_FETCH_LEAD = 192;
  localparam int unsigned HK_CAL_CYCLES = HK_ROW_LEN * 3 / 4 + 10;  // last R beat to row ready
  localparam int unsigned HK_COV_ISSUE = HK_SNAPSHOTS * HK_COV_PERIOD;
  localparam int unsigned HK_COV_CYCLES = HK_COV_ISSUE + HK_LANE_STAGES + 2;
  localparam int unsigned HK_FB_CYCLES = 3 * HK_SUB_LEN + HK_SUB_LEN / 2 + HK_MIRROR_STEPS + 16;
  localparam int unsigned HK_CHOL_COL_CYCLES = 2 * HK_LANE_STAGES + HK_SFU_LAT + 5;
  localparam int unsigned HK_CHOL_CYCLES = (HK_SUB_LEN - 1) * HK_CHOL_COL_CYCLES + HK_SFU_LAT + 6;
  localparam int unsigned HK_SUB_ISSUE = HK_SUB_STEPS * HK_SUB_PERIOD;
  localparam int unsigned HK_SUB_CYCLES = HK_SUB_ISSUE + HK_LANE_STAGES + 2;
  localparam int unsigned HK_SPEC_CYCLES = HK_ANGLES / 2 + HK_SFU_LAT + 12;
  localparam int unsigned HK_WRITE_CYCLES = 8;
  // lane work per request
  localparam int unsigned HK_LANE_WORK = HK_COV_CYCLES + HK_FB_CYCLES + HK_CHOL_CYCLES +
      HK_SUB_ISSUE;
  localparam int unsigned HK_LATENCY_BOUND = HK_FETCH_LEAD + HK_CAL_CYCLES + HK_COV_CYCLES +
      HK_FB_CYCLES + HK_CHOL_CYCLES + HK_SUB_CYCLES + HK_SPEC_CYCLES + HK_WRITE_CYCLES;
  localparam int unsigned HK_LATENCY_TARGET = 4600;
  localparam int unsigned HK_PERIOD_TARGET = 4800;
  // countdown range
  localparam int unsigned HK_COUNT_MAX =
      (HK_LANE_WORK > HK_FETCH_LEAD) ? HK_LANE_WORK : HK_FETCH_LEAD;
  localparam int unsigned HK_COUNT_W = $clog2(HK_COUNT_MAX + 1);

  // ---------------------------------------------------------------------------
  // FIELD WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned HK_TAG_W = 16;
  localparam int unsigned HK_CELL_W = 16;
  localparam int unsigned HK_ADDR_W = 32;
  localparam int unsigned HK_APB_ADDR_W = 12;
  localparam int unsigned HK_AXI_DATA_W = 128;
  localparam int unsigned HK_AXI_STRB_W = HK_AXI_DATA_W / 8;
  localparam int unsigned HK_AXI_ID_W = 4;
  localparam logic [HK_AXI_ID_W-1:0] HK_AXI_ID = '0;
  localparam int unsigned HK_ELEMS_PER_BEAT = HK_AXI_DATA_W / 32;
  localparam int unsigned HK_ROW_BEATS = HK_ROW_LEN / HK_ELEMS_PER_BEAT;
  localparam int unsigned HK_BURST_BEATS = (HK_ROW_BEATS < 4) ? HK_ROW_BEATS : 4;
  localparam int unsigned HK_ROW_BURSTS = HK_ROW_BEATS / HK_BURST_BEATS;
  localparam int unsigned HK_BURST_BYTES = HK_BURST_BEATS * HK_AXI_STRB_W;
  localparam int unsigned HK_ROW_ALIGN = 64;  // bytes, at every size
  localparam int unsigned HK_MAX_READS = 4;  // read bursts outstanding
  localparam int unsigned HK_RESULT_SLOTS = 2;  // record credits
  localparam int unsigned HK_RECORD_BYTES = 32;
  localparam int unsigned HK_RECORD_BEATS = HK_RECORD_BYTES / HK_AXI_STRB_W;
  localparam int unsigned HK_QUEUE_W = $clog2(HK_QUEUE_DEPTH + 1);
  localparam int unsigned HK_DEST_W = 10;
  localparam int unsigned HK_SLOT_W = (HK_ELEMS_PER_LANE > 1) ? $clog2(HK_ELEMS_PER_LANE) : 1;
  localparam int unsigned HK_IDX_W = $clog2(HK_SUB_LEN);
  localparam int unsigned HK_ROW_IDX_W = $clog2(HK_ROW_LEN);
  localparam int unsigned HK_ANGLE_W = $clog2(HK_ANGLES);
  localparam int unsigned HK_CHAIN_W = (HK_CHAINS > 1) ? $clog2(HK_CHAINS) : 1;
  localparam int unsigned HK_STEER_AW = $clog2(HK_STEER_DEPTH);
  localparam int unsigned HK_TAB_ADDR_W = 12;
  localparam int unsigned HK_TAB_RD_LAT = 2;
  localparam int unsigned HK_EXP_W = 16;

  // corrector widths
  localparam int unsigned HK_SAMPLE_W = 16;
  localparam int unsigned HK_CHAN_W = 4;
  localparam int unsigned HK_WLOG_MIN = 14;
  localparam int unsigned HK_WLOG_MAX = 18;
  localparam int unsigned HK_WLOG_W = 5;
  localparam int unsigned HK_SUM_W = HK_SAMPLE_W + HK_WLOG_MAX;  // 34
  localparam int unsigned HK_SQ_W = 2 * HK_SAMPLE_W + HK_WLOG_MAX;  // 50
  localparam int unsigned HK_COEF_W = 18;
  localparam int unsigned HK_COEF_FRAC = 14;
  localparam int unsigned HK_IQC_LAT = 4;
  localparam int unsigned HK_AXIS_USER_W = 5;

  // ---------------------------------------------------------------------------
  // SIZE CHECKS
  // ---------------------------------------------------------------------------
  // A package cannot hold a generate check, so the rules that every unit
  // relies on are tested by a constant function. A broken rule stops the
  // elaboration of any design that imports the package.
  function automatic bit hk_sizes_ok();
    bit ok;
    ok = 1'b1;
    // power-of-two subarray
    if ((HK_SUB_LEN & (HK_SUB_LEN - 1)) != 0) begin
      $error("hk_pkg: HK_SUB_LEN %0d is not a power of two", HK_SUB_LEN);
      ok = 1'b0;
    end
    // fixed 12-bit table index
    if (HK_STEER_WORDS > 2 ** HK_TAB_ADDR_W) begin
      $error("hk_pkg: %0d steering words do not fit the %0d-bit table index", HK_STEER_WORDS,
             HK_TAB_ADDR_W);
      ok = 1'b0;
    end
    // at most 16 channels
    if (HK_CHANNELS > 2 ** HK_CHAN_W) begin
      $error("hk_pkg: %0d channels do not fit the %0d-bit channel number", HK_CHANNELS, HK_CHAN_W);
      ok = 1'b0;
    end
    return ok;
  endfunction

  localparam bit HK_SIZES_OK = hk_sizes_ok();

  // ---------------------------------------------------------------------------
  // NUMBER FORMATS
  // ---------------------------------------------------------------------------
  typedef logic [15:0] f16_t;
  typedef logic [31:0] f32_t;

  typedef struct packed {
    f16_t im;
    f16_t re;
  } cf16_t;

  typedef struct packed {
    f32_t im;
    f32_t re;
  } cf32_t;

  localparam f16_t HK_F16_QNAN = 16'h7e00;
  localparam f32_t HK_F32_QNAN = 32'h7fc0_0000;
  localparam f32_t HK_F32_NEG_ZERO = 32'h8000_0000;
  localparam f32_t HK_F32_FLOOR_MIN = 32'h3180_0000;  // 2^-28
  localparam f32_t HK_F32_TAN40 = 32'h3f56_cf3c;

  // ---------------------------------------------------------------------------
  // LANE OPERATION FORMAT
  // ---------------------------------------------------------------------------
  // lane opcodes
  typedef enum logic [2:0] {
    LOP_MAC    = 3'd0,  // e + x*y
    LOP_MACC   = 3'd1,  // e + x*conj(y)
    LOP_NMACC  = 3'd2,  // e - x*conj(y)
    LOP_SQMAG  = 3'd3,  // e + |x|^2
    LOP_SCALE  = 3'd4,  // e + x*y.re
    LOP_SCALE2 = 3'd5   // e + x*y.re + x*y.im, split real scale
  } lane_opc_e;

  typedef enum logic {
    OWN_COV  = 1'b0,
    OWN_CHOL = 1'b1
  } lane_owner_e;

  typedef struct packed {
    logic valid;
    lane_opc_e opc;
    lane_owner_e owner;
    logic [HK_DEST_W-1:0] dest;
    cf16_t x;
    cf16_t y;
    cf32_t e;
  } lane_op_t;

  typedef struct packed {
    logic invalid;  // inf*0 or opposite infinities in either real unit
    logic nan;  // NaN in either real unit
  } lane_status_t;

  typedef struct packed {
    logic valid;
    lane_owner_e owner;
    logic [HK_DEST_W-1:0] dest;
    cf32_t value;
    lane_status_t status;
  } lane_res_t;

  typedef struct packed {
    logic rd_en;
    logic [HK_SLOT_W-1:0] rd_slot;
    logic wr_en;
    logic [HK_SLOT_W-1:0] wr_slot;
    cf32_t wr_data;
  } store_req_t;

  // ---------------------------------------------------------------------------
  // SPECIAL-FUNCTION UNIT
  // ---------------------------------------------------------------------------
  typedef enum logic {
    SFU_RECIP = 1'b0,
    SFU_RSQRT = 1'b1
  } sfu_op_e;

  typedef struct packed {
    logic valid;
    sfu_op_e op;
    f32_t x;
  } sfu_req_t;

  // ---------------------------------------------------------------------------
  // REQUESTS AND RESULTS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0] reserved;
    logic lane_nan;  // NaN lane result
    logic reserved_6;  // reads as zero
    logic lane_invalid;  // invalid lane operation
    logic scale_invalid;  // largest loaded diagonal not positive and finite
    logic den_nan;  // NaN Capon denominator
    logic pivot_clamp;  // pivot clamped to floor
    logic read_error;  // row beat error response
    logic row_nonfinite;  // nonfinite calibrated row
  } req_flags_t;

  typedef struct packed {
    logic [HK_ADDR_W-1:0] row_addr;
    f16_t lambda;
    logic [HK_CELL_W-1:0] cell_idx;
    logic [HK_TAG_W-1:0] tag;
  } req_desc_t;

  typedef struct packed {
    f16_t lambda;
    logic [HK_CELL_W-1:0] cell_idx;
    logic [HK_TAG_W-1:0] tag;
    req_flags_t flags;
  } req_ctx_t;

  typedef struct packed {
    req_ctx_t req;
    logic signed [HK_EXP_W-1:0] scale_exp;
    f32_t floor;  // loading floor after scaling
  } chol_ctx_t;

  // two-beat result record
  typedef struct packed {
    f32_t [HK_PEAKS-1:0] power;
    logic [HK_PEAKS-1:0][15:0] angle;
    logic signed [HK_EXP_W-1:0] scale_exp;
    logic [7:0] count;
    logic [7:0] flags;
    logic [HK_CELL_W-1:0] cell_idx;
    logic [HK_TAG_W-1:0] tag;
  } result_t;

  localparam logic [15:0] HK_NO_ANGLE = 16'hffff;

  // ---------------------------------------------------------------------------
  // TABLE ACCESS
  // ---------------------------------------------------------------------------
  typedef enum logic {
    TAB_CAL   = 1'b0,
    TAB_STEER = 1'b1
  } tab_sel_e;

  typedef struct packed {
    logic valid;
    logic write;
    tab_sel_e sel;
    logic [HK_TAB_ADDR_W-1:0] addr;
    logic [31:0] wdata;
  } tab_req_t;

  // ---------------------------------------------------------------------------
  // CORRECTOR
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    REJ_NONE     = 3'd0,
    REJ_ZERO_VAR = 3'd1,  // a variance is zero
    REJ_GAIN     = 3'd2,  // gain outside 0.5 to 2
    REJ_DET      = 3'd3,  // D or rsqrt(D) not finite and positive
    REJ_PHASE    = 3'd4   // |c_iq| above tan 40 degrees
  } iqc_reject_e;

  typedef struct packed {
    logic signed [HK_COEF_W-1:0]   c_iq;
    logic signed [HK_COEF_W-1:0]   c_qq;
    logic signed [HK_SAMPLE_W-1:0] dc_i;
    logic signed [HK_SAMPLE_W-1:0] dc_q;
  } iqc_coef_t;

  typedef struct packed {
    logic signed [HK_SUM_W-1:0] s_i;
    logic signed [HK_SUM_W-1:0] s_q;
    logic signed [HK_SQ_W-1:0]  s_ii;
    logic signed [HK_SQ_W-1:0]  s_qq;
    logic signed [HK_SQ_W-1:0]  s_iq;
  } iqc_sums_t;

  typedef struct packed {
    logic [HK_CHAN_W-1:0] chan;
    iqc_reject_e reason;
    iqc_coef_t coef;
  } iqc_solution_t;

  typedef struct packed {
    logic correct_en;
    logic estimate_en;
    logic [HK_WLOG_W-1:0] wlog;
  } iqc_cfg_t;

  // corrector event pulses
  typedef struct packed {
    logic seq_error;
    logic solved;
    logic rejected;
    logic overrun;
    logic swapped;
    logic discard;
  } iqc_evt_t;

  localparam iqc_coef_t HK_COEF_IDENTITY = '{
      c_iq: '0,
      c_qq: HK_COEF_W'(1 << HK_COEF_FRAC),
      dc_i: '0,
      dc_q: '0
  };

  // ---------------------------------------------------------------------------
  // STATE MACHINES
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SNAP_IDLE,
    SNAP_FETCH,
    SNAP_DRAIN
  } snap_state_e;

  typedef enum logic [2:0] {
    COV_IDLE,
    COV_ACCUM,
    COV_DRAIN,
    COV_DIAG,
    COV_MIRROR,
    COV_HANDOVER
  } cov_state_e;

  typedef enum logic [1:0] {
    CHOL_IDLE,
    CHOL_FACTOR,
    CHOL_SUBST,
    CHOL_DRAIN
  } chol_state_e;

  typedef enum logic [1:0] {
    SPEC_IDLE,
    SPEC_COLLECT,
    SPEC_SEARCH,
    SPEC_POWER
  } spec_state_e;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_ADDR,
    WR_DATA,
    WR_RESP
  } wr_state_e;

  typedef enum logic [4:0] {
    SOLVE_IDLE,
    SOLVE_LOAD,
    SOLVE_VAR_I,
    SOLVE_VAR_Q,
    SOLVE_COV,
    SOLVE_CHECK,
    SOLVE_CONV_I,
    SOLVE_CONV_Q,
    SOLVE_CONV_C,
    SOLVE_PROD_VV,
    SOLVE_PROD_CC,
    SOLVE_ALIGN,
    SOLVE_DET,
    SOLVE_ROUND_D,
    SOLVE_RSQRT,
    SOLVE_WAIT_R,
    SOLVE_PROD_CIQ,
    SOLVE_ROUND_CIQ,
    SOLVE_PROD_CQQ,
    SOLVE_ROUND_CQQ,
    SOLVE_FIXED,
    SOLVE_SATURATE,
    SOLVE_EMIT,
    SOLVE_DONE
  } solve_state_e;

  typedef enum logic [1:0] {
    RND_IDLE,
    RND_NORMALIZE,
    RND_PACK
  } sfu_round_state_e;

  // ---------------------------------------------------------------------------
  // INDEX MAPS
  // ---------------------------------------------------------------------------
  // row-major upper-triangle index
  function automatic int unsigned hk_elem_index(input int unsigned m, input int unsigned n);
    return m * HK_SUB_LEN - (m * (m - 1)) / 2 + (n - m);
  endfunction

  // ---------------------------------------------------------------------------
  // FORMAT CONVERSION
  // ---------------------------------------------------------------------------
  // binary32 to binary16, RNE
  function automatic f16_t hk_f32_to_f16(input f32_t a);
    logic sign;
    logic [7:0] exp_in;
    logic [23:0] full;
    int signed unb;
    int unsigned shift;
    logic [9:0] kept;
    logic round_up;
    logic round_bit;
    logic sticky;
    logic [15:0] base;
    sign = a[31];
    exp_in = a[30:23];
    full = {1'b1, a[22:0]};
    unb = int'(exp_in) - 127;
    if (exp_in == 8'hff) begin
      return (a[22:0] != 0) ? HK_F16_QNAN : {sign, 5'h1f, 10'h0};
    end
    if (exp_in == 8'h00 || unb < -25) begin
      return {sign, 15'h0};
    end
    if (unb > 15) begin
      return {sign, 5'h1f, 10'h0};
    end
    if (unb >= -14) begin
      kept = a[22:13];
      round_bit = a[12];
      sticky = |a[11:0];
      base = {sign, 5'(unb + 15), kept};
    end else begin
      // subnormal result
      shift = unsigned'(-unb - 1);
      kept = 10'(full >> shift);
      round_bit = full[shift-1];
      sticky = |(full & ((24'h1 << (shift - 1)) - 24'h1));
      base = {sign, 5'h0, kept};
    end
    round_up = round_bit & (sticky | base[0]);
    return base + {15'h0, round_up};
  endfunction

  function automatic cf16_t hk_cf32_to_cf16(input cf32_t a);
    return '{im: hk_f32_to_f16(a.im), re: hk_f32_to_f16(a.re)};
  endfunction

  // exact binary16 to binary32
  function automatic f32_t hk_f16_to_f32(input f16_t a);
    logic [9:0] man;
    int unsigned lead;
    man = a[9:0];
    if (a[14:10] == 5'h1f) begin
      return (man != 0) ? HK_F32_QNAN : {a[15], 8'hff, 23'h0};
    end
    if (a[14:10] != 5'h00) begin
      return {a[15], 8'(int'(a[14:10]) + 112), man, 13'h0};
    end
    if (man == 0) begin
      return {a[15], 31'h0};
    end
    lead = 0;
    for (int unsigned bit_index = 0; bit_index < 10; bit_index++) begin
      if (man[bit_index]) begin
        lead = bit_index;
      end
    end
    // value = man * 2^-24 = 1.f * 2^(lead - 24)
    return {a[15], 8'(lead + 103), ({13'h0, man} << (23 - lead)) & 23'h7f_ffff};
  endfunction

  function automatic cf32_t hk_cf16_to_cf32(input cf16_t a);
    return '{im: hk_f16_to_f32(a.im), re: hk_f16_to_f32(a.re)};
  endfunction

  // Classification helpers look at some bits of their argument only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic hk_f32_is_nan(input f32_t a);
    return (a[30:23] == 8'hff) && (a[22:0] != 0);
  endfunction

  function automatic logic hk_f16_is_finite(input f16_t a);
    return a[14:10] != 5'h1f;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
