// Accumulation order and phase length of hk_cov, for the proofs and for simulation.
module fv_cov_check
  import hk_pkg::*;
#(
    parameter bit CHECK_ORDER  = 1'b1,  // accumulation order, proof cov_order
    parameter bit CHECK_TIMING = 1'b1   // phase length, proof cov_timing
) (
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic                                               row_valid_i,
    input req_ctx_t                                           row_ctx_i,
    input logic                                               row_take_i,
    input logic                                               win_shift_i,
    input cf16_t      [HK_SUB_LEN-1:0]                        win_i,
    input logic                                               credit_ok_i,
    input logic                                               credit_take_i,
    input logic                                               lane_start_i,
    input lane_op_t   [  HK_LANES-1:0]                        lane_op_i,
    input lane_res_t  [  HK_LANES-1:0]                        lane_res_i,
    input logic                                               lanes_release_i,
    input logic                                               chol_start_i,
    input chol_ctx_t                                          chol_ctx_i,
    input store_req_t [  HK_LANES-1:0]                        chol_store_i,
    // unit registers for the inductive strengthening
    input cov_state_e                                         state_i,
    input logic       [          31:0]                        snap_i,
    input logic       [          31:0]                        period_i,
    input logic       [          31:0]                        drain_i,
    input cf32_t      [  HK_LANES-1:0][HK_ELEMS_PER_LANE-1:0] store_i
);

  `include "hk_assert.svh"
  `include "fv_env.svh"

  localparam int unsigned M = HK_SUB_LEN;
  localparam int unsigned L = HK_LANES;
  localparam int unsigned S = HK_SNAPSHOTS;
  localparam int unsigned P = HK_COV_PERIOD;
  localparam int unsigned SLOTS = HK_ELEMS_PER_LANE;
  localparam int unsigned BANK_W = $clog2(L);
  localparam int unsigned TIME_W = 10;
  localparam int unsigned ORDER_AT = HK_COV_CYCLES - 1;
  localparam int unsigned DRAIN_AT = 1 + S * P;
  localparam int unsigned HANDOVER_AT = HK_COV_CYCLES + HK_FB_CYCLES;

  // row and column of element k = slot * L + lane
  function automatic int unsigned elem_row(input int unsigned k);
    for (int unsigned m = 0; m < M; m++) begin
      for (int unsigned n = m; n < M; n++) begin
        if (hk_elem_index(m, n) == k) return m;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned elem_col(input int unsigned k);
    for (int unsigned m = 0; m < M; m++) begin
      for (int unsigned n = m; n < M; n++) begin
        if (hk_elem_index(m, n) == k) return n;
      end
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // CHOLESKY SIDE
  // ---------------------------------------------------------------------------
  // It owns the store from chol_start_o and releases the lanes at any later
  // time. Its store accesses and in-flight results are free.
  logic chol_owns_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chol_owns_q <= 1'b0;
    end else if (chol_start_i) begin
      chol_owns_q <= 1'b1;
    end else if (lanes_release_i) begin
      chol_owns_q <= 1'b0;
    end
  end

  `FV_ENV(ReleaseWhenOwned, !lanes_release_i || chol_owns_q)

  for (genvar lane = 0; lane < L; lane++) begin : g_chol_store
    `FV_ENV(StoreWhenOwned, !(chol_store_i[lane].rd_en || chol_store_i[lane].wr_en) || chol_owns_q)
    `FV_ENV(StoreSlots,
            (!chol_store_i[lane].rd_en || chol_store_i[lane].rd_slot < SLOTS) &&
            (!chol_store_i[lane].wr_en || chol_store_i[lane].wr_slot < SLOTS))
  end

  // ---------------------------------------------------------------------------
  // GHOST TIMER
  // ---------------------------------------------------------------------------
  logic [TIME_W-1:0] since_start_q;  // cycles since lane_start_o, saturating
  logic              started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_start_q <= '0;
      started_q     <= 1'b0;
    end else if (lane_start_i) begin
      since_start_q <= TIME_W'(1);
      started_q     <= 1'b1;
    end else if (since_start_q != '1) begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

  if (CHECK_ORDER) begin : g_order
    // -------------------------------------------------------------------------
    // ROW WINDOW
    // -------------------------------------------------------------------------
    // The window base counts shifts since the row was taken. An operation is
    // issued one cycle after its operands were read from the window.
    logic  [ 15:0] base_q;
    logic  [ 15:0] base_prev_q;
    cf16_t [M-1:0] win_prev_q;
    logic          accumulating;
    logic          draining;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        base_q <= '0;
      end else if (row_take_i) begin
        base_q <= '0;
      end else if (win_shift_i) begin
        base_q <= base_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      base_prev_q <= base_q;
      win_prev_q  <= win_i;
    end

    assign accumulating = state_i == COV_ACCUM;
    assign draining = state_i == COV_DRAIN;

    for (genvar lane = 0; lane < L; lane++) begin : g_exists
      `HK_PROVE(IssueOnlyElements,
                !lane_op_i[lane].valid || int'(lane_op_i[lane].dest) * L + lane < HK_ELEMS)
    end

    // -------------------------------------------------------------------------
    // WATCHED ELEMENTS
    // -------------------------------------------------------------------------
    // The proof watches one element, chosen freely and held. Simulation
    // watches every element of every request.
`ifdef HK_FORMAL
    localparam int unsigned WATCHES = 1;
`else
    localparam int unsigned WATCHES = HK_ELEMS;
`endif

    for (genvar index = 0; index < WATCHES; index++) begin : g_watch
      logic [BANK_W-1:0] lane;
      logic [HK_SLOT_W-1:0] slot;

`ifdef HK_FORMAL
      logic [BANK_W-1:0] watch_lane_q;  // free initial value, held
      logic [HK_SLOT_W-1:0] watch_slot_q;  // free initial value, held

      always_ff @(posedge clk_i) begin
        watch_lane_q <= watch_lane_q;
        watch_slot_q <= watch_slot_q;
      end

      assign lane = watch_lane_q;
      assign slot = watch_slot_q;

      WatchExists :
      assume property (@(posedge clk_i) int'(slot) * L + int'(lane) < HK_ELEMS);
`else
      assign lane = BANK_W'(index % L);
      assign slot = HK_SLOT_W'(index / L);
`endif

      logic     [15:0] row;
      logic     [15:0] col;
      logic            issue;
      logic            result;
      lane_op_t        op;
      logic     [ 7:0] issued_q;  // issues to the element in this request
      logic     [ 7:0] returned_q;  // its results back from the lanes
      cf32_t           last_result_q;
      logic     [ 7:0] due;
      logic            last_slot;
      logic     [15:0] row_at;
      logic     [15:0] col_at;

      assign row = 16'(elem_row(int'(slot) * L + int'(lane)));
      assign col = 16'(elem_col(int'(slot) * L + int'(lane)));
      assign op = lane_op_i[lane];
      assign issue = op.valid && op.dest == HK_DEST_W'(slot);
      assign result = lane_res_i[lane].valid && lane_res_i[lane].owner == OWN_COV &&
          lane_res_i[lane].dest == HK_DEST_W'(slot);
      assign row_at = 16'(issued_q) + row - base_prev_q;
      assign col_at = 16'(issued_q) + col - base_prev_q;
      // Slot P-1 is issued in the first cycle of the next period, which
      // happens at production size, where a lane holds P elements.
      assign last_slot = 32'(slot) == P - 1;
      assign due = 8'(snap_i) + ((period_i >= 32'(slot) + 2) ? 8'd1 : 8'd0) -
          ((last_slot && period_i == '0 && snap_i != '0) ? 8'd1 : 8'd0);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          issued_q      <= '0;
          returned_q    <= '0;
          last_result_q <= '0;
        end else if (lane_start_i) begin
          issued_q   <= '0;
          returned_q <= '0;
        end else begin
          if (issue) issued_q <= issued_q + 1'b1;
          if (result) begin
            returned_q    <= returned_q + 1'b1;
            last_result_q <= lane_res_i[lane].value;
          end
        end
      end

      // -----------------------------------------------------------------------
      // ACCUMULATION ORDER
      // -----------------------------------------------------------------------
      // The s-th issue to the element in a request carries window elements
      // s+m and s+n of the current row and, as its addend, +0 for s = 0 and
      // otherwise the result of issue s-1 as the store returns it. When the
      // averaging passes begin, the last result is in the store or, for slot
      // P-1, on its way in at the end of that cycle.
      `HK_PROVE(IssueWithinRequest, !issue || (started_q && issued_q < 8'(S)))
      `HK_PROVE(IssueOperands,
                !issue || (op.opc == LOP_MACC && op.owner == OWN_COV && row_at < 16'(M) &&
                           col_at < 16'(M) && op.x == win_prev_q[HK_IDX_W'(row_at)] &&
                           op.y == win_prev_q[HK_IDX_W'(col_at)]))
      `HK_PROVE(IssueAddendIsPreviousResult,
                !issue || op.e == ((issued_q == '0) ? '0 : last_result_q))
      `HK_PROVE(AllSnapshotsStored,
                !started_q || since_start_q != TIME_W'(ORDER_AT) ||
                (issued_q == 8'(S) &&
                 ((returned_q == 8'(S) && store_i[lane][slot] == last_result_q) ||
                  (returned_q == 8'(S - 1) && result && last_slot))))

      // -----------------------------------------------------------------------
      // INDUCTIVE STRENGTHENING
      // -----------------------------------------------------------------------
      // These tie the ghost counters to the unit's phase counters and give the
      // content of the element's store slot, so the properties above close by
      // induction of a few steps.
      `HK_PROVE(PhaseAccumulate,
                !accumulating ||
                (started_q && snap_i < S && period_i < P &&
                 since_start_q == TIME_W'(1 + snap_i * P + period_i) && base_q == 16'(snap_i) &&
                 issued_q == due))
      `HK_PROVE(PhaseDrain,
                !draining || (started_q && since_start_q == TIME_W'(DRAIN_AT + drain_i) &&
                              since_start_q <= TIME_W'(ORDER_AT) &&
                              issued_q == 8'(S) - ((last_slot && drain_i == '0) ? 8'd1 : 8'd0)))
      `HK_PROVE(PhaseOther,
                accumulating || draining ||
                (started_q ? (issued_q == 8'(S) && since_start_q > TIME_W'(ORDER_AT)) :
                 issued_q == '0))
      `HK_PROVE(ResultsFollowIssues,
                returned_q <= issued_q && issued_q - returned_q <= 8'd1 &&
                (issued_q == returned_q || accumulating || draining))
      `HK_PROVE(
          StoredContent,
          !(accumulating || draining) || returned_q == '0 || store_i[lane][slot] == last_result_q)
    end
  end

  if (CHECK_TIMING) begin : g_timing
    // -------------------------------------------------------------------------
    // PHASE LENGTH
    // -------------------------------------------------------------------------
    req_ctx_t taken_ctx_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        taken_ctx_q <= '0;
      end else if (lane_start_i) begin
        taken_ctx_q <= row_ctx_i;
      end
    end

    `HK_PROVE(HandoverTiming, chol_start_i == (started_q && since_start_q == TIME_W'(HANDOVER_AT)))
    `HK_PROVE(StartPulsesTogether, lane_start_i == row_take_i && lane_start_i == credit_take_i)
    `HK_PROVE(HandoverContext,
              !chol_start_i || (chol_ctx_i.req.tag == taken_ctx_q.tag &&
                                chol_ctx_i.req.cell_idx == taken_ctx_q.cell_idx &&
                                chol_ctx_i.req.lambda == taken_ctx_q.lambda))
    `HK_PROVE(StartRule,
              lane_start_i == (row_valid_i && credit_ok_i &&
                               (!started_q || since_start_q > TIME_W'(HANDOVER_AT)) &&
                               (!chol_owns_q || lanes_release_i)))
  end

endmodule
