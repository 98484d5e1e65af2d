// Forward-backward averaging, diagonal loading and power-of-two scaling passes.
module hk_cov_fb
  import hk_pkg::*;
#(
    localparam int unsigned BANK_W = $clog2(HK_LANES)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,  // passes begin in the next cycle
    input f16_t lambda_i,
    // STORE, ONE PORT PER BANK
    output logic [HK_LANES-1:0][HK_SLOT_W-1:0] rd_slot_o,
    input cf32_t [HK_LANES-1:0] rd_data_i,  // slots addressed a cycle before
    output logic [HK_LANES-1:0] wr_en_o,
    output logic [HK_LANES-1:0][HK_SLOT_W-1:0] wr_slot_o,
    output cf32_t [HK_LANES-1:0] wr_data_o,
    // RESULTS
    output logic mirror_o,
    output logic done_o,
    output logic signed [HK_EXP_W-1:0] scale_exp_o,
    output f32_t floor_o,
    output logic scale_invalid_o
);

  `include "hk_assert.svh"

  // ---------------------------------------------------------------------------
  // SCHEDULE
  // ---------------------------------------------------------------------------
  // Cycle numbers count from the first cycle after start_i. Diagonal pair r
  // is read in cycle r, d(r) issues one cycle later. The trace chain waits for
  // each sum, the load product follows it, and the largest loaded diagonal is
  // searched one sum per cycle. Mirror steps then run one per cycle.
  localparam int unsigned M = HK_SUB_LEN;
  localparam int unsigned HALF = M / 2;
  localparam int unsigned STEPS = HK_MIRROR_STEPS;
  localparam int unsigned ADD_LAT = 3;
  localparam int unsigned MUL_LAT = 3;
  localparam int unsigned D_ISSUE = 1;
  localparam int unsigned D_READY = D_ISSUE + ADD_LAT;
  localparam int unsigned TRACE_START = D_READY + 1;
  localparam int unsigned TRACE_END = TRACE_START + ADD_LAT * M;
  localparam int unsigned LOAD_READY = TRACE_END + MUL_LAT;
  localparam int unsigned G_START = LOAD_READY + 1;
  localparam int unsigned G_FIRST = G_START + ADD_LAT;
  localparam int unsigned EXP_CYCLE = G_FIRST + HALF;
  localparam int unsigned MIRROR_READ = EXP_CYCLE;
  localparam int unsigned MIRROR_ISSUE = MIRROR_READ + 1;
  localparam int unsigned MIRROR_WRITE = MIRROR_ISSUE + ADD_LAT;
  localparam int unsigned FB_LEN = MIRROR_WRITE + STEPS;
  localparam int unsigned PRE_READ = HALF;

  localparam int unsigned CNT_W = $clog2(FB_LEN + 1);
  localparam int unsigned ELEM_W = $clog2(HK_ELEMS);
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned HALF_W = (HALF > 1) ? $clog2(HALF) : 1;
  localparam int unsigned PHASE_W = $clog2(ADD_LAT);

  if (FB_LEN != HK_FB_CYCLES) begin : g_length_check
    $error("hk_cov_fb: pass length %0d differs from HK_FB_CYCLES", FB_LEN);
  end
  if (HK_LANES < 2) begin : g_lanes_check
    $error("hk_cov_fb: %0d lanes given, the covariance banks need at least two", HK_LANES);
  end
  if (HK_LANES != 2 ** BANK_W || M % 4 != 0 || ELEM_W != HK_SLOT_W + BANK_W) begin : g_size_check
    $error("hk_cov_fb: element index must split into slot and bank, M a multiple of four");
  end

  // ---------------------------------------------------------------------------
  // MIRROR STEP TABLE
  // ---------------------------------------------------------------------------
  // Steps 0 to HALF-1 are the diagonal pairs (r,r) and (r',r'), so the first
  // pass reads the same addresses. Off-diagonal pairs follow in row-major order
  // of their lower element index.
  typedef logic [STEPS-1:0][ELEM_W-1:0] step_table_t;

  function automatic step_table_t mirror_table(input bit partner);
    step_table_t table_out;
    int unsigned step;
    int unsigned own;
    int unsigned other;
    table_out = '0;
    for (int unsigned r = 0; r < HALF; r++) begin
      table_out[r] = ELEM_W'(partner ? hk_elem_index(M - 1 - r, M - 1 - r) : hk_elem_index(r, r));
    end
    step = HALF;
    for (int unsigned m = 0; m < M; m++) begin
      for (int unsigned n = m + 1; n < M; n++) begin
        own   = hk_elem_index(m, n);
        other = hk_elem_index(M - 1 - n, M - 1 - m);
        if (own <= other && step < STEPS) begin
          table_out[step] = ELEM_W'(partner ? other : own);
          step++;
        end
      end
    end
    return table_out;
  endfunction

  function automatic int unsigned mirror_count();
    int unsigned count;
    count = HALF;
    for (int unsigned m = 0; m < M; m++) begin
      for (int unsigned n = m + 1; n < M; n++) begin
        if (hk_elem_index(m, n) <= hk_elem_index(M - 1 - n, M - 1 - m)) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  localparam step_table_t STEP_A = mirror_table(1'b0);
  localparam step_table_t STEP_B = mirror_table(1'b1);

  if (mirror_count() != STEPS) begin : g_table_check
    $error("hk_cov_fb: %0d mirror steps, expected %0d", mirror_count(), STEPS);
  end

  // A step whose two elements share a bank cannot use one port per bank. Its
  // second element is read early, while the ports idle before the mirror
  // steps, and written back in the next step's write cycle.
  function automatic int conflict_step();
    int found;
    found = -1;
    for (int unsigned i = 0; i < STEPS; i++) begin
      if (found < 0 && STEP_A[i] != STEP_B[i] &&
          STEP_A[i][BANK_W-1:0] == STEP_B[i][BANK_W-1:0]) begin
        found = int'(i);
      end
    end
    return found;
  endfunction

  function automatic int unsigned conflict_count();
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < STEPS; i++) begin
      if (STEP_A[i] != STEP_B[i] && STEP_A[i][BANK_W-1:0] == STEP_B[i][BANK_W-1:0]) begin
        count++;
      end
    end
    return count;
  endfunction

  localparam bit HAS_CONFLICT = (conflict_count() != 0);
  localparam int unsigned CONFLICT = HAS_CONFLICT ? conflict_step() : 0;
  localparam int unsigned FOLLOW = (CONFLICT + 1 < STEPS) ? CONFLICT + 1 : CONFLICT;
  localparam logic [ELEM_W-1:0] LATE_ELEM = STEP_B[CONFLICT];
  localparam logic [BANK_W-1:0] LATE_BANK = LATE_ELEM[BANK_W-1:0];
  localparam logic [HK_SLOT_W-1:0] LATE_SLOT = LATE_ELEM[ELEM_W-1:BANK_W];
  localparam int unsigned LATE_WRITE = MIRROR_WRITE + CONFLICT + 1;

  if (conflict_count() > 1 || (HAS_CONFLICT && (CONFLICT < HALF || FOLLOW == CONFLICT ||
      STEP_A[FOLLOW][BANK_W-1:0] == LATE_BANK || STEP_B[FOLLOW][BANK_W-1:0] == LATE_BANK)))
  begin : g_conflict_check
    $error("hk_cov_fb: bank conflicts of the mirror steps are not covered");
  end

  function automatic logic in_window(input logic [CNT_W-1:0] count, input int unsigned first,
                                     input int unsigned length);
    return (count >= CNT_W'(first)) && (count < CNT_W'(first + length));
  endfunction

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  logic               busy_q;
  logic [  CNT_W-1:0] cnt_q;
  logic               trace_busy_q;
  logic [PHASE_W-1:0] trace_phase_q;
  logic [   HALF_W:0] trace_step_q;
  logic               trace_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      cnt_q  <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      cnt_q  <= '0;
    end else if (busy_q) begin
      if (cnt_q == CNT_W'(FB_LEN)) begin
        busy_q <= 1'b0;
      end else begin
        cnt_q <= cnt_q + 1'b1;
      end
    end
  end

  assign trace_issue = trace_busy_q && (trace_phase_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trace_busy_q  <= 1'b0;
      trace_phase_q <= '0;
      trace_step_q  <= '0;
    end else if (busy_q && cnt_q == CNT_W'(TRACE_START - 1)) begin
      trace_busy_q  <= 1'b1;
      trace_phase_q <= '0;
      trace_step_q  <= '0;
    end else if (trace_busy_q) begin
      trace_phase_q <= (trace_phase_q == PHASE_W'(ADD_LAT - 1)) ? '0 : trace_phase_q + 1'b1;
      if (trace_issue) begin
        trace_step_q <= trace_step_q + 1'b1;
        if (trace_step_q == (HALF_W + 1)'(M - 1)) begin
          trace_busy_q <= 1'b0;
        end
      end
    end
  end

  // Port addresses and operand selects are decoded from the next cycle's
  // count and registered, so the adders see them straight from flops.
  logic                               look_busy;
  logic [   CNT_W-1:0]                look_cnt;
  logic                               look_read;
  logic                               look_diag_issue;
  logic                               look_mirror_issue;
  logic                               look_write;
  logic [  STEP_W-1:0]                look_read_step;
  logic [  STEP_W-1:0]                look_issue_step;
  logic [  STEP_W-1:0]                look_write_step;
  logic [  ELEM_W-1:0]                read_a;
  logic [  ELEM_W-1:0]                read_b;
  logic [  ELEM_W-1:0]                write_a;
  logic [  ELEM_W-1:0]                write_b;
  logic [HK_LANES-1:0][HK_SLOT_W-1:0] rd_slot_d;
  logic [HK_LANES-1:0]                wr_en_d;
  logic [HK_LANES-1:0][HK_SLOT_W-1:0] wr_slot_d;

  always_comb begin
    look_busy = start_i || (busy_q && cnt_q != CNT_W'(FB_LEN));
    look_cnt = start_i ? '0 : cnt_q + 1'b1;
    look_read = look_busy &&
        (in_window(look_cnt, 0, HALF) || in_window(look_cnt, MIRROR_READ, STEPS));
    look_diag_issue = look_busy && in_window(look_cnt, D_ISSUE, HALF);
    look_mirror_issue = look_busy && in_window(look_cnt, MIRROR_ISSUE, STEPS);
    look_write = look_busy && in_window(look_cnt, MIRROR_WRITE, STEPS);
    look_read_step = (look_cnt < CNT_W'(HALF)) ? STEP_W'(look_cnt) :
        STEP_W'(look_cnt - CNT_W'(MIRROR_READ));
    look_issue_step = look_diag_issue ? STEP_W'(look_cnt - CNT_W'(D_ISSUE)) :
        STEP_W'(look_cnt - CNT_W'(MIRROR_ISSUE));
    look_write_step = STEP_W'(look_cnt - CNT_W'(MIRROR_WRITE));
    if (!look_read) begin
      look_read_step = '0;
    end
    if (!(look_diag_issue || look_mirror_issue)) begin
      look_issue_step = '0;
    end
    if (!look_write) begin
      look_write_step = '0;
    end

    read_a  = STEP_A[look_read_step];
    read_b  = STEP_B[look_read_step];
    write_a = STEP_A[look_write_step];
    write_b = STEP_B[look_write_step];
    for (int unsigned lane = 0; lane < HK_LANES; lane++) begin
      rd_slot_d[lane] = '0;
      if (look_read) begin
        if (read_a[BANK_W-1:0] == BANK_W'(lane)) begin
          rd_slot_d[lane] = read_a[ELEM_W-1:BANK_W];
        end
        if (read_b[BANK_W-1:0] == BANK_W'(lane) && read_a[BANK_W-1:0] != read_b[BANK_W-1:0]) begin
          rd_slot_d[lane] = read_b[ELEM_W-1:BANK_W];
        end
      end else if (HAS_CONFLICT && look_busy && look_cnt == CNT_W'(PRE_READ)) begin
        if (LATE_BANK == BANK_W'(lane)) begin
          rd_slot_d[lane] = LATE_SLOT;
        end
      end

      wr_en_d[lane]   = 1'b0;
      wr_slot_d[lane] = '0;
      if (look_write && write_a[BANK_W-1:0] == BANK_W'(lane)) begin
        wr_en_d[lane]   = 1'b1;
        wr_slot_d[lane] = write_a[ELEM_W-1:BANK_W];
      end
      if (look_write && write_b[BANK_W-1:0] == BANK_W'(lane) &&
          write_a[BANK_W-1:0] != write_b[BANK_W-1:0]) begin
        wr_en_d[lane]   = 1'b1;
        wr_slot_d[lane] = write_b[ELEM_W-1:BANK_W];
      end
      if (HAS_CONFLICT && look_busy && look_cnt == CNT_W'(LATE_WRITE) &&
          LATE_BANK == BANK_W'(lane)) begin
        wr_en_d[lane]   = 1'b1;
        wr_slot_d[lane] = LATE_SLOT;
      end
    end
  end

  logic                               diag_issue_q;
  logic                               g_issue_q;
  logic                               mirror_diag_q;
  logic                               floor_issue_q;
  logic                               conflict_issue_q;
  logic [  BANK_W-1:0]                bank_a_q;
  logic [  BANK_W-1:0]                bank_b_q;
  logic [  HALF_W-1:0]                d_index_q;
  logic                               write_diag_q;
  logic                               late_write_q;
  logic [HK_LANES-1:0][HK_SLOT_W-1:0] rd_slot_q;
  logic [HK_LANES-1:0]                wr_en_q;
  logic [HK_LANES-1:0][HK_SLOT_W-1:0] wr_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diag_issue_q <= 1'b0;
      g_issue_q <= 1'b0;
      mirror_diag_q <= 1'b0;
      floor_issue_q <= 1'b0;
      conflict_issue_q <= 1'b0;
      bank_a_q <= '0;
      bank_b_q <= '0;
      d_index_q <= '0;
      write_diag_q <= 1'b0;
      late_write_q <= 1'b0;
      rd_slot_q <= '0;
      wr_en_q <= '0;
      wr_slot_q <= '0;
    end else begin
      diag_issue_q <= look_diag_issue;
      g_issue_q <= look_busy && in_window(look_cnt, G_START, HALF);
      mirror_diag_q <= look_mirror_issue && (look_issue_step < STEP_W'(HALF));
      floor_issue_q <= look_mirror_issue && (look_issue_step == '0);
      conflict_issue_q <= HAS_CONFLICT && look_mirror_issue &&
          (look_issue_step == STEP_W'(CONFLICT));
      bank_a_q <= STEP_A[look_issue_step][BANK_W-1:0];
      bank_b_q <= STEP_B[look_issue_step][BANK_W-1:0];
      // diagonal index select
      d_index_q <= look_mirror_issue ? HALF_W'(look_issue_step) :
          HALF_W'(look_cnt - CNT_W'(G_START));
      write_diag_q <= look_write && (look_write_step < STEP_W'(HALF));
      late_write_q <= HAS_CONFLICT && look_busy && (look_cnt == CNT_W'(LATE_WRITE));
      rd_slot_q <= rd_slot_d;
      wr_en_q <= wr_en_d;
      wr_slot_q <= wr_slot_d;
    end
  end

  logic              d_capture;
  logic              g_capture;
  logic [HALF_W-1:0] d_index;
  logic [HALF_W-1:0] trace_index;

  always_comb begin
    d_capture = busy_q && in_window(cnt_q, D_READY, HALF);
    g_capture = busy_q && in_window(cnt_q, G_FIRST, HALF);
    d_index   = HALF_W'(cnt_q - CNT_W'(D_READY));
    // trace step j adds d(j), and d(j) equals d(M-1-j)
    if (trace_step_q < (HALF_W + 1)'(HALF)) begin
      trace_index = HALF_W'(trace_step_q);
    end else begin
      trace_index = HALF_W'((HALF_W + 1)'(M - 1) - trace_step_q);
    end
  end

  // ---------------------------------------------------------------------------
  // STORE PORTS
  // ---------------------------------------------------------------------------
  cf32_t operand_a;
  cf32_t operand_b;
  cf32_t late_read_q;
  cf32_t late_value_q;
  cf32_t value;

  always_comb begin
    for (int unsigned lane = 0; lane < HK_LANES; lane++) begin
      rd_slot_o[lane] = rd_slot_q[lane];
      wr_en_o[lane]   = wr_en_q[lane];
      wr_slot_o[lane] = wr_slot_q[lane];
      wr_data_o[lane] = (late_write_q && LATE_BANK == BANK_W'(lane)) ? late_value_q : value;
    end
    operand_a = rd_data_i[bank_a_q];
    operand_b = conflict_issue_q ? late_read_q : rd_data_i[bank_b_q];
  end

  always_ff @(posedge clk_i) begin
    if (busy_q && cnt_q == CNT_W'(PRE_READ + 1)) begin
      late_read_q <= rd_data_i[LATE_BANK];
    end
    if (busy_q && cnt_q == CNT_W'(MIRROR_WRITE + CONFLICT)) begin
      late_value_q <= value;
    end
  end

  // ---------------------------------------------------------------------------
  // ARITHMETIC UNITS
  // ---------------------------------------------------------------------------
  typedef logic signed [HK_EXP_W-1:0] exp_t;

  localparam exp_t SCALE_HALF = -1;

  f32_t                       d_q            [HALF];
  f32_t                       load_q;
  f32_t                       add0_a;
  f32_t                       add0_b;
  logic signed [HK_EXP_W-1:0] add0_scale;
  f32_t                       add0_sum;
  f32_t                       add1_a;
  f32_t                       add1_b;
  logic signed [HK_EXP_W-1:0] add1_scale;
  f32_t                       add1_sum;
  f32_t                       product;
  logic signed [HK_EXP_W-1:0] neg_exp_q;
  logic signed [HK_EXP_W-1:0] neg_exp_half_q;

  // adder 0 operands
  always_comb begin
    add0_a = operand_a.re;
    add0_b = operand_b.re;
    add0_scale = diag_issue_q ? SCALE_HALF : neg_exp_half_q;
    if (g_issue_q) begin
      add0_a = d_q[d_index_q];
      add0_b = load_q;
      add0_scale = '0;
    end else if (mirror_diag_q) begin
      add0_a = d_q[d_index_q];
      add0_b = load_q;
      add0_scale = neg_exp_q;
    end
  end

  // adder 1 operands
  always_comb begin
    add1_a = operand_a.im;
    add1_b = operand_b.im;
    add1_scale = neg_exp_half_q;
    if (trace_issue) begin
      add1_a = (trace_step_q == '0) ? 32'h0 : add1_sum;
      add1_b = d_q[trace_index];
      add1_scale = '0;
    end else if (floor_issue_q) begin
      add1_a = load_q;
      add1_b = 32'h0;
      add1_scale = neg_exp_q;
    end
  end

  hk_cov_fadd u_add0 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (add0_a),
      .b_i    (add0_b),
      .scale_i(add0_scale),
      .sum_o  (add0_sum)
  );

  hk_cov_fadd u_add1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (add1_a),
      .b_i    (add1_b),
      .scale_i(add1_scale),
      .sum_o  (add1_sum)
  );

  hk_cov_fmul u_load (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .factor_i (lambda_i),
      .value_i  (add1_sum),
      .product_o(product)
  );

  always_ff @(posedge clk_i) begin
    if (d_capture) begin
      d_q[d_index] <= add0_sum;
    end
    if (busy_q && cnt_q == CNT_W'(LOAD_READY)) begin
      load_q <= product;
    end
  end

  // ---------------------------------------------------------------------------
  // LARGEST LOADED DIAGONAL AND EXPONENT
  // ---------------------------------------------------------------------------
  // largest positive loaded diagonal
  localparam logic [30:0] F32_INF_MAG = 31'h7f80_0000;
  localparam logic signed [HK_EXP_W-1:0] EXP_BIAS = 127;
  localparam logic signed [HK_EXP_W-1:0] SUBNORMAL_BIAS = 149;

  logic        [        30:0] g_max_q;
  logic                       g_nan_q;
  logic                       g_valid;
  logic signed [HK_EXP_W-1:0] g_exp;
  logic signed [HK_EXP_W-1:0] scale_exp_q;
  logic                       scale_invalid_q;
  f32_t                       floor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_max_q <= '0;
      g_nan_q <= 1'b0;
    end else if (start_i) begin
      g_max_q <= '0;
      g_nan_q <= 1'b0;
    end else if (g_capture) begin
      if (hk_f32_is_nan(add0_sum)) begin
        g_nan_q <= 1'b1;
      end else if (!add0_sum[31] && add0_sum[30:0] > g_max_q) begin
        g_max_q <= add0_sum[30:0];
      end
    end
  end

  always_comb begin
    g_valid = !g_nan_q && (g_max_q != '0) && (g_max_q < F32_INF_MAG);
    g_exp   = '0;
    if (g_max_q[30:23] != 8'h00) begin
      g_exp = exp_t'(g_max_q[30:23]) - EXP_BIAS;
    end else begin
      for (int unsigned bit_index = 0; bit_index < 23; bit_index++) begin
        if (g_max_q[bit_index]) begin
          g_exp = exp_t'(bit_index) - SUBNORMAL_BIAS;
        end
      end
    end
    if (!g_valid) begin
      g_exp = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_exp_q <= '0;
      neg_exp_q <= '0;
      neg_exp_half_q <= '0;
      scale_invalid_q <= 1'b0;
      floor_q <= HK_F32_FLOOR_MIN;
    end else begin
      if (busy_q && cnt_q == CNT_W'(EXP_CYCLE)) begin
        scale_exp_q <= g_exp;
        neg_exp_q <= -g_exp;
        neg_exp_half_q <= -g_exp - exp_t'(1);
        scale_invalid_q <= !g_valid;
      end
      // step 0 is diagonal, so adder 1 is free for Ld * 2^-e in that slot
      if (busy_q && cnt_q == CNT_W'(MIRROR_WRITE)) begin
        if (!add1_sum[31] && add1_sum[30:0] >= HK_F32_FLOOR_MIN[30:0] &&
            add1_sum[30:0] < F32_INF_MAG) begin
          floor_q <= add1_sum;
        end else begin
          floor_q <= HK_F32_FLOOR_MIN;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  always_comb begin
    value.re = add0_sum;
    value.im = write_diag_q ? 32'h0 : add1_sum;
    mirror_o = busy_q && (cnt_q >= CNT_W'(MIRROR_READ));
    done_o = busy_q && (cnt_q == CNT_W'(FB_LEN));
    scale_exp_o = scale_exp_q;
    floor_o = floor_q;
    scale_invalid_o = scale_invalid_q;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(StartWhenIdle, start_i |-> !busy_q)
  `HK_ASSERT(DoneAfterLength, start_i |-> ##(FB_LEN+1) done_o)
  `HK_ASSERT(TraceEndsInTime, busy_q && cnt_q == CNT_W'(TRACE_END) |-> !trace_busy_q)
  `HK_ASSERT(TraceStartsInTime,
             busy_q && cnt_q == CNT_W'(TRACE_START) |-> trace_issue && trace_step_q == '0)
  `HK_ASSERT(ExponentInRange, scale_exp_q >= -SUBNORMAL_BIAS && scale_exp_q <= EXP_BIAS)
  `HK_ASSERT(FloorAtLeastLimit,
             !floor_q[31] && floor_q[30:0] >= HK_F32_FLOOR_MIN[30:0] && floor_q[30:23] != 8'hff)

endmodule
