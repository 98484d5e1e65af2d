// Covariance accumulation, forward-backward averaging, loading and scaling.
module hk_cov
  import hk_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // ROW FROM FETCH
    input  logic                        row_valid_i,
    input  req_ctx_t                    row_ctx_i,
    output logic                        row_take_o,
    output logic                        win_shift_o,
    input  cf16_t      [HK_SUB_LEN-1:0] win_i,
    output logic                        row_done_o,
    // RESULT CREDITS
    input  logic                        credit_ok_i,
    output logic                        credit_take_o,
    // LANES
    output logic                        lane_start_o,
    output lane_op_t   [  HK_LANES-1:0] lane_op_o,
    input  lane_res_t  [  HK_LANES-1:0] lane_res_i,
    input  logic                        lanes_release_i,
    // HAND-OVER TO CHOLESKY
    output logic                        chol_start_o,
    output chol_ctx_t                   chol_ctx_o,
    input  store_req_t [  HK_LANES-1:0] chol_store_i,
    output cf32_t      [  HK_LANES-1:0] chol_store_rdata_o
);

  `include "hk_assert.svh"

  localparam int unsigned SLOTS = HK_ELEMS_PER_LANE;
  localparam int unsigned PERIOD = HK_COV_PERIOD;
  localparam int unsigned BANK_W = $clog2(HK_LANES);
  localparam int unsigned TABLE_LEN = HK_LANES * SLOTS;
  localparam int unsigned TABLE_W = $clog2(TABLE_LEN);
  localparam int unsigned PERIOD_W = $clog2(PERIOD);
  localparam int unsigned SNAP_W = $clog2(HK_SNAPSHOTS);
  // drain after last issue
  localparam int unsigned DRAIN_CYCLES = HK_LANE_STAGES + 1;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES);

  // banks from low index bits
  if (HK_LANES < 2) begin : g_lanes_check
    $error("hk_cov: %0d lanes given, the covariance banks need at least two", HK_LANES);
  end
  if (HK_COV_CYCLES != HK_COV_ISSUE + DRAIN_CYCLES + 1) begin : g_length_check
    $error("hk_cov: phase length differs from HK_COV_CYCLES");
  end
  // accumulation loop length
  if (PERIOD < HK_LANE_STAGES + 3) begin : g_loop_check
    $error("hk_cov: issue period shorter than the accumulation loop");
  end
  // slot count within period count
  if (SLOTS >= 2 ** PERIOD_W) begin : g_slot_check
    $error("hk_cov: %0d slots do not fit the %0d-bit period count", SLOTS, PERIOD_W);
  end

  // ---------------------------------------------------------------------------
  // ELEMENT MAP
  // ---------------------------------------------------------------------------
  // Element k = slot * L + lane is R(m,n) in row-major upper-triangle order.
  typedef logic [TABLE_LEN-1:0][HK_IDX_W-1:0] index_table_t;

  function automatic index_table_t elem_coordinate(input bit column);
    index_table_t map;
    map = '0;
    for (int unsigned m = 0; m < HK_SUB_LEN; m++) begin
      for (int unsigned n = m; n < HK_SUB_LEN; n++) begin
        map[hk_elem_index(m, n)] = HK_IDX_W'(column ? n : m);
      end
    end
    return map;
  endfunction

  localparam index_table_t ELEM_ROW = elem_coordinate(1'b0);
  localparam index_table_t ELEM_COL = elem_coordinate(1'b1);

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  cov_state_e                state_q;
  cov_state_e                state_d;
  logic       [PERIOD_W-1:0] period_q;
  logic       [PERIOD_W-1:0] period_d;
  logic       [  SNAP_W-1:0] snap_q;
  logic       [ DRAIN_W-1:0] drain_q;
  logic                      start;
  logic                      accum_last;
  logic                      drain_last;
  logic                      fb_start;
  logic                      fb_mirror;
  logic                      fb_done;

  // start and phase ends
  assign start = row_valid_i && credit_ok_i &&
      (state_q == COV_IDLE || (state_q == COV_HANDOVER && lanes_release_i));
  assign accum_last = (state_q == COV_ACCUM) && (snap_q == SNAP_W'(HK_SNAPSHOTS - 1)) &&
      (period_q == PERIOD_W'(PERIOD - 1));
  assign drain_last = (state_q == COV_DRAIN) && (drain_q == DRAIN_W'(DRAIN_CYCLES - 1));
  assign fb_start = drain_last;

  // next state
  always_comb begin
    state_d = state_q;
    case (state_q)
      COV_IDLE: begin
        if (start) begin
          state_d = COV_ACCUM;
        end
      end
      COV_ACCUM: begin
        if (accum_last) begin
          state_d = COV_DRAIN;
        end
      end
      COV_DRAIN: begin
        if (drain_last) begin
          state_d = COV_DIAG;
        end
      end
      COV_DIAG: begin
        if (fb_mirror) begin
          state_d = COV_MIRROR;
        end
      end
      COV_MIRROR: begin
        if (fb_done) begin
          state_d = COV_HANDOVER;
        end
      end
      COV_HANDOVER: begin
        if (start) begin
          state_d = COV_ACCUM;
        end else if (lanes_release_i) begin
          state_d = COV_IDLE;
        end
      end
      default: state_d = COV_IDLE;
    endcase
  end

  // snapshot period count
  always_comb begin
    period_d = period_q;
    if (start || (state_q == COV_ACCUM && period_q == PERIOD_W'(PERIOD - 1))) begin
      period_d = '0;
    end else if (state_q == COV_ACCUM) begin
      period_d = period_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= COV_IDLE;
      period_q <= '0;
      snap_q   <= '0;
      drain_q  <= '0;
    end else begin
      state_q  <= state_d;
      period_q <= period_d;
      if (start) begin
        snap_q <= '0;
      end else if (state_q == COV_ACCUM && period_q == PERIOD_W'(PERIOD - 1)) begin
        snap_q <= snap_q + 1'b1;
      end
      if (state_q == COV_DRAIN) begin
        drain_q <= drain_q + 1'b1;
      end else begin
        drain_q <= '0;
      end
    end
  end

  // hand-over strobes
  assign row_take_o = start;
  assign credit_take_o = start;
  assign lane_start_o = start;
  // no shift after the last snapshot, whose window is the end of the row
  assign win_shift_o = (state_q == COV_ACCUM) && (period_q == PERIOD_W'(PERIOD - 1)) &&
      (snap_q != SNAP_W'(HK_SNAPSHOTS - 1));
  assign row_done_o = (state_q == COV_DRAIN) && (drain_q == '0);

  // ---------------------------------------------------------------------------
  // COVARIANCE STORE
  // ---------------------------------------------------------------------------
  // One register file per bank, owned in turn by the accumulation, the
  // averaging passes and the Cholesky port. The accumulation reads the slot
  // of the next cycle, so the word is registered when the operand is formed.
  logic                                 fb_phase;
  logic                                 chol_phase;
  logic                                 acc_read;
  logic  [HK_SLOT_W-1:0]                read_slot;
  logic  [HK_SLOT_W-1:0]                acc_read_slot;
  logic  [ HK_LANES-1:0]                acc_we;
  logic  [ HK_LANES-1:0]                port_rd_en;
  logic  [ HK_LANES-1:0][HK_SLOT_W-1:0] port_rd_slot;
  cf32_t [ HK_LANES-1:0]                port_rdata;
  logic  [ HK_LANES-1:0]                port_wr_en;
  logic  [ HK_LANES-1:0][HK_SLOT_W-1:0] port_wr_slot;
  cf32_t [ HK_LANES-1:0]                port_wr_data;
  logic  [ HK_LANES-1:0][HK_SLOT_W-1:0] fb_rd_slot;
  logic  [ HK_LANES-1:0]                fb_wr_en;
  logic  [ HK_LANES-1:0][HK_SLOT_W-1:0] fb_wr_slot;
  cf32_t [ HK_LANES-1:0]                fb_wr_data;

  assign fb_phase = (state_q == COV_DIAG) || (state_q == COV_MIRROR);
  assign chol_phase = (state_q == COV_HANDOVER);
  assign acc_read = (state_d == COV_ACCUM);
  assign read_slot = (period_q < PERIOD_W'(SLOTS)) ? period_q[HK_SLOT_W-1:0] : '0;
  assign acc_read_slot = (period_d < PERIOD_W'(SLOTS)) ? period_d[HK_SLOT_W-1:0] : '0;

  always_comb begin
    for (int unsigned lane = 0; lane < HK_LANES; lane++) begin
      acc_we[lane] = lane_res_i[lane].valid && (lane_res_i[lane].owner == OWN_COV) &&
          (state_q == COV_ACCUM || state_q == COV_DRAIN);

      port_rd_en[lane] = acc_read || fb_phase || (chol_phase && chol_store_i[lane].rd_en);
      if (acc_read) begin
        port_rd_slot[lane] = acc_read_slot;
      end else if (chol_phase) begin
        port_rd_slot[lane] = chol_store_i[lane].rd_slot;
      end else if (fb_phase) begin
        port_rd_slot[lane] = fb_rd_slot[lane];
      end else begin
        port_rd_slot[lane] = '0;
      end

      port_wr_en[lane]   = 1'b0;
      port_wr_slot[lane] = '0;
      port_wr_data[lane] = lane_res_i[lane].value;
      if (acc_we[lane]) begin
        port_wr_en[lane]   = 1'b1;
        port_wr_slot[lane] = HK_SLOT_W'(lane_res_i[lane].dest);
      end else if (chol_phase) begin
        port_wr_en[lane]   = chol_store_i[lane].wr_en;
        port_wr_slot[lane] = chol_store_i[lane].wr_slot;
        port_wr_data[lane] = chol_store_i[lane].wr_data;
      end else if (fb_phase) begin
        port_wr_en[lane]   = fb_wr_en[lane];
        port_wr_slot[lane] = fb_wr_slot[lane];
        port_wr_data[lane] = fb_wr_data[lane];
      end
    end
  end

  for (genvar lane = 0; lane < HK_LANES; lane++) begin : g_bank
    hk_ram_regfile #(
        .WIDTH($bits(cf32_t)),
        .DEPTH(SLOTS)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (port_rd_en[lane]),
        .raddr_i(port_rd_slot[lane]),
        .rdata_o(port_rdata[lane]),
        .we_i   (port_wr_en[lane]),
        .waddr_i(port_wr_slot[lane]),
        .wdata_i(port_wr_data[lane])
    );
  end

  assign chol_store_rdata_o = port_rdata;

  // ---------------------------------------------------------------------------
  // ACCUMULATION ISSUE
  // ---------------------------------------------------------------------------
  // operand from last read
  lane_op_t [HK_LANES-1:0] op_d;
  lane_op_t [HK_LANES-1:0] op_q;
  logic     [ TABLE_W-1:0] table_index[HK_LANES];

  always_comb begin
    for (int unsigned lane = 0; lane < HK_LANES; lane++) begin
      table_index[lane] = {read_slot, BANK_W'(lane)};
      op_d[lane].valid = (state_q == COV_ACCUM) && (period_q < PERIOD_W'(SLOTS)) &&
          (table_index[lane] < TABLE_W'(HK_ELEMS));
      op_d[lane].opc = LOP_MACC;
      op_d[lane].owner = OWN_COV;
      op_d[lane].dest = HK_DEST_W'(read_slot);
      op_d[lane].x = win_i[ELEM_ROW[table_index[lane]]];
      op_d[lane].y = win_i[ELEM_COL[table_index[lane]]];
      op_d[lane].e = (snap_q == '0) ? '0 : port_rdata[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= '0;
    end else begin
      op_q <= op_d;
    end
  end

  assign lane_op_o = op_q;

  // ---------------------------------------------------------------------------
  // REQUEST CONTEXT AND FLAGS
  // ---------------------------------------------------------------------------
  req_ctx_t     ctx_q;
  lane_status_t status_q;
  lane_status_t status_d;

  always_comb begin
    status_d = status_q;
    for (int unsigned lane = 0; lane < HK_LANES; lane++) begin
      if (acc_we[lane]) begin
        status_d = status_d | lane_res_i[lane].status;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
      status_q <= '0;
    end else if (start) begin
      ctx_q <= row_ctx_i;
      status_q <= '0;
    end else begin
      status_q <= status_d;
    end
  end

  // ---------------------------------------------------------------------------
  // AVERAGING, LOADING AND SCALING
  // ---------------------------------------------------------------------------
  logic signed [HK_EXP_W-1:0] scale_exp;
  f32_t                       floor_value;
  logic                       scale_invalid;

  hk_cov_fb u_fb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (fb_start),
      .lambda_i       (ctx_q.lambda),
      .rd_slot_o      (fb_rd_slot),
      .rd_data_i      (port_rdata),
      .wr_en_o        (fb_wr_en),
      .wr_slot_o      (fb_wr_slot),
      .wr_data_o      (fb_wr_data),
      .mirror_o       (fb_mirror),
      .done_o         (fb_done),
      .scale_exp_o    (scale_exp),
      .floor_o        (floor_value),
      .scale_invalid_o(scale_invalid)
  );

  assign chol_start_o = (state_q == COV_MIRROR) && fb_done;

  always_comb begin
    chol_ctx_o.req = ctx_q;
    chol_ctx_o.req.flags.lane_invalid = ctx_q.flags.lane_invalid | status_q.invalid;
    chol_ctx_o.req.flags.lane_nan = ctx_q.flags.lane_nan | status_q.nan;
    chol_ctx_o.req.flags.scale_invalid = ctx_q.flags.scale_invalid | scale_invalid;
    chol_ctx_o.scale_exp = scale_exp;
    chol_ctx_o.floor = floor_value;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(TakeValidRow, row_take_o |-> row_valid_i)
  `HK_ASSERT(TakeWithCredit, credit_take_o |-> credit_ok_i)
  `HK_ASSERT(StartPulsesTogether, row_take_o == lane_start_o && credit_take_o == lane_start_o)
  `HK_ASSERT(ReleaseOnlyToChol, lanes_release_i |-> state_q == COV_HANDOVER)
`ifndef SYNTHESIS
  // cycles since start
  int unsigned since_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_start_q <= '1;
    end else if (start) begin
      since_start_q <= 1;
    end else if (since_start_q != '1) begin
      since_start_q <= since_start_q + 1;
    end
  end

  // recent issues
  logic [HK_LANE_STAGES-1:0][HK_LANES-1:0]                issued_q;
  logic [HK_LANE_STAGES-1:0][HK_LANES-1:0][HK_DEST_W-1:0] issued_dest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      issued_dest_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < HK_LANES; lane++) begin
        issued_q[0][lane] <= op_q[lane].valid;
        issued_dest_q[0][lane] <= op_q[lane].dest;
      end
      for (int unsigned stage = 1; stage < HK_LANE_STAGES; stage++) begin
        issued_q[stage] <= issued_q[stage-1];
        issued_dest_q[stage] <= issued_dest_q[stage-1];
      end
    end
  end

  `HK_ASSERT(FbStartTiming, fb_start == (since_start_q == HK_COV_CYCLES - 1))
  `HK_ASSERT(CholStartTiming, chol_start_o == (since_start_q == HK_COV_CYCLES + HK_FB_CYCLES))

  for (genvar lane = 0; lane < HK_LANES; lane++) begin : g_result_assert
    `HK_ASSERT(ResultWhenIssued,
               (lane_res_i[lane].valid && lane_res_i[lane].owner == OWN_COV) ==
                   issued_q[HK_LANE_STAGES-1][lane])
    `HK_ASSERT(ResultDest,
               lane_res_i[lane].valid && lane_res_i[lane].owner == OWN_COV |->
                   lane_res_i[lane].dest == issued_dest_q[HK_LANE_STAGES-1][lane])
  end
`endif
  `HK_ASSERT(ShiftOnlyWhileIssuing, win_shift_o |-> state_q == COV_ACCUM)
  `HK_ASSERT(RowDoneAfterIssue, row_done_o |-> $past(state_q) == COV_ACCUM)
  `HK_ASSERT(CholCtxStable, chol_phase && !lanes_release_i |=> $stable(chol_ctx_o))
  `HK_ASSERT(FbWritesInMirror, |fb_wr_en |-> state_q == COV_MIRROR)

  for (genvar lane = 0; lane < HK_LANES; lane++) begin : g_lane_assert
    `HK_ASSERT(IssueOnlyOwned,
               lane_op_o[lane].valid |-> state_q == COV_ACCUM || state_q == COV_DRAIN)
    `HK_ASSERT(CholStoreOwned, chol_store_i[lane].rd_en || chol_store_i[lane].wr_en |-> chol_phase)
    `HK_ASSERT(AccumReadAlone, acc_read |-> !chol_store_i[lane].rd_en)
    // addend read apart from write-back
    `HK_ASSERT(AccumReadAfterWrite,
               acc_read && 32'(period_d) < SLOTS && acc_we[lane] |->
                   HK_SLOT_W'(lane_res_i[lane].dest) != acc_read_slot)
    `HK_ASSERT(CholReadSlot, chol_store_i[lane].rd_en |-> 32'(chol_store_i[lane].rd_slot) < SLOTS)
    `HK_ASSERT(CholWriteSlot, chol_store_i[lane].wr_en |-> 32'(chol_store_i[lane].wr_slot) < SLOTS)
  end

  `HK_COVER(CovStartOnRelease, start && state_q == COV_HANDOVER)
  `HK_COVER(CovScaleInvalid, chol_start_o && chol_ctx_o.req.flags.scale_invalid)
  `HK_COVER(CovLaneNan, chol_start_o && status_q.nan)

endmodule
