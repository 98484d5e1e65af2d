// Cholesky and substitution testbench with store, steering and rsqrt models.
module tb_chol;
  import hk_pkg::*;

  localparam int unsigned M = HK_SUB_LEN;
  localparam int unsigned L = HK_LANES;
  localparam int unsigned A = HK_ANGLES;
  localparam int unsigned C = HK_CHAINS;
  localparam int unsigned E = HK_ELEMS;
  localparam int unsigned P = HK_SUB_PERIOD;
  localparam int unsigned SLOTS = HK_ELEMS_PER_LANE;
  localparam int unsigned UPPER = M * (M - 1) / 2;
  localparam int unsigned FACTOR_AW = (UPPER > 1) ? $clog2(UPPER) : 1;
  localparam int unsigned COL = HK_CHOL_COL_CYCLES;
  localparam int unsigned HANDOVER = HK_COV_CYCLES + HK_FB_CYCLES;
  localparam int unsigned RELEASE_AT = HK_CHOL_CYCLES + HK_SUB_ISSUE;
  localparam int unsigned DEN_LAST_AT = HK_CHOL_CYCLES + HK_SUB_CYCLES;
  localparam int unsigned SFU_ISSUE_AT = 3;  // pivot rsqrt issue within a column
  localparam int unsigned MAX_REPORTS = 30;
  localparam int unsigned RESET_CYCLES = 3;
`ifdef HK_PROOF_SIZE
  localparam string VECTOR_FILE = "chol_proof.txt";
`else
  localparam string VECTOR_FILE = "chol_prod.txt";
`endif
`ifdef TB_CHOL_SUBST_ONLY
  localparam bit SUBST_ONLY = 1'b1;
`else
  localparam bit SUBST_ONLY = 1'b0;
`endif

  typedef enum int unsigned {
    STEP_NMACC,
    STEP_SCALE2,
    STEP_SQMAG
  } step_e;

  // ---------------------------------------------------------------------------
  // DUT AND LANES
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic lane_start;
  logic [HK_COUNT_W-1:0] lane_left;
  logic chol_start;
  chol_ctx_t chol_ctx;
  store_req_t [L-1:0] store_req;
  cf32_t [L-1:0] store_rdata;
  lane_op_t [L-1:0] chol_op;
  lane_res_t [L-1:0] lane_res;
  logic lanes_release;
  sfu_req_t sfu_req;
  logic sfu_res_valid;
  f32_t sfu_res;
  logic steer_rd_en;
  logic steer_rd_sel;
  logic [HK_STEER_AW-1:0] steer_rd_addr;
  cf16_t [L-1:0] steer_rdata;
  logic den_valid;
  f32_t [L-1:0] den;
  logic [HK_CHAIN_W-1:0] den_chain;
  logic den_last;
  chol_ctx_t den_ctx;

`ifdef TB_CHOL_SUBST_ONLY
  // The factor part needs eight lanes at a 16-element subarray, so this
  // build runs hk_chol_subst alone. The bench holds the factor store and the
  // pivot pairs with the model's values, and starts the substitution in the
  // cycle in which hk_chol would.
  logic                        subst_start;
  int unsigned                 subst_wait;
  logic                        factor_re;
  logic        [FACTOR_AW-1:0] factor_raddr;
  cf16_t                       factor_rdata;
  cf16_t       [        M-1:0] pivot;

  hk_chol_subst dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (subst_start),
      .release_o      (lanes_release),
      .pivot_i        (pivot),
      .factor_re_o    (factor_re),
      .factor_raddr_o (factor_raddr),
      .factor_rdata_i (factor_rdata),
      .steer_rd_en_o  (steer_rd_en),
      .steer_rd_sel_o (steer_rd_sel),
      .steer_rd_addr_o(steer_rd_addr),
      .steer_rdata_i  (steer_rdata),
      .lane_op_o      (chol_op),
      .lane_res_i     (lane_res),
      .den_valid_o    (den_valid),
      .den_o          (den),
      .den_chain_o    (den_chain),
      .den_last_o     (den_last)
  );

  assign lane_left = '0;
  assign store_req = '0;
  assign sfu_req   = '0;
  assign den_ctx   = '0;
`else
  hk_chol dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .lane_start_i   (lane_start),
      .lane_left_o    (lane_left),
      .chol_start_i   (chol_start),
      .chol_ctx_i     (chol_ctx),
      .store_o        (store_req),
      .store_rdata_i  (store_rdata),
      .lane_op_o      (chol_op),
      .lane_res_i     (lane_res),
      .lanes_release_o(lanes_release),
      .sfu_req_o      (sfu_req),
      .sfu_res_valid_i(sfu_res_valid),
      .sfu_res_i      (sfu_res),
      .steer_rd_en_o  (steer_rd_en),
      .steer_rd_sel_o (steer_rd_sel),
      .steer_rd_addr_o(steer_rd_addr),
      .steer_rdata_i  (steer_rdata),
      .den_valid_o    (den_valid),
      .den_o          (den),
      .den_chain_o    (den_chain),
      .den_last_o     (den_last),
      .den_ctx_o      (den_ctx)
  );
`endif

  hk_cfma u_lanes (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .cov_op_i ('0),
      .chol_op_i(chol_op),
      .res_o    (lane_res)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // CASE DATA
  // ---------------------------------------------------------------------------
  int file_handle;
  int unsigned case_count;
  string case_name;
  f32_t case_floor;
  logic [15:0] case_scale_exp;
  logic [7:0] case_flags_in;
  logic [15:0] case_tag;
  logic [15:0] case_cell;
  f16_t case_lambda;
  cf32_t store_init[E];
  cf16_t steer_table[A][M];
  f32_t exp_pivot[M];
  f32_t exp_root[M];
  cf16_t exp_pair[M];
  cf16_t exp_upper[UPPER];
  cf32_t exp_writes[E][M];
  cf16_t exp_z[A][M];
  f32_t exp_den[A];
  logic [7:0] exp_flags;

  int unsigned elem_row[E];
  int unsigned column_base[M];
  step_e step_kind[HK_SUB_STEPS];
  int unsigned step_row[HK_SUB_STEPS];
  int unsigned step_term[HK_SUB_STEPS];

  // one hex word, skipping comment lines and keeping a case name
  function automatic logic [63:0] next_word();
    string token;
    string rest;
    logic [63:0] value;
    int unsigned index;
    forever begin
      if ($fscanf(file_handle, "%s", token) != 1) begin
        $display("TEST FAILED");
        $fatal(1, "vector file ended early");
      end
      if (token == "#") begin
        void'($fgets(rest, file_handle));
        if ($sscanf(rest, " case %d %s", index, case_name) != 2) case_name = "unnamed";
        continue;
      end
      if ($sscanf(token, "%h", value) != 1) begin
        $display("TEST FAILED");
        $fatal(1, "unparsed vector token %s", token);
      end
      return value;
    end
  endfunction

  task automatic load_case(input int unsigned index);
    if (next_word() != 64'hc0de || next_word() != 64'(index)) begin
      $display("TEST FAILED");
      $fatal(1, "vector file out of step at case %0d", index);
    end
    case_floor = f32_t'(next_word());
    case_scale_exp = 16'(next_word());
    case_flags_in = 8'(next_word());
    case_tag = 16'(next_word());
    case_cell = 16'(next_word());
    case_lambda = f16_t'(next_word());
    for (int unsigned k = 0; k < E; k++) store_init[k] = cf32_t'(next_word());
    for (int unsigned a = 0; a < A; a++) begin
      for (int unsigned i = 0; i < M; i++) steer_table[a][i] = cf16_t'(next_word());
    end
    for (int unsigned j = 0; j < M; j++) exp_pivot[j] = f32_t'(next_word());
    for (int unsigned j = 0; j < M; j++) exp_root[j] = f32_t'(next_word());
    for (int unsigned j = 0; j < M; j++) exp_pair[j] = cf16_t'(next_word());
    for (int unsigned u = 0; u < UPPER; u++) exp_upper[u] = cf16_t'(next_word());
    for (int unsigned k = 0; k < E; k++) begin
      for (int unsigned w = 0; w < elem_row[k]; w++) exp_writes[k][w] = cf32_t'(next_word());
    end
    for (int unsigned a = 0; a < A; a++) begin
      for (int unsigned i = 0; i < M; i++) exp_z[a][i] = cf16_t'(next_word());
    end
    for (int unsigned a = 0; a < A; a++) exp_den[a] = f32_t'(next_word());
    exp_flags = 8'(next_word());
  endtask

  initial begin
    int unsigned step;
    for (int unsigned m = 0; m < M; m++) begin
      for (int unsigned n = m; n < M; n++) elem_row[hk_elem_index(m, n)] = m;
      column_base[m] = m * (m - 1) / 2;
    end
    step = 0;
    for (int unsigned i = 0; i < M; i++) begin
      for (int unsigned k = 0; k < i; k++) begin
        step_kind[step] = STEP_NMACC;
        step_row[step]  = i;
        step_term[step] = k;
        step++;
      end
      step_kind[step] = STEP_SCALE2;
      step_row[step]  = i;
      step_term[step] = 0;
      step++;
      step_kind[step] = STEP_SQMAG;
      step_row[step]  = i;
      step_term[step] = 0;
      step++;
    end
  end

  // ---------------------------------------------------------------------------
  // CHECK BOOKKEEPING
  // ---------------------------------------------------------------------------
  longint unsigned cycle;
  longint unsigned checks;
  int unsigned errors;

  function automatic void fail(input string text);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR cycle %0d case %s: %s", cycle, case_name, text);
    end
  endfunction

  function automatic void check(input logic ok, input string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  // ---------------------------------------------------------------------------
  // RSQRT STAND-IN
  // ---------------------------------------------------------------------------
  // A double estimate is corrected by exact comparisons of the neighbouring
  // midpoints, so the result is the correctly rounded binary32 value.
  function automatic logic midpoint_above(input logic [31:0] y, input longint unsigned mx,
                                          input int ex, input logic upper);
    logic [127:0] product;
    longint unsigned my;
    longint unsigned odd;
    int shift;
    int ey;
    my = {40'h0, 1'b1, y[22:0]};
    ey = int'(y[30:23]) - 150;
    if (upper) begin
      odd   = 2 * my + 1;
      shift = 2 * ey - 2 + ex;
    end else if (y[22:0] == 0) begin
      odd   = 4 * my - 1;
      shift = 2 * ey - 4 + ex;
    end else begin
      odd   = 2 * my - 1;
      shift = 2 * ey - 2 + ex;
    end
    // midpoint^2 * x > 1 means 1/sqrt(x) lies below the midpoint
    product = 128'(odd) * 128'(odd) * 128'(mx);
    if (-shift < 0) return 1'b1;
    if (-shift > 120) return 1'b0;
    return product > (128'(1) << (-shift));
  endfunction

  function automatic f32_t rsqrt_exact(input f32_t x);
    longint unsigned mx;
    int ex;
    real value;
    logic [63:0] bits;
    logic [31:0] y;
    if (x[30:23] == 8'hff && x[22:0] != 0) return HK_F32_QNAN;
    if (x[30:0] == 0) return x[31] ? 32'hff80_0000 : 32'h7f80_0000;
    if (x[31]) return HK_F32_QNAN;
    if (x[30:23] == 8'hff) return 32'h0;
    if (x[30:23] == 0) begin
      mx = {41'h0, x[22:0]};
      ex = -149;
    end else begin
      mx = {40'h0, 1'b1, x[22:0]};
      ex = int'(x[30:23]) - 150;
    end
    value = 1.0 / $sqrt(real'(mx) * (2.0 ** ex));
    bits = $realtobits(value);
    y = {1'b0, 8'(int'(bits[62:52]) - 1023 + 127), bits[51:29]};
    repeat (4) begin
      if (!midpoint_above(y, mx, ex, 1'b1)) y = y + 1;
      else if (midpoint_above(y, mx, ex, 1'b0)) y = y - 1;
    end
    return y;
  endfunction

`ifdef TB_CHOL_SFU_MODEL
  logic [HK_SFU_LAT-1:0] sfu_valid_pipe;
  f32_t sfu_value_pipe[HK_SFU_LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfu_valid_pipe <= '0;
    end else begin
      sfu_valid_pipe <= {sfu_valid_pipe[HK_SFU_LAT-2:0], sfu_req.valid};
      sfu_value_pipe[0] <= rsqrt_exact(sfu_req.x);
      for (int unsigned stage = 1; stage < HK_SFU_LAT; stage++) begin
        sfu_value_pipe[stage] <= sfu_value_pipe[stage-1];
      end
    end
  end

  assign sfu_res_valid = sfu_valid_pipe[HK_SFU_LAT-1];
  assign sfu_res = sfu_res_valid ? sfu_value_pipe[HK_SFU_LAT-1] : 32'hdead_beef;
`elsif TB_CHOL_SUBST_ONLY
  assign sfu_res_valid = 1'b0;
  assign sfu_res = '0;
`else
  hk_sfu u_sfu (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .chol_req_i      (sfu_req),
      .spec_req_i      ('0),
      .chol_res_valid_o(sfu_res_valid),
      .spec_res_valid_o(),
      .res_o           (sfu_res),
      .solve_start_i   (1'b0),
      .solve_wlog_i    ('0),
      .solve_chan_o    (),
      .solve_sums_i    ('0),
      .solve_valid_o   (),
      .solve_o         (),
      .solve_done_o    (),
      .solve_busy_o    ()
  );
`endif

  // ---------------------------------------------------------------------------
  // STORE AND STEERING MODELS
  // ---------------------------------------------------------------------------
  cf32_t store_mem[L][SLOTS];
  int unsigned write_count[E];

  always @(posedge clk) begin
    for (int unsigned lane = 0; lane < L; lane++) begin
      if (store_req[lane].rd_en) store_rdata[lane] <= store_mem[lane][store_req[lane].rd_slot];
      else store_rdata[lane] <= {2{32'hbad0_0000}};
      if (rst_n && store_req[lane].wr_en) begin
        store_mem[lane][store_req[lane].wr_slot] <= store_req[lane].wr_data;
      end
    end
    if (steer_rd_en) begin
      for (int unsigned lane = 0; lane < L; lane++) begin
        steer_rdata[lane] <= steer_table[lane*C+steer_rd_addr/M][steer_rd_addr%M];
      end
    end else begin
      steer_rdata <= '1;
    end
  end

`ifdef TB_CHOL_SUBST_ONLY
  // substitution start, the factor store and the pivot pairs of hk_chol
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) subst_wait <= 0;
    else if (chol_start) subst_wait <= HK_CHOL_CYCLES - 3;
    else if (subst_wait != 0) subst_wait <= subst_wait - 1;
  end

  assign subst_start = subst_wait == 1;

  // one cycle of read latency, and the word holds between reads
  always @(posedge clk) begin
    if (factor_re) factor_rdata <= exp_upper[factor_raddr];
  end

  always_comb begin
    for (int unsigned j = 0; j < M; j++) pivot[j] = exp_pair[j];
  end

`endif
  // ---------------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------------
  logic active;  // a case is between its chol_start and its last denominator
  longint unsigned start_cycle;
  int unsigned sfu_requests;
  int unsigned rsqrt_back;
  int unsigned scale_ops[M];
  int unsigned update_ops;
  int unsigned subst_ops;
  int unsigned dens_seen;
  int unsigned releases;
  logic case_done;
  int unsigned completed;
  logic [HK_COUNT_W-1:0] left_model;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      left_model <= '0;
    end else begin
      // countdown
      if (!SUBST_ONLY) begin
        check(lane_left == left_model, $sformatf("lane_left %0d expected %0d", lane_left, left_model
              ));
      end
      if (lane_start) left_model <= HK_COUNT_W'(HK_LANE_WORK);
      else if (left_model != 0) left_model <= left_model - 1'b1;
    end
  end

  always @(posedge clk) begin
    longint unsigned tau;
    tau = cycle - start_cycle;
    if (rst_n && active) begin
      // pivots and reciprocal roots
      if (sfu_req.valid) begin
        check(sfu_requests < M, "extra rsqrt request");
        if (sfu_requests < M) begin
          check(sfu_req.op == SFU_RSQRT, "request is not RSQRT");
          check(sfu_req.x == exp_pivot[sfu_requests], $sformatf(
                "pivot %0d is %08h expected %08h", sfu_requests, sfu_req.x, exp_pivot[sfu_requests]
                ));
          check(tau == longint'(sfu_requests * COL + SFU_ISSUE_AT), $sformatf(
                "pivot %0d requested at %0d", sfu_requests, tau));
          check(rsqrt_exact(sfu_req.x) == exp_root[sfu_requests], $sformatf(
                "rsqrt stand-in %08h expected %08h", rsqrt_exact(sfu_req.x), exp_root[sfu_requests]
                ));
        end
        sfu_requests++;
      end
      if (sfu_res_valid) begin
        check(rsqrt_back < M && sfu_res == exp_root[rsqrt_back], $sformatf(
              "rsqrt result %0d is %08h", rsqrt_back, sfu_res));
        rsqrt_back++;
      end

      // lane operations
      for (int unsigned lane = 0; lane < L; lane++) begin
        lane_op_t op;
        op = chol_op[lane];
        if (tau < longint'(HK_CHOL_CYCLES)) begin
          if (op.valid) begin
            check(!SUBST_ONLY, "substitution issue in the Cholesky phase");
            check(tau >= 1, "lane operation in the start cycle");
            check(op.owner == OWN_CHOL, "lane operation without the Cholesky owner");
            if (op.opc == LOP_SCALE2) begin
              check(rsqrt_back >= 1 && rsqrt_back <= M, "scale before its rsqrt");
              if (rsqrt_back >= 1 && rsqrt_back <= M) begin
                check(op.y == exp_pair[rsqrt_back-1], $sformatf(
                      "scale of column %0d uses pair %08h expected %08h",
                      rsqrt_back - 1,
                      op.y,
                      exp_pair[rsqrt_back-1]
                      ));
                scale_ops[rsqrt_back-1]++;
              end
              check(op.e == {2{HK_F32_NEG_ZERO}}, "scale addend is not -0");
            end else begin
              check(op.opc == LOP_NMACC, "factor operation is neither scale nor update");
              update_ops++;
            end
          end
        end else if (tau < longint'(RELEASE_AT)) begin
          int unsigned offset;
          int unsigned step;
          int unsigned chain;
          int unsigned angle;
          offset = int'(tau) - HK_CHOL_CYCLES;
          step   = offset / P;
          chain  = offset % P;
          angle  = lane * C + chain;
          if (chain >= C) begin
            check(!op.valid, "substitution issue in an idle slot");
          end else begin
            check(op.valid && op.owner == OWN_CHOL, $sformatf(
                  "no substitution issue for step %0d chain %0d", step, chain));
            if (op.valid) begin
              subst_ops++;
              unique case (step_kind[step])
                STEP_NMACC: begin
                  check(op.opc == LOP_NMACC, "substitution step is not NMACC");
                  check(op.x == exp_z[angle][step_term[step]], $sformatf(
                        "angle %0d z[%0d] is %08h expected %08h",
                        angle,
                        step_term[step],
                        op.x,
                        exp_z[angle][step_term[step]]
                        ));
                  check(op.y == exp_upper[column_base[step_row[step]]+step_term[step]], $sformatf(
                        "U(%0d,%0d) is %08h expected %08h",
                        step_term[step],
                        step_row[step],
                        op.y,
                        exp_upper[column_base[step_row[step]]+step_term[step]]
                        ));
                end
                STEP_SCALE2: begin
                  check(op.opc == LOP_SCALE2, "substitution step is not SCALE2");
                  check(op.y == exp_pair[step_row[step]], "substitution pivot pair");
                  check(op.e == {2{HK_F32_NEG_ZERO}}, "substitution scale addend is not -0");
                end
                default: begin
                  check(op.opc == LOP_SQMAG, "substitution step is not SQMAG");
                  check(op.x == exp_z[angle][step_row[step]], $sformatf(
                        "angle %0d z[%0d] is %08h expected %08h",
                        angle,
                        step_row[step],
                        op.x,
                        exp_z[angle][step_row[step]]
                        ));
                  if (step_row[step] == 0) check(op.e == '0, "first magnitude addend");
                end
              endcase
            end
          end
        end else begin
          check(!op.valid, "lane operation after the release");
        end
      end

      // store traffic
      for (int unsigned lane = 0; lane < L; lane++) begin
        int unsigned k;
        if (store_req[lane].rd_en) begin
          k = int'(store_req[lane].rd_slot) * L + lane;
          check(k < E && tau < longint'(HK_CHOL_CYCLES), $sformatf(
                "store read of element %0d at %0d", k, tau));
        end
        if (store_req[lane].wr_en) begin
          k = int'(store_req[lane].wr_slot) * L + lane;
          check(k < E, $sformatf("store write of element %0d", k));
          if (k < E) begin
            check(write_count[k] < elem_row[k], $sformatf("extra write of element %0d", k));
            if (write_count[k] < elem_row[k]) begin
              check(store_req[lane].wr_data == exp_writes[k][write_count[k]], $sformatf(
                    "update %0d of element %0d is %016h expected %016h",
                    write_count[k],
                    k,
                    store_req[lane].wr_data,
                    exp_writes[k][write_count[k]]
                    ));
            end
            write_count[k]++;
          end
        end
      end

      if (steer_rd_en) begin
        check(tau >= longint'(HK_CHOL_CYCLES - 2) && tau < longint'(RELEASE_AT),
              "steering read outside the substitution");
      end
      check(steer_rd_sel == steer_rd_en, $sformatf(
            "steering select %b with read enable %b", steer_rd_sel, steer_rd_en));

      // release
      if (lanes_release) begin
        releases++;
        check(tau == longint'(RELEASE_AT), $sformatf("release at %0d", tau));
        check(left_model == 1, "release with lane work left");
      end

      // denominators
      if (den_valid) begin
        int unsigned chain;
        chain = int'(tau) - (DEN_LAST_AT - C + 1);
        check(tau > longint'(DEN_LAST_AT - C) && tau <= longint'(DEN_LAST_AT), $sformatf(
              "denominator at %0d", tau));
        check(int'(den_chain) == chain, $sformatf("den chain %0d expected %0d", den_chain, chain));
        check(den_last == (tau == longint'(DEN_LAST_AT)), "den_last placement");
        for (int unsigned lane = 0; lane < L; lane++) begin
          check(den[lane] == exp_den[lane*C+den_chain], $sformatf(
                "d[%0d] is %08h expected %08h",
                lane * C + den_chain,
                den[lane],
                exp_den[lane*C+den_chain]
                ));
        end
        if (!SUBST_ONLY) begin
          check(den_ctx.req.flags == exp_flags, $sformatf(
                "flags %02h expected %02h", den_ctx.req.flags, exp_flags));
          check(
              den_ctx.floor == case_floor && den_ctx.scale_exp == case_scale_exp &&
                den_ctx.req.tag == case_tag && den_ctx.req.cell_idx == case_cell &&
                den_ctx.req.lambda == case_lambda,
              "context not carried");
        end
        dens_seen++;
      end else begin
        check(!den_last, "den_last without den_valid");
      end

      if (den_last) begin
        check(dens_seen == C, "denominator count");
        check(releases == 1, "release count");
        check(subst_ops == A * HK_SUB_STEPS, $sformatf("%0d substitution issues", subst_ops));
        if (!SUBST_ONLY) begin
          check(sfu_requests == M && rsqrt_back == M, "rsqrt count");
          for (int unsigned j = 0; j + 1 < M; j++) begin
            check(scale_ops[j] == M - 1 - j, $sformatf("column %0d has %0d scales", j, scale_ops[j]
                  ));
          end
          check(update_ops == (M - 1) * M * (M + 1) / 6, $sformatf(
                "%0d trailing updates", update_ops));
          for (int unsigned k = 0; k < E; k++) begin
            check(write_count[k] == elem_row[k], $sformatf(
                  "element %0d written %0d times", k, write_count[k]));
          end
        end
        case_done = 1'b1;
        active = 1'b0;
        completed++;
      end
    end else if (rst_n) begin
      for (int unsigned lane = 0; lane < L; lane++) begin
        check(!chol_op[lane].valid && !store_req[lane].rd_en && !store_req[lane].wr_en,
              "activity outside a request");
      end
      check(!sfu_req.valid && !lanes_release && !den_valid && !steer_rd_en && !steer_rd_sel,
            "handshake outside a request");
    end
  end

  // ---------------------------------------------------------------------------
  // DRIVER
  // ---------------------------------------------------------------------------
  // Cycle numbers name the clock period that ends at the edge where the
  // monitors sample it. A driver assignment made at the edge where cycle
  // reads n takes effect in period n+1.
  task automatic wait_period(input longint unsigned period);
    while (cycle + 1 < period) @(posedge clk);
    check(cycle + 1 == period, $sformatf("driver late for period %0d", period));
  endtask

  task automatic clear_case();
    sfu_requests = 0;
    rsqrt_back = 0;
    update_ops = 0;
    subst_ops = 0;
    dens_seen = 0;
    releases = 0;
    case_done = 1'b0;
    for (int unsigned j = 0; j < M; j++) scale_ops[j] = 0;
    for (int unsigned k = 0; k < E; k++) write_count[k] = 0;
  endtask

  task automatic fill_store();
    for (int unsigned lane = 0; lane < L; lane++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        store_mem[lane][slot] = (slot * L + lane < E) ? store_init[slot*L+lane] :
            {$urandom(), $urandom()};
      end
    end
  endtask

  task automatic pulse_lane_start(input longint unsigned period);
    wait_period(period);
    lane_start <= 1'b1;
    @(posedge clk);
    lane_start <= 1'b0;
  endtask

  task automatic pulse_chol_start(input longint unsigned period);
    wait_period(period);
    clear_case();
    fill_store();
    chol_start <= 1'b1;
    chol_ctx <= '0;
    chol_ctx.floor <= case_floor;
    chol_ctx.scale_exp <= case_scale_exp;
    chol_ctx.req.flags <= case_flags_in;
    chol_ctx.req.tag <= case_tag;
    chol_ctx.req.cell_idx <= case_cell;
    chol_ctx.req.lambda <= case_lambda;
    start_cycle <= period;
    active <= 1'b1;
    @(posedge clk);
    chol_start <= 1'b0;
    chol_ctx   <= {$urandom(), $urandom(), $urandom(), $urandom()};
  endtask

  task automatic wait_done();
    longint unsigned limit;
    limit = cycle + HANDOVER + DEN_LAST_AT + 100;
    while (!case_done) begin
      @(posedge clk);
      if (cycle > limit) begin
        $display("TEST FAILED");
        $fatal(1, "watchdog: case %s did not finish", case_name);
      end
    end
  endtask

  initial begin
    string dir;
    string file;
    string path;
    int unsigned sizes[3];
    int unsigned factor_reset_case;
    int unsigned subst_reset_case;
    longint unsigned lane_period;
    longint unsigned chol_period;
    longint unsigned cut;
    cycle = 0;
    checks = 0;
    errors = 0;
    completed = 0;
    active = 1'b0;
    case_done = 1'b0;
    start_cycle = 0;
    lane_start = 1'b0;
    chol_start = 1'b0;
    chol_ctx = '0;
    // a falling edge ahead of the first clock edge resets every flop
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if ($test$plusargs("trace")) begin
      $dumpfile("tb_chol.vcd");
      $dumpvars();
    end
    if (!$value$plusargs("chol_vectors=%s", dir)) dir = "build/vectors/chol";
    if (!$value$plusargs("chol_file=%s", file)) file = VECTOR_FILE;
    path = {dir, "/", file};
    file_handle = $fopen(path, "r");
    if (file_handle == 0) begin
      $display("TEST FAILED");
      $fatal(1, "cannot open %s", path);
    end
    for (int unsigned index = 0; index < 3; index++) sizes[index] = int'(next_word());
    case_count = int'(next_word());
    if (sizes[0] != M || sizes[1] != L || sizes[2] != A || case_count == 0) begin
      $display("TEST FAILED");
      $fatal(1, "vector sizes %0d %0d %0d do not match the build", sizes[0], sizes[1], sizes[2]);
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Cases run back to back. Each lane_start lands in the release cycle of
    // the case before or up to three cycles later, and the case data is
    // loaded once the case before has shown its last denominator. Two cases
    // are cut by a reset in mid-traffic, one while factoring and one while
    // solving, and rerun from the first cycle after the reset.
    factor_reset_case = case_count > 2 ? 2 : 0;
    subst_reset_case = case_count > 4 ? 4 : 1;
    lane_period = cycle + 2;
    for (int unsigned index = 0; index < case_count; index++) begin
      pulse_lane_start(lane_period);
      if (index > 0) wait_done();
      load_case(index);
      $display("case %0d %s", index, case_name);
      if (index == factor_reset_case || index == subst_reset_case) begin
        pulse_chol_start(lane_period + HANDOVER);
        if (index == factor_reset_case) begin
          cut = lane_period + HANDOVER + longint'($urandom_range(HK_CHOL_CYCLES - 1, 1));
        end else begin
          cut = lane_period + HANDOVER + longint'($urandom_range(DEN_LAST_AT, HK_CHOL_CYCLES));
        end
        wait_period(cut);
        rst_n  <= 1'b0;
        active <= 1'b0;
        repeat (RESET_CYCLES) @(posedge clk);
        $display("reset %0d cycles after chol_start, rerun", cut - lane_period - HANDOVER);
        lane_period = cycle + 1;
        rst_n <= 1'b1;
        pulse_lane_start(lane_period);
      end
      chol_period = lane_period + HANDOVER;
      pulse_chol_start(chol_period);
      lane_period = chol_period + RELEASE_AT + longint'($urandom_range(3, 0));
    end
    wait_done();

    repeat (20) @(posedge clk);
    if (SUBST_ONLY) begin
      $display(
          "MEASURED chol substitution alone, cases %0d, release at %0d, last denominator at %0d",
          completed, RELEASE_AT, DEN_LAST_AT);
    end else begin
      $display(
          "MEASURED chol cases %0d, Cholesky %0d cycles (column %0d), release at %0d, last denominator at %0d",
          completed, HK_CHOL_CYCLES, COL, RELEASE_AT, DEN_LAST_AT);
    end
    $display("checks %0d errors %0d", checks, errors);
    if (errors == 0 && checks > 0 && completed == case_count) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors, %0d of %0d cases completed", errors, completed, case_count);
    end
  end

  // cycle watchdog over the whole run
  initial begin
    #(64'd10 * 64'd400_000);
    $display("TEST FAILED");
    $fatal(1, "global watchdog");
  end

endmodule
