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
    output logic                        steer_rd_sel_o,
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
  if (CHAIN_W + IDX_W != HK_STEER_AW) begin : g_addr_check
    $error("hk_chol_subst: steering address width mismatch");
  end
  // The last chain's final denominator is written one cycle before its load.
  if (C > P + 1) begin : g_den_check
    $error("hk_chol_subst: denominators leave before they are final");
  end

  // ---------------------------------------------------------------------------
  // STEP SEQUENCE
  // ---------------------------------------------------------------------------
  logic                      active_d;
  logic                      active_q;
  logic      [  PHASE_W-1:0] phase_d;
  logic      [  PHASE_W-1:0] phase_q;
  logic                      run_d;
  logic                      run_q;
  logic      [    POS_W-1:0] pos_d;
  logic      [    POS_W-1:0] pos_q;
  lane_opc_e                 opc_d;
  lane_opc_e                 opc_q;
  logic      [    IDX_W-1:0] row_d;
  logic      [    IDX_W-1:0] row_q;
  logic      [    IDX_W-1:0] term_d;
  logic      [    IDX_W-1:0] term_q;
  logic      [FACTOR_AW-1:0] factor_ptr_q;
  logic                      step_end;
  logic                      last_step;

  assign step_end  = run_q && pos_q == POS_W'(P - 1);
  assign last_step = opc_q == LOP_SQMAG && row_q == IDX_W'(M - 1);

  // phase counter
  always_comb begin
    active_d = active_q;
    phase_d  = phase_q;
    if (start_i) begin
      active_d = 1'b1;
      phase_d  = '0;
    end else if (active_q) begin
      if (phase_q == PHASE_W'(DEN_LAST_AT)) begin
        active_d = 1'b0;
      end
      phase_d = phase_q + 1'b1;
    end
  end

  // step position and opcode
  always_comb begin
    run_d  = run_q;
    pos_d  = pos_q;
    opc_d  = opc_q;
    row_d  = row_q;
    term_d = term_q;
    if (start_i) begin
      run_d  = 1'b1;
      pos_d  = '0;
      opc_d  = LOP_SCALE2;
      row_d  = '0;
      term_d = '0;
    end else if (run_q) begin
      pos_d = step_end ? '0 : pos_q + 1'b1;
      if (step_end) begin
        if (opc_q == LOP_NMACC) begin
          if (term_q == row_q - 1'b1) begin
            opc_d = LOP_SCALE2;
          end else begin
            term_d = term_q + 1'b1;
          end
        end else if (opc_q == LOP_SCALE2) begin
          opc_d = LOP_SQMAG;
        end else if (last_step) begin
          run_d = 1'b0;
        end else begin
          row_d  = row_q + 1'b1;
          term_d = '0;
          opc_d  = LOP_NMACC;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      phase_q  <= '0;
      run_q    <= 1'b0;
      pos_q    <= '0;
      opc_q    <= LOP_SCALE2;
      row_q    <= '0;
      term_q   <= '0;
    end else begin
      active_q <= active_d;
      phase_q  <= phase_d;
      run_q    <= run_d;
      pos_q    <= pos_d;
      opc_q    <= opc_d;
      row_q    <= row_d;
      term_q   <= term_d;
    end
  end

  // ---------------------------------------------------------------------------
  // READ STAGE
  // ---------------------------------------------------------------------------
  logic                   chain_valid;
  logic [    CHAIN_W-1:0] chain;
  logic                   first;
  logic                   first_d;
  logic                   steer_rd_en_d;
  logic                   steer_rd_en_q;
  logic                   steer_rd_sel_q;
  logic [HK_STEER_AW-1:0] steer_rd_addr_q;

  if (C < P) begin : g_idle_slots
    assign chain_valid   = run_q && pos_q < POS_W'(C);
    assign steer_rd_en_d = run_d && pos_d < POS_W'(C) && first_d;
  end else begin : g_no_idle_slots
    assign chain_valid   = run_q;
    assign steer_rd_en_d = run_d && first_d;
  end
  assign chain = pos_q[CHAIN_W-1:0];
  assign first = (opc_q == LOP_NMACC && term_q == '0) || (opc_q == LOP_SCALE2 && row_q == '0);
  assign first_d = (opc_d == LOP_NMACC && term_d == '0) || (opc_d == LOP_SCALE2 && row_d == '0);
  assign steer_rd_en_o = steer_rd_en_q;

  // steering read pins
  // The read enable is one flop, so a reset can only make it fall, while the
  // step flops it is decoded from clear at different moments. The select and
  // address have no reset and load the next cycle's read in every cycle, so a
  // reset never moves the address pins of the steering banks, which keep
  // their words through reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steer_rd_en_q <= 1'b0;
    end else begin
      steer_rd_en_q <= steer_rd_en_d;
    end
  end

  always_ff @(posedge clk_i) begin
    steer_rd_sel_q  <= steer_rd_en_d;
    steer_rd_addr_q <= {pos_d[CHAIN_W-1:0], row_d};
  end

  assign steer_rd_sel_o = steer_rd_sel_q;
  assign steer_rd_addr_o = steer_rd_addr_q;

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
  lane_opc_e             build_opc_q;
  logic      [IDX_W-1:0] build_row_q;
  cf16_t                 build_y;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_opc_q <= LOP_SCALE2;
      build_row_q <= '0;
    end else begin
      build_opc_q <= opc_q;
      build_row_q <= row_q;
    end
  end

  // factor entry per lane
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
  logic               den_load_d;
  logic [CHAIN_W-1:0] den_chain_d;
  logic               den_valid_q;
  logic [CHAIN_W-1:0] den_chain_q;
  logic               den_last_q;

  assign den_load = active_q && phase_q >= PHASE_W'(DEN_FIRST_LOAD) &&
      phase_q < PHASE_W'(DEN_LAST_AT);
  assign den_chain = CHAIN_W'(phase_q - PHASE_W'(DEN_FIRST_LOAD));
  assign den_load_d = active_d && phase_d >= PHASE_W'(DEN_FIRST_LOAD) &&
      phase_d < PHASE_W'(DEN_LAST_AT);
  assign den_chain_d = CHAIN_W'(phase_d - PHASE_W'(DEN_FIRST_LOAD));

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
        .next_run_i      (run_d),
        .next_pos_i      (pos_d),
        .next_opc_i      (opc_d),
        .next_row_i      (row_d),
        .next_term_i     (term_d),
        .y_i             (build_y),
        .steer_i         (steer_rdata_i[lane]),
        .op_o            (lane_op_o[lane]),
        .res_i           (lane_res_i[lane]),
        .next_den_load_i (den_load_d),
        .next_den_chain_i(den_chain_d),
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
  `HK_ASSERT(SteerReadIsStep, steer_rd_en_o == (chain_valid && first))
  `HK_ASSERT(SteerSelectIsRead, steer_rd_sel_o == steer_rd_en_o)
  `HK_ASSERT(SteerAddressIsStep, steer_rd_en_o |-> steer_rd_addr_o == {chain, row_q})

`ifndef SYNTHESIS
  // slice step copies
  for (genvar lane = 0; lane < L; lane++) begin : g_copy_assert
    `HK_ASSERT(SliceStepCopy,
               g_lane[lane].u_chains.run_q == run_q && g_lane[lane].u_chains.pos_q == pos_q &&
               g_lane[lane].u_chains.opc_q == opc_q && g_lane[lane].u_chains.row_q == row_q &&
               g_lane[lane].u_chains.term_q == term_q)
    `HK_ASSERT(SliceDenCopy,
               g_lane[lane].u_chains.den_load_q == den_load &&
               (!den_load || g_lane[lane].u_chains.den_chain_q == den_chain))
  end
`endif

endmodule
