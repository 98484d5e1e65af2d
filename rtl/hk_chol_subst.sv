// Forward substitution schedule, every lane in lockstep over its angle chains.
module hk_chol_subst
  import hk_pkg::*;
#(
    localparam int unsigned UPPER = HK_SUB_LEN * (HK_SUB_LEN - 1) / 2,
    localparam int unsigned FACTOR_AW = (UPPER > 1) ? $clog2(UPPER) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // CONTROL
    input  logic                        start_i,
    output logic                        release_o,
    // FACTOR STORE
    input  cf16_t     [ HK_SUB_LEN-1:0] pivot_i,
    output logic                        factor_re_o,
    output logic      [  FACTOR_AW-1:0] factor_raddr_o,
    input  cf16_t                       factor_rdata_i,
    // STEERING TABLE
    output logic                        steer_rd_en_o,
    output logic      [HK_STEER_AW-1:0] steer_rd_addr_o,
    input  cf16_t     [   HK_LANES-1:0] steer_rdata_i,
    // LANES
    output lane_op_t  [   HK_LANES-1:0] lane_op_o,
    input  lane_res_t [   HK_LANES-1:0] lane_res_i,
    // DENOMINATORS
    output logic                        den_valid_o,
    output f32_t      [   HK_LANES-1:0] den_o,
    output logic      [ HK_CHAIN_W-1:0] den_chain_o,
    output logic                        den_last_o
);

  `include "hk_assert.svh"

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned M = HK_SUB_LEN;
  localparam int unsigned L = HK_LANES;
  localparam int unsigned C = HK_CHAINS;
  localparam int unsigned P = HK_SUB_PERIOD;
  localparam int unsigned POS_W = $clog2(P);
  localparam int unsigned IDX_W = HK_IDX_W;
  localparam int unsigned CHAIN_W = HK_CHAIN_W;
  localparam int unsigned Z_DEPTH = C * M / 2;
  localparam int unsigned Z_AW = (Z_DEPTH > 1) ? $clog2(Z_DEPTH) : 1;

  // Reads happen two cycles ahead of issue, so every event of the phase
  // counter below sits READ_LEAD later than the issue cycle it names.
  localparam int unsigned READ_LEAD = 2;
  localparam int unsigned RELEASE_AT = HK_SUB_ISSUE + READ_LEAD;
  localparam int unsigned DEN_LAST_AT = HK_SUB_CYCLES + READ_LEAD;
  localparam int unsigned DEN_FIRST_LOAD = DEN_LAST_AT - C;
  localparam int unsigned PHASE_W = $clog2(DEN_LAST_AT + 1);

  if ((1 << $clog2(M)) != M || (1 << $clog2(C)) != C || C < 2) begin : g_size_check
    $error("hk_chol_subst: chains and subarray length must be powers of two");
  end
  if (CHAIN_W + IDX_W - 1 != Z_AW || CHAIN_W + IDX_W != HK_STEER_AW) begin : g_addr_check
    $error("hk_chol_subst: z file or steering address width mismatch");
  end
  // The last chain's final denominator is written one cycle before its load.
  if (C > P + 1) begin : g_den_check
    $error("hk_chol_subst: denominators leave before they are final");
  end

  // ---------------------------------------------------------------------------
  // STEP SEQUENCE
  // ---------------------------------------------------------------------------
  logic                      active_q;
  logic      [  PHASE_W-1:0] phase_q;
  logic                      run_q;
  logic      [    POS_W-1:0] pos_q;
  lane_opc_e                 opc_q;
  logic      [    IDX_W-1:0] row_q;
  logic      [    IDX_W-1:0] term_q;
  logic      [FACTOR_AW-1:0] factor_ptr_q;
  logic                      step_end;
  logic                      last_step;

  assign step_end  = run_q && pos_q == POS_W'(P - 1);
  assign last_step = opc_q == LOP_SQMAG && row_q == IDX_W'(M - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      phase_q  <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      phase_q  <= '0;
    end else if (active_q) begin
      if (phase_q == PHASE_W'(DEN_LAST_AT)) begin
        active_q <= 1'b0;
      end
      phase_q <= phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      pos_q  <= '0;
      opc_q  <= LOP_SCALE2;
      row_q  <= '0;
      term_q <= '0;
    end else if (start_i) begin
      run_q  <= 1'b1;
      pos_q  <= '0;
      opc_q  <= LOP_SCALE2;
      row_q  <= '0;
      term_q <= '0;
    end else if (run_q) begin
      pos_q <= step_end ? '0 : pos_q + 1'b1;
      if (step_end) begin
        if (opc_q == LOP_NMACC) begin
          if (term_q == row_q - 1'b1) begin
            opc_q <= LOP_SCALE2;
          end else begin
            term_q <= term_q + 1'b1;
          end
        end else if (opc_q == LOP_SCALE2) begin
          opc_q <= LOP_SQMAG;
        end else if (last_step) begin
          run_q <= 1'b0;
        end else begin
          row_q  <= row_q + 1'b1;
          term_q <= '0;
          opc_q  <= LOP_NMACC;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READ STAGE
  // ---------------------------------------------------------------------------
  logic               chain_valid;
  logic [CHAIN_W-1:0] chain;
  logic               first;
  logic               z_re;
  logic [   Z_AW-1:0] z_raddr;

  if (C < P) begin : g_idle_slots
    assign chain_valid = run_q && pos_q < POS_W'(C);
  end else begin : g_no_idle_slots
    assign chain_valid = run_q;
  end
  assign chain = pos_q[CHAIN_W-1:0];
  assign first = (opc_q == LOP_NMACC && term_q == '0) || (opc_q == LOP_SCALE2 && row_q == '0);
  assign steer_rd_en_o = chain_valid && first;
  assign steer_rd_addr_o = {chain, row_q};
  assign z_re = chain_valid && opc_q == LOP_NMACC;
  assign z_raddr = Z_AW'({chain, term_q} >> 1);
  assign factor_re_o = run_q && opc_q == LOP_NMACC && pos_q == '0;
  assign factor_raddr_o = factor_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      factor_ptr_q <= '0;
    end else if (start_i) begin
      factor_ptr_q <= '0;
    end else if (factor_re_o) begin
      factor_ptr_q <= factor_ptr_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // BUILD STAGE
  // ---------------------------------------------------------------------------
  logic                    build_valid_q;
  lane_opc_e               build_opc_q;
  logic                    build_first_q;
  logic      [CHAIN_W-1:0] build_chain_q;
  logic      [  IDX_W-1:0] build_row_q;
  logic                    build_term_odd_q;
  cf16_t                   build_y;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_valid_q    <= 1'b0;
      build_opc_q      <= LOP_SCALE2;
      build_first_q    <= 1'b0;
      build_chain_q    <= '0;
      build_row_q      <= '0;
      build_term_odd_q <= 1'b0;
    end else begin
      build_valid_q    <= chain_valid;
      build_opc_q      <= opc_q;
      build_first_q    <= first;
      build_chain_q    <= chain;
      build_row_q      <= row_q;
      build_term_odd_q <= term_q[0];
    end
  end

  // one factor entry for every lane
  always_comb begin
    if (build_opc_q == LOP_NMACC) begin
      build_y = factor_rdata_i;
    end else if (build_opc_q == LOP_SCALE2) begin
      build_y = pivot_i[build_row_q];
    end else begin
      build_y = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // TAIL
  // ---------------------------------------------------------------------------
  logic               release_q;
  logic               den_load;
  logic [CHAIN_W-1:0] den_chain;
  logic               den_valid_q;
  logic [CHAIN_W-1:0] den_chain_q;
  logic               den_last_q;

  assign den_load = active_q && phase_q >= PHASE_W'(DEN_FIRST_LOAD) &&
      phase_q < PHASE_W'(DEN_LAST_AT);
  assign den_chain = CHAIN_W'(phase_q - PHASE_W'(DEN_FIRST_LOAD));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q   <= 1'b0;
      den_valid_q <= 1'b0;
      den_chain_q <= '0;
      den_last_q  <= 1'b0;
    end else begin
      release_q   <= active_q && phase_q == PHASE_W'(RELEASE_AT - 1);
      den_valid_q <= den_load;
      den_chain_q <= den_load ? den_chain : '0;
      den_last_q  <= active_q && phase_q == PHASE_W'(DEN_LAST_AT - 1);
    end
  end

  assign release_o   = release_q;
  assign den_valid_o = den_valid_q;
  assign den_chain_o = den_chain_q;
  assign den_last_o  = den_last_q;

  // ---------------------------------------------------------------------------
  // LANE SLICES
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < L; lane++) begin : g_lane
    hk_chol_chains u_chains (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .z_re_i          (z_re),
        .z_raddr_i       (z_raddr),
        .build_valid_i   (build_valid_q),
        .build_opc_i     (build_opc_q),
        .build_first_i   (build_first_q),
        .build_row_zero_i(build_row_q == '0),
        .build_chain_i   (build_chain_q),
        .z_rhigh_i       (build_term_odd_q),
        .z_waddr_i       (Z_AW'({build_chain_q, build_row_q} >> 1)),
        .z_whigh_i       (build_row_q[0]),
        .y_i             (build_y),
        .steer_i         (steer_rdata_i[lane]),
        .op_o            (lane_op_o[lane]),
        .res_i           (lane_res_i[lane]),
        .den_load_i      (den_load),
        .den_chain_i     (den_chain),
        .den_o           (den_o[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(StartWhenIdle, start_i |-> !active_q)
  `HK_ASSERT(StepCount, step_end && last_step |-> phase_q == PHASE_W'(HK_SUB_ISSUE - 1))
  `HK_ASSERT(FactorReadAll, step_end && last_step |-> factor_ptr_q == FACTOR_AW'(UPPER))
  `HK_ASSERT(FactorReadInRange, factor_re_o |-> factor_ptr_q < FACTOR_AW'(UPPER))
  `HK_ASSERT(IssueBeforeRelease, run_q |-> phase_q < PHASE_W'(HK_SUB_ISSUE))

endmodule
