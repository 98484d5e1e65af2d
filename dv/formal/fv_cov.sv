// Formal harness for the accumulation order and phase length of hk_cov.
module fv_cov
  import hk_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        row_valid_i,
    input req_ctx_t                    row_ctx_i,
    input logic                        credit_ok_i,
    input logic                        lanes_release_i,
    input store_req_t   [HK_LANES-1:0] chol_store_i,
    input logic         [HK_LANES-1:0] chol_res_valid_i,
    input lane_res_t    [HK_LANES-1:0] chol_res_i,
    input lane_status_t [HK_LANES-1:0] lane_status_i
);

  localparam int unsigned M = HK_SUB_LEN;
  localparam int unsigned L = HK_LANES;
  localparam int unsigned S = HK_SNAPSHOTS;
  localparam int unsigned SLOTS = HK_ELEMS_PER_LANE;
  localparam int unsigned BANK_W = $clog2(L);
  localparam int unsigned TIME_W = 10;
  localparam int unsigned ORDER_AT = HK_COV_CYCLES - 1;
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
  // RESET AND WATCHED ELEMENT
  // ---------------------------------------------------------------------------
  logic                        first_q = 1'b1;
  logic        [   BANK_W-1:0] watch_lane_q;  // free initial value, held
  logic        [HK_SLOT_W-1:0] watch_slot_q;  // free initial value, held
  int unsigned                 watch_elem;
  logic        [         15:0] watch_row;
  logic        [         15:0] watch_col;

  always_ff @(posedge clk_i) begin
    first_q      <= 1'b0;
    watch_lane_q <= watch_lane_q;
    watch_slot_q <= watch_slot_q;
  end

  assign watch_elem = int'(watch_slot_q) * L + int'(watch_lane_q);
  assign watch_row  = 16'(elem_row(watch_elem));
  assign watch_col  = 16'(elem_col(watch_elem));

  reset_first :
  assume property (@(posedge clk_i) rst_ni == !first_q);
  watch_exists :
  assume property (@(posedge clk_i) watch_elem < HK_ELEMS);

  // ---------------------------------------------------------------------------
  // CHOLESKY STAND-IN
  // ---------------------------------------------------------------------------
  // It owns the store from chol_start_o and releases the lanes at any later
  // time. Its store accesses and in-flight results are free.
  logic chol_start;
  logic chol_owns_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chol_owns_q <= 1'b0;
    end else if (chol_start) begin
      chol_owns_q <= 1'b1;
    end else if (lanes_release_i) begin
      chol_owns_q <= 1'b0;
    end
  end

  release_when_owned :
  assume property (@(posedge clk_i) !lanes_release_i || chol_owns_q);

  for (genvar lane = 0; lane < L; lane++) begin : g_chol_store
    store_when_owned :
    assume property (@(posedge clk_i)
        !(chol_store_i[lane].rd_en || chol_store_i[lane].wr_en) || chol_owns_q);
    store_slots :
    assume property (@(posedge clk_i)
        chol_store_i[lane].rd_slot < SLOTS && chol_store_i[lane].wr_slot < SLOTS);
  end

  // ---------------------------------------------------------------------------
  // ROW WINDOW STAND-IN
  // ---------------------------------------------------------------------------
  // Row element i of the r-th row taken is coded as re = i, im = r, so every
  // operand names its snapshot.
  logic                   row_take;
  logic                   win_shift;
  logic                   row_done;
  logic  [          15:0] row_id_q;
  logic  [          15:0] base_q;
  cf16_t [HK_SUB_LEN-1:0] win;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_id_q <= '0;
      base_q   <= '0;
    end else if (row_take) begin
      row_id_q <= row_id_q + 1'b1;
      base_q   <= '0;
    end else if (win_shift) begin
      base_q <= base_q + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < M; i++) begin
      win[i] = '{im: row_id_q, re: base_q + 16'(i)};
    end
  end

  // ---------------------------------------------------------------------------
  // LANE STAND-IN
  // ---------------------------------------------------------------------------
  // Six cycles of delay. The result codes the operand pair in its real part
  // and counts the links of its chain in its imaginary part, so a result that
  // is lost, repeated or read out of order changes a later addend.
  lane_op_t  [L-1:0] lane_op;
  lane_res_t [L-1:0] lane_res;

  for (genvar lane = 0; lane < L; lane++) begin : g_lane
    lane_op_t delay_q[HK_LANE_STAGES];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned stage = 0; stage < HK_LANE_STAGES; stage++) begin
          delay_q[stage] <= '0;
        end
      end else begin
        delay_q[0] <= lane_op[lane];
        for (int unsigned stage = 1; stage < HK_LANE_STAGES; stage++) begin
          delay_q[stage] <= delay_q[stage-1];
        end
      end
    end

    always_comb begin
      if (delay_q[HK_LANE_STAGES-1].valid) begin
        lane_res[lane] = '{
            valid: 1'b1,
            owner: delay_q[HK_LANE_STAGES-1].owner,
            dest: delay_q[HK_LANE_STAGES-1].dest,
            value: '{
                re: {delay_q[HK_LANE_STAGES-1].x.re, delay_q[HK_LANE_STAGES-1].y.re},
                im: delay_q[HK_LANE_STAGES-1].e.im + 1'b1
            },
            status: lane_status_i[lane]
        };
      end else begin
        lane_res[lane] = chol_res_i[lane];
        lane_res[lane].valid = chol_res_valid_i[lane];
        lane_res[lane].owner = OWN_CHOL;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic                     lane_start;
  logic                     credit_take;
  chol_ctx_t                chol_ctx;
  cf32_t     [HK_LANES-1:0] chol_rdata;

  hk_cov u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .row_valid_i       (row_valid_i),
      .row_ctx_i         (row_ctx_i),
      .row_take_o        (row_take),
      .win_shift_o       (win_shift),
      .win_i             (win),
      .row_done_o        (row_done),
      .credit_ok_i       (credit_ok_i),
      .credit_take_o     (credit_take),
      .lane_start_o      (lane_start),
      .lane_op_o         (lane_op),
      .lane_res_i        (lane_res),
      .lanes_release_i   (lanes_release_i),
      .chol_start_o      (chol_start),
      .chol_ctx_o        (chol_ctx),
      .chol_store_i      (chol_store_i),
      .chol_store_rdata_o(chol_rdata)
  );

  // ---------------------------------------------------------------------------
  // GHOST COUNTERS
  // ---------------------------------------------------------------------------
  logic     [TIME_W-1:0] since_start_q;  // cycles since lane_start_o, saturating
  logic                  started_q;
  logic     [       7:0] issued_q;  // issues to the watched element in this request
  logic                  watch_issue;
  lane_op_t              watch_op;

  assign watch_op    = lane_op[watch_lane_q];
  assign watch_issue = watch_op.valid && watch_op.dest == HK_DEST_W'(watch_slot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_start_q <= '0;
      started_q     <= 1'b0;
      issued_q      <= '0;
    end else begin
      if (lane_start) begin
        since_start_q <= TIME_W'(1);
        started_q     <= 1'b1;
        issued_q      <= '0;
      end else begin
        if (since_start_q != '1) since_start_q <= since_start_q + 1'b1;
        if (watch_issue) issued_q <= issued_q + 1'b1;
      end
    end
  end

`ifdef FV_COV_ORDER
  // ---------------------------------------------------------------------------
  // ACCUMULATION ORDER
  // ---------------------------------------------------------------------------
  // The issue with tag s (the s-th issue to the watched element in this
  // request) must carry snapshot s of the window and, as its addend, the
  // result of the issue with tag s-1 as the store returns it.
  function automatic cf32_t chain_value(input logic [7:0] links, input logic [15:0] row,
                                        input logic [15:0] col);
    cf32_t value;
    value.re = {16'(links) - 16'd1 + row, 16'(links) - 16'd1 + col};
    value.im = 32'(links);
    return value;
  endfunction

  cf16_t expect_x;
  cf16_t expect_y;
  cf32_t expect_e;

  always_comb begin
    expect_x = '{im: row_id_q, re: 16'(issued_q) + watch_row};
    expect_y = '{im: row_id_q, re: 16'(issued_q) + watch_col};
    expect_e = (issued_q == '0) ? '0 : chain_value(issued_q, watch_row, watch_col);
  end

  cf32_t [L-1:0][SLOTS-1:0] stored;

  for (genvar lane = 0; lane < L; lane++) begin : g_stored
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      assign stored[lane][slot] = u_dut.g_bank[lane].u_bank.mem_q[slot];
    end
  end

  issue_within_request :
  assert property (@(posedge clk_i) !rst_ni || !watch_issue || (started_q && issued_q < 8'(S)));
  issue_operands :
  assert property (@(posedge clk_i)
      !rst_ni || !watch_issue ||
      (watch_op.opc == LOP_MACC && watch_op.owner == OWN_COV &&
       watch_op.x == expect_x && watch_op.y == expect_y));
  issue_addend_is_previous_result :
  assert property (@(posedge clk_i) !rst_ni || !watch_issue || watch_op.e == expect_e);
  all_snapshots_stored :
  assert property (@(posedge clk_i)
      !rst_ni || !started_q || since_start_q != TIME_W'(ORDER_AT) ||
      (issued_q == 8'(S) &&
       stored[watch_lane_q][watch_slot_q] == chain_value(
      8'(S), watch_row, watch_col
  )));

  for (genvar lane = 0; lane < L; lane++) begin : g_exists
    issue_only_elements :
    assert property (@(posedge clk_i)
        !rst_ni || !lane_op[lane].valid ||
        int'(lane_op[lane].dest) * L + lane < HK_ELEMS);
  end

  // ---------------------------------------------------------------------------
  // INDUCTIVE STRENGTHENING
  // ---------------------------------------------------------------------------
  // These tie the ghost counters to the unit's phase counters and give the
  // content of the watched store slot and of its operation in flight, so the
  // properties above close by induction of a few steps.
  localparam int unsigned P = HK_COV_PERIOD;
  localparam int unsigned DRAIN_AT = 1 + S * P;

  logic         accumulating;
  logic         draining;
  logic [  7:0] due;
  logic [L-1:0] in_flight;
  logic [L-1:0] in_flight_ok;
  logic [  7:0] committed;

  assign accumulating = u_dut.state_q == COV_ACCUM;
  assign draining = u_dut.state_q == COV_DRAIN;
  assign due = 8'(u_dut.snap_q) + ((32'(u_dut.period_q) >= 32'(watch_slot_q) + 2) ? 8'd1 : 8'd0);

  for (genvar lane = 0; lane < L; lane++) begin : g_flight
    always_comb begin
      in_flight[lane] = 1'b0;
      in_flight_ok[lane] = 1'b1;
      for (int unsigned stage = 0; stage < HK_LANE_STAGES; stage++) begin
        if (g_lane[lane].delay_q[stage].valid &&
            g_lane[lane].delay_q[stage].dest == HK_DEST_W'(watch_slot_q) &&
            lane == int'(watch_lane_q)) begin
          in_flight[lane] = 1'b1;
          in_flight_ok[lane] &= g_lane[lane].delay_q[stage].owner == OWN_COV &&
              g_lane[lane].delay_q[stage].x.re == 16'(issued_q) - 16'd1 + watch_row &&
              g_lane[lane].delay_q[stage].y.re == 16'(issued_q) - 16'd1 + watch_col &&
              g_lane[lane].delay_q[stage].e.im == 32'(issued_q) - 32'd1 &&
              issued_q != '0;
          for (int unsigned other = 0; other < HK_LANE_STAGES; other++) begin
            if (other != stage && g_lane[lane].delay_q[other].valid &&
                g_lane[lane].delay_q[other].dest == HK_DEST_W'(watch_slot_q)) begin
              in_flight_ok[lane] = 1'b0;
            end
          end
        end
      end
    end
  end

  assign committed = issued_q - 8'(in_flight[watch_lane_q]);

  phase_accumulate :
  assert property (@(posedge clk_i)
      !rst_ni || !accumulating ||
      (started_q && u_dut.snap_q < S && u_dut.period_q < P &&
       since_start_q == TIME_W'(1 + int'(u_dut.snap_q) * P + int'(u_dut.period_q)) &&
       base_q == 16'(u_dut.snap_q) && issued_q == due));
  phase_drain :
  assert property (@(posedge clk_i)
      !rst_ni || !draining ||
      (started_q && since_start_q == TIME_W'(DRAIN_AT + int'(u_dut.drain_q)) &&
       since_start_q <= TIME_W'(ORDER_AT) && issued_q == 8'(S)));
  phase_other :
  assert property (@(posedge clk_i)
      !rst_ni || accumulating || draining ||
      (started_q ? (issued_q == 8'(S) && since_start_q > TIME_W'(ORDER_AT)) : issued_q == '0));
  flight_content :
  assert property (@(posedge clk_i) !rst_ni || in_flight_ok[watch_lane_q]);
  flight_only_in_request :
  assert property (@(posedge clk_i)
      !rst_ni || !in_flight[watch_lane_q] || accumulating || draining);
  stored_content :
  assert property (@(posedge clk_i)
      !rst_ni || !(accumulating || draining) || committed == '0 ||
      stored[watch_lane_q][watch_slot_q] == chain_value(
      committed, watch_row, watch_col
  ));
`endif

`ifdef FV_COV_TIMING
  // ---------------------------------------------------------------------------
  // PHASE LENGTH
  // ---------------------------------------------------------------------------
  handover_timing :
  assert property (@(posedge clk_i)
      !rst_ni || chol_start == (started_q && since_start_q == TIME_W'(HANDOVER_AT)));
  start_pulses_together :
  assert property (@(posedge clk_i)
      !rst_ni || (lane_start == row_take && lane_start == credit_take));
  req_ctx_t taken_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_ctx_q <= '0;
    end else if (lane_start) begin
      taken_ctx_q <= row_ctx_i;
    end
  end

  handover_context :
  assert property (@(posedge clk_i)
      !rst_ni || !chol_start ||
      (chol_ctx.req.tag == taken_ctx_q.tag && chol_ctx.req.cell_idx == taken_ctx_q.cell_idx &&
       chol_ctx.req.lambda == taken_ctx_q.lambda));
  start_rule :
  assert property (@(posedge clk_i)
      !rst_ni || lane_start == (row_valid_i && credit_ok_i &&
                                (!started_q || since_start_q > TIME_W'(HANDOVER_AT)) &&
                                (!chol_owns_q || lanes_release_i)));
`endif

endmodule
