// Right-looking Cholesky factorization in place in the covariance store.
module hk_chol_factor
  import hk_pkg::*;
#(
    localparam int unsigned UPPER = HK_SUB_LEN * (HK_SUB_LEN - 1) / 2,
    localparam int unsigned FACTOR_AW = (UPPER > 1) ? $clog2(UPPER) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // CONTROL
    input  logic                        start_i,
    input  f32_t                        floor_i,
    output logic                        clamp_o,
    // COVARIANCE STORE
    output store_req_t [  HK_LANES-1:0] store_o,
    input  cf32_t      [  HK_LANES-1:0] store_rdata_i,
    // LANES
    output lane_op_t   [  HK_LANES-1:0] lane_op_o,
    input  lane_res_t  [  HK_LANES-1:0] lane_res_i,
    // SPECIAL FUNCTIONS
    output sfu_req_t                    sfu_req_o,
    input  logic                        sfu_res_valid_i,
    input  f32_t                        sfu_res_i,
    // FACTOR STORE
    output logic                        factor_we_o,
    output logic       [ FACTOR_AW-1:0] factor_waddr_o,
    output cf16_t                       factor_wdata_o,
    output cf16_t      [HK_SUB_LEN-1:0] pivot_o
);

  `include "hk_assert.svh"

  // ---------------------------------------------------------------------------
  // SIZES AND TABLES
  // ---------------------------------------------------------------------------
  localparam int unsigned M = HK_SUB_LEN;
  localparam int unsigned L = HK_LANES;
  localparam int unsigned E = HK_ELEMS;
  localparam int unsigned LANE_BITS = $clog2(L);
  localparam int unsigned SLOT_W = HK_SLOT_W;
  localparam int unsigned SLOTS = HK_ELEMS_PER_LANE;
  localparam int unsigned ELEM_W = SLOT_W + LANE_BITS;  // element index {slot, lane}
  localparam int unsigned IDX_W = HK_IDX_W;
  localparam int unsigned COL = HK_CHOL_COL_CYCLES;
  localparam int unsigned OFF_W = $clog2(COL);

  // factor destination kinds
  localparam logic [1:0] DEST_UPDATE = 2'd0;
  localparam logic [1:0] DEST_SCALE = 2'd1;
  localparam int unsigned DEST_INDEX_W = HK_DEST_W - 2;

  typedef logic [ELEM_W-1:0] elem_t;
  typedef logic [IDX_W-1:0] idx_t;

  function automatic logic [M:0][ELEM_W-1:0] row_start_table();
    logic [M:0][ELEM_W-1:0] table_value;
    for (int unsigned row = 0; row < M; row++) begin
      table_value[row] = ELEM_W'(hk_elem_index(row, row));
    end
    table_value[M] = ELEM_W'(E);
    return table_value;
  endfunction

  function automatic logic [(1<<ELEM_W)-1:0][IDX_W-1:0] elem_row_table();
    logic [(1<<ELEM_W)-1:0][IDX_W-1:0] table_value;
    table_value = '0;
    for (int unsigned m = 0; m < M; m++) begin
      for (int unsigned n = m; n < M; n++) begin
        table_value[hk_elem_index(m, n)] = IDX_W'(m);
      end
    end
    return table_value;
  endfunction

  function automatic logic [(1<<ELEM_W)-1:0][IDX_W-1:0] elem_col_table();
    logic [(1<<ELEM_W)-1:0][IDX_W-1:0] table_value;
    table_value = '0;
    for (int unsigned m = 0; m < M; m++) begin
      for (int unsigned n = m; n < M; n++) begin
        table_value[hk_elem_index(m, n)] = IDX_W'(n);
      end
    end
    return table_value;
  endfunction

  // column-major factor store base
  function automatic logic [M-1:0][FACTOR_AW-1:0] column_base_table();
    logic [M-1:0][FACTOR_AW-1:0] table_value;
    for (int unsigned n = 0; n < M; n++) begin
      table_value[n] = FACTOR_AW'(n * (n - 1) / 2);
    end
    return table_value;
  endfunction

  localparam logic [M:0][ELEM_W-1:0] ROW_START = row_start_table();
  localparam logic [(1<<ELEM_W)-1:0][IDX_W-1:0] ELEM_ROW = elem_row_table();
  localparam logic [(1<<ELEM_W)-1:0][IDX_W-1:0] ELEM_COL = elem_col_table();
  localparam logic [M-1:0][FACTOR_AW-1:0] COLUMN_BASE = column_base_table();

  // ---------------------------------------------------------------------------
  // COLUMN FRAME
  // ---------------------------------------------------------------------------
  // Offsets within the frame of column j. The frame length is the loop from
  // one pivot to the next: rsqrt, split, scale of U(j,j+1), update of the
  // next pivot. Everything else of the column runs beside that loop.
  localparam int unsigned PIVOT_READ = 1;
  localparam int unsigned PIVOT_TAKE = 2;
  localparam int unsigned RSQRT_BACK = PIVOT_TAKE + 1 + HK_SFU_LAT;
  localparam int unsigned RESIDUAL = RSQRT_BACK + 1;
  localparam int unsigned SPLIT = RSQRT_BACK + 2;
  localparam int unsigned SCALE_READ = SPLIT - 1;
  localparam int unsigned SCALE_ISSUE = SPLIT + 1;
  localparam int unsigned SCALE_SLOTS = (2 * L + M - 3) / L;
  localparam int unsigned SCALE_BACK = SCALE_ISSUE + HK_LANE_STAGES;
  localparam int unsigned PIVOT_UPDATE_READ = SCALE_BACK - 1;
  localparam int unsigned PIVOT_UPDATE_ISSUE = SCALE_BACK + 1;
  localparam int unsigned BULK_READ = SCALE_BACK + SCALE_SLOTS - 1;
  localparam int unsigned BULK_SLOTS = ((E - 1) >> LANE_BITS) - (M >> LANE_BITS) + 1;
  localparam int unsigned BULK_LAST_ISSUE = BULK_READ + 2 + BULK_SLOTS - 1;
  localparam int unsigned DRAIN = BULK_READ + 1;
  localparam int unsigned BULK_LEFT_W = $clog2(BULK_SLOTS + 1);

  // frame checks
  if (L < 2 || (1 << LANE_BITS) != L) begin : g_lanes_check
    $error("hk_chol_factor: the lane count must be a power of two of at least two, %0d given", L);
  end
  if (COL != PIVOT_UPDATE_ISSUE + HK_LANE_STAGES - PIVOT_TAKE) begin : g_column_check
    $error("hk_chol_factor: HK_CHOL_COL_CYCLES does not match the pivot loop");
  end
  if (HK_CHOL_CYCLES != (M - 1) * COL + SCALE_ISSUE) begin : g_length_check
    $error("hk_chol_factor: HK_CHOL_CYCLES does not match the schedule");
  end
  // trailing sweep before next scale
  if (BULK_LAST_ISSUE >= COL + SCALE_ISSUE) begin : g_sweep_check
    $error("hk_chol_factor: trailing sweep overlaps the next scale");
  end
  // Late columns sweep past the last slot, where every element is masked,
  // so the slot counter must not wrap back into the store.
  if (((E - 1) >> LANE_BITS) + BULK_SLOTS > (1 << SLOT_W)) begin : g_slot_check
    $error("hk_chol_factor: trailing sweep slot counter wraps");
  end
  if (DRAIN + M - 2 >= COL + SCALE_BACK) begin : g_drain_check
    $error("hk_chol_factor: factor drain overlaps the next row");
  end

  // column counter
  logic              run_q;
  logic  [IDX_W-1:0] col_q;
  logic  [OFF_W-1:0] off_q;
  logic              last_col;
  logic              has_row;
  elem_t             row_start;
  elem_t             next_start;

  assign last_col   = (col_q == IDX_W'(M - 1));
  assign has_row    = run_q && !last_col;
  assign row_start  = ROW_START[col_q];
  assign next_start = ROW_START[{1'b0, col_q}+1'b1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      col_q <= '0;
      off_q <= '0;
    end else if (start_i) begin
      run_q <= 1'b1;
      col_q <= '0;
      off_q <= OFF_W'(1);
    end else if (run_q) begin
      if (last_col && off_q == OFF_W'(SPLIT)) begin
        run_q <= 1'b0;
      end
      if (off_q == OFF_W'(COL - 1)) begin
        off_q <= '0;
        col_q <= col_q + 1'b1;
      end else begin
        off_q <= off_q + 1'b1;
      end
    end
  end

  // frame events
  logic pivot_read;
  logic pivot_take;
  logic rsqrt_back;
  logic residual_stage;
  logic split_stage;
  logic scale_read;
  logic pivot_update_read;
  logic sweep_start;
  logic drain_start;
  logic [SLOT_W-1:0] scale_slot;

  assign pivot_read = run_q && col_q == '0 && off_q == OFF_W'(PIVOT_READ);
  assign pivot_take = run_q && off_q == OFF_W'(PIVOT_TAKE);
  assign rsqrt_back = run_q && off_q == OFF_W'(RSQRT_BACK);
  assign residual_stage = run_q && off_q == OFF_W'(RESIDUAL);
  assign split_stage = run_q && off_q == OFF_W'(SPLIT);
  assign scale_read = has_row && off_q >= OFF_W'(SCALE_READ) &&
      off_q < OFF_W'(SCALE_READ + SCALE_SLOTS);
  assign scale_slot = SLOT_W'(((row_start + 1'b1) >> LANE_BITS) +
                              ELEM_W'(off_q - OFF_W'(SCALE_READ)));
  assign pivot_update_read = has_row && off_q == OFF_W'(PIVOT_UPDATE_READ);
  assign sweep_start = has_row && off_q == OFF_W'(BULK_READ - 1);
  assign drain_start = has_row && off_q == OFF_W'(DRAIN - 1);

  // ---------------------------------------------------------------------------
  // TRAILING SWEEP AND FACTOR DRAIN
  // ---------------------------------------------------------------------------
  // own counters past the frame
  logic                    sweep_q;
  logic  [     SLOT_W-1:0] sweep_slot_q;
  elem_t                   sweep_low_q;
  logic  [      IDX_W-1:0] sweep_col_q;
  logic  [BULK_LEFT_W-1:0] sweep_left_q;
  logic                    drain_q;
  logic  [      IDX_W-1:0] drain_row_q;
  logic  [      IDX_W-1:0] drain_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b0;
      sweep_slot_q <= '0;
      sweep_low_q  <= '0;
      sweep_col_q  <= '0;
      sweep_left_q <= '0;
    end else if (start_i) begin
      sweep_q <= 1'b0;
    end else if (sweep_start) begin
      sweep_q      <= 1'b1;
      sweep_slot_q <= SLOT_W'(next_start >> LANE_BITS);
      sweep_low_q  <= next_start;
      sweep_col_q  <= col_q;
      sweep_left_q <= BULK_LEFT_W'(BULK_SLOTS - 1);
    end else if (sweep_q) begin
      if (sweep_left_q == '0) begin
        sweep_q <= 1'b0;
      end
      sweep_slot_q <= sweep_slot_q + 1'b1;
      sweep_left_q <= sweep_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q     <= 1'b0;
      drain_row_q <= '0;
      drain_col_q <= '0;
    end else if (start_i) begin
      drain_q <= 1'b0;
    end else if (drain_start) begin
      drain_q     <= 1'b1;
      drain_row_q <= col_q + 1'b1;
      drain_col_q <= col_q;
    end else if (drain_q) begin
      if (drain_row_q == IDX_W'(M - 1)) begin
        drain_q <= 1'b0;
      end
      drain_row_q <= drain_row_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // READ STAGE
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    READ_NONE,
    READ_PIVOT,
    READ_SCALE,
    READ_PIVOT_UPDATE,
    READ_UPDATE
  } read_kind_e;

  read_kind_e [L-1:0]             read_kind;
  logic       [L-1:0][SLOT_W-1:0] read_slot;
  elem_t      [L-1:0]             read_elem;
  idx_t       [L-1:0]             read_col;

  always_comb begin
    for (int unsigned lane = 0; lane < L; lane++) begin
      elem_t scale_elem;
      elem_t sweep_elem;
      scale_elem      = {scale_slot, LANE_BITS'(unsigned'(lane))};
      sweep_elem      = {sweep_slot_q, LANE_BITS'(unsigned'(lane))};
      read_kind[lane] = READ_NONE;
      read_slot[lane] = '0;
      read_elem[lane] = '0;
      read_col[lane]  = col_q;
      if (pivot_read && lane == 0) begin
        read_kind[lane] = READ_PIVOT;
      end
      if (scale_read && scale_elem > row_start && scale_elem < next_start) begin
        read_kind[lane] = READ_SCALE;
        read_slot[lane] = scale_slot;
        read_elem[lane] = scale_elem;
      end
      if (pivot_update_read && next_start[LANE_BITS-1:0] == LANE_BITS'(unsigned'(lane))) begin
        read_kind[lane] = READ_PIVOT_UPDATE;
        read_slot[lane] = SLOT_W'(next_start >> LANE_BITS);
        read_elem[lane] = next_start;
      end
      if (sweep_q && sweep_elem > sweep_low_q && sweep_elem < ELEM_W'(E)) begin
        read_kind[lane] = READ_UPDATE;
        read_slot[lane] = sweep_slot_q;
        read_elem[lane] = sweep_elem;
        read_col[lane]  = sweep_col_q;
      end
    end
  end

  read_kind_e [L-1:0] build_kind_q;
  elem_t      [L-1:0] build_elem_q;
  idx_t       [L-1:0] build_row_q;
  idx_t       [L-1:0] build_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned lane = 0; lane < L; lane++) begin
        build_kind_q[lane] <= READ_NONE;
      end
    end else begin
      build_kind_q <= read_kind;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < L; lane++) begin
      build_elem_q[lane] <= read_elem[lane];
      build_row_q[lane]  <= ELEM_ROW[read_elem[lane]];
      build_col_q[lane]  <= ELEM_COL[read_elem[lane]];
    end
  end

  // ---------------------------------------------------------------------------
  // PIVOT, RECIPROCAL ROOT AND SPLIT
  // ---------------------------------------------------------------------------
  // at least 2^-28 and not NaN, so the reciprocal root stays below 2^14
  function automatic logic pivot_usable(input f32_t value);
    return !value[31] && value[30:0] >= HK_F32_FLOOR_MIN[30:0] && !hk_f32_is_nan(value);
  endfunction

  // r - F(H(r)) is what the rounding to binary16 drops, or that minus one
  // binary16 quantum when it rounds up. It is kept in units of r's last
  // place and normalized one stage later.
  typedef struct packed {
    logic        below;      // F(rh) above r
    logic [23:0] magnitude;
  } residual_t;

  function automatic residual_t split_remainder(input logic [30:0] root);
    logic      [23:0] root_sig;
    logic      [ 4:0] drop;
    logic      [24:0] quantum;
    logic      [24:0] dropped;
    logic             round_up;
    residual_t        result;
    root_sig = {root[30:23] != 8'h00, root[22:0]};
    if (root[30:23] < 8'd102) begin
      // below 2^-25 binary16 rounds r to zero and keeps nothing
      result.below = 1'b0;
      result.magnitude = root_sig;
      return result;
    end
    // 13 bits drop in the normal binary16 range, more towards 2^-24
    drop = (root[30:23] >= 8'd113) ? 5'd13 : 5'(8'd126 - root[30:23]);
    quantum = 25'd1 << drop;
    dropped = {1'b0, root_sig} & (quantum - 1'b1);
    round_up = dropped > (quantum >> 1) ||
        (dropped == (quantum >> 1) && ({1'b0, root_sig} & quantum) != '0);
    result.below = round_up;
    result.magnitude = round_up ? 24'(quantum - dropped) : dropped[23:0];
    return result;
  endfunction

  // The remainder as a binary32 value, exact. Every finite pivot gives
  // r >= 2^-64, so the remainder is never subnormal.
  function automatic f32_t remainder_value(input residual_t residual, input logic [7:0] root_exp);
    int unsigned lead;
    f32_t        result;
    if (residual.magnitude == '0) begin
      return 32'h0;
    end
    lead = 0;
    for (int unsigned bit_index = 0; bit_index < 24; bit_index++) begin
      if (residual.magnitude[bit_index]) begin
        lead = bit_index;
      end
    end
    result[31]    = residual.below;
    result[30:23] = root_exp + 8'(lead) - 8'd23;
    result[22:0]  = 23'(residual.magnitude << (23 - lead));
    return result;
  endfunction

  elem_t             pivot_lane_elem;
  f32_t              pivot_value;
  logic              pivot_ok;
  sfu_req_t          sfu_q;
  logic              clamp_q;
  logic      [  7:0] root_exp_q;
  logic              root_sign_q;
  f16_t              high_q;
  residual_t         remainder_q;
  f32_t              residual_q;
  f16_t              low_now;
  cf16_t             pair_now;
  cf16_t             pair_q;
  cf16_t     [M-1:0] pivot_q;

  // pivot select
  assign pivot_lane_elem = row_start;
  assign pivot_value = (col_q == '0) ? store_rdata_i[0].re :
      lane_res_i[pivot_lane_elem[LANE_BITS-1:0]].value.re;
  assign pivot_ok = pivot_usable(pivot_value);

  // reciprocal root request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sfu_q   <= '0;
      clamp_q <= 1'b0;
    end else begin
      sfu_q.valid <= pivot_take;
      sfu_q.op    <= SFU_RSQRT;
      if (pivot_take) begin
        sfu_q.x <= pivot_ok ? pivot_value : floor_i;
      end
      if (start_i) begin
        clamp_q <= 1'b0;
      end else if (pivot_take && !pivot_ok) begin
        clamp_q <= 1'b1;
      end
    end
  end

  // root split
  always_ff @(posedge clk_i) begin
    if (rsqrt_back) begin
      root_exp_q  <= sfu_res_i[30:23];
      root_sign_q <= sfu_res_i[31];
      high_q      <= hk_f32_to_f16(sfu_res_i);
      remainder_q <= split_remainder(sfu_res_i[30:0]);
    end
    if (residual_stage) begin
      residual_q <= remainder_value(remainder_q, root_exp_q);
    end
  end

  // split pair
  assign low_now  = hk_f32_to_f16(residual_q);
  assign pair_now = split_stage ? '{im: low_now, re: high_q} : pair_q;

  always_ff @(posedge clk_i) begin
    if (split_stage) begin
      pair_q         <= pair_now;
      pivot_q[col_q] <= pair_now;
    end
  end

  assign sfu_req_o = sfu_q;
  assign clamp_o   = clamp_q;
  assign pivot_o   = pivot_q;

  // ---------------------------------------------------------------------------
  // RESULTS
  // ---------------------------------------------------------------------------
  logic  [L-1:0]                   result_update;
  logic  [L-1:0]                   result_scale;
  logic  [L-1:0][DEST_INDEX_W-1:0] result_index;
  cf16_t [L-1:0]                   result_half;
  cf16_t [M-1:0]                   row_q;
  logic  [L-1:0]                   write_q;
  logic  [L-1:0][      SLOT_W-1:0] write_slot_q;
  cf32_t [L-1:0]                   write_data_q;

  // result decode
  always_comb begin
    for (int unsigned lane = 0; lane < L; lane++) begin
      logic mine;
      mine = lane_res_i[lane].valid && lane_res_i[lane].owner == OWN_CHOL;
      result_update[lane] = mine && lane_res_i[lane].dest[HK_DEST_W-1-:2] == DEST_UPDATE;
      result_scale[lane] = mine && lane_res_i[lane].dest[HK_DEST_W-1-:2] == DEST_SCALE;
      result_index[lane] = lane_res_i[lane].dest[DEST_INDEX_W-1:0];
      result_half[lane] = hk_cf32_to_cf16(lane_res_i[lane].value);
    end
  end

  // binary16 scaled row
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < L; lane++) begin
      if (result_scale[lane]) begin
        row_q[IDX_W'(result_index[lane])] <= result_half[lane];
      end
    end
  end

  // write-back of trailing updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q <= result_update;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < L; lane++) begin
      write_slot_q[lane] <= SLOT_W'(result_index[lane] >> LANE_BITS);
      write_data_q[lane] <= lane_res_i[lane].value;
    end
  end

  // store port
  always_comb begin
    for (int unsigned lane = 0; lane < L; lane++) begin
      store_o[lane].rd_en   = read_kind[lane] != READ_NONE;
      store_o[lane].rd_slot = read_slot[lane];
      store_o[lane].wr_en   = write_q[lane];
      store_o[lane].wr_slot = write_slot_q[lane];
      store_o[lane].wr_data = write_data_q[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // BUILD STAGE
  // ---------------------------------------------------------------------------
  localparam cf32_t NEG_ZERO_PAIR = '{im: HK_F32_NEG_ZERO, re: HK_F32_NEG_ZERO};

  logic     [LANE_BITS-1:0] first_scale_lane;
  cf16_t                    first_scale_value;
  lane_op_t [        L-1:0] op_d;
  lane_op_t [        L-1:0] op_q;

  // U(j,j+1) forwarded to next pivot
  assign first_scale_lane  = LANE_BITS'(row_start + 1'b1);
  assign first_scale_value = result_half[first_scale_lane];

  always_comb begin
    for (int unsigned lane = 0; lane < L; lane++) begin
      op_d[lane] = '0;
      unique case (build_kind_q[lane])
        READ_SCALE: begin
          op_d[lane].valid = 1'b1;
          op_d[lane].owner = OWN_CHOL;
          op_d[lane].opc   = LOP_SCALE2;
          op_d[lane].dest  = {DEST_SCALE, DEST_INDEX_W'(build_col_q[lane])};
          op_d[lane].x     = hk_cf32_to_cf16(store_rdata_i[lane]);
          op_d[lane].y     = pair_now;
          op_d[lane].e     = NEG_ZERO_PAIR;
        end
        READ_PIVOT_UPDATE: begin
          op_d[lane].valid = 1'b1;
          op_d[lane].owner = OWN_CHOL;
          op_d[lane].opc   = LOP_NMACC;
          op_d[lane].dest  = {DEST_UPDATE, DEST_INDEX_W'(build_elem_q[lane])};
          op_d[lane].x     = first_scale_value;
          op_d[lane].y     = first_scale_value;
          op_d[lane].e     = store_rdata_i[lane];
        end
        READ_UPDATE: begin
          op_d[lane].valid = 1'b1;
          op_d[lane].owner = OWN_CHOL;
          op_d[lane].opc   = LOP_NMACC;
          op_d[lane].dest  = {DEST_UPDATE, DEST_INDEX_W'(build_elem_q[lane])};
          op_d[lane].x     = row_q[build_col_q[lane]];
          op_d[lane].y     = row_q[build_row_q[lane]];
          op_d[lane].e     = store_rdata_i[lane];
        end
        READ_NONE, READ_PIVOT: begin
        end
      endcase
    end
  end

  logic sweep_building;

  always_comb begin
    sweep_building = 1'b0;
    for (int unsigned lane = 0; lane < L; lane++) begin
      if (build_kind_q[lane] == READ_UPDATE) begin
        sweep_building = 1'b1;
      end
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
  // FACTOR DRAIN
  // ---------------------------------------------------------------------------
  assign factor_we_o    = drain_q;
  assign factor_waddr_o = COLUMN_BASE[drain_row_q] + FACTOR_AW'(drain_col_q);
  assign factor_wdata_o = row_q[drain_row_q];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(StartWhenIdle, start_i |-> !run_q && !sweep_q && !drain_q)
  `HK_ASSERT(RsqrtLatency, rsqrt_back == sfu_res_valid_i)
  `HK_ASSERT(PivotInRange, sfu_q.valid |-> pivot_usable(sfu_q.x))
  // An infinite pivot gives a +0 root, every other pivot a root of 2^-64 or more.
  logic root_magnitude_ok;
  logic root_in_range;
  assign root_magnitude_ok = root_exp_q >= 8'd63 || high_q == '0;
  assign root_in_range = !root_sign_q && root_magnitude_ok && hk_f16_is_finite(high_q);
  `HK_ASSERT(RootInRange, residual_stage |-> root_in_range)
  `HK_ASSERT(RowHeldWhileRead, |result_scale |-> !drain_q && !sweep_building)
  `HK_ASSERT(
      ScaleOnlyInWindow,
      |result_scale |-> run_q && off_q >= OFF_W'(SCALE_BACK) && off_q < OFF_W'(SCALE_BACK + SCALE_SLOTS))
  `HK_ASSERT(
      PivotUpdateSource,
      build_kind_q[next_start[LANE_BITS-1:0]] == READ_PIVOT_UPDATE |-> result_scale[first_scale_lane] && result_index[first_scale_lane] == DEST_INDEX_W'(col_q + 1'b1))
  `HK_ASSERT(
      PivotFromItsUpdate,
      pivot_take && col_q != '0 |-> result_update[pivot_lane_elem[LANE_BITS-1:0]] && result_index[pivot_lane_elem[LANE_BITS-1:0]] == DEST_INDEX_W'(pivot_lane_elem))

  for (genvar lane = 0; lane < L; lane++) begin : g_lane_assert
    `HK_ASSERT(OneReadPerLane, $onehot0(
               {
                 pivot_read && lane == 0,
                 scale_read && {scale_slot, LANE_BITS'(unsigned'(lane))} > row_start &&
                         {scale_slot, LANE_BITS'(unsigned'(lane))} < next_start,
                 pivot_update_read && next_start[LANE_BITS-1:0] == LANE_BITS'(unsigned'(lane)),
                 sweep_q && {sweep_slot_q, LANE_BITS'(unsigned'(lane))} > sweep_low_q &&
                         {sweep_slot_q, LANE_BITS'(unsigned'(lane))} < ELEM_W'(E)
               }
               ))
    `HK_ASSERT(ReadSlotInRange, store_o[lane].rd_en |-> 32'(store_o[lane].rd_slot) < SLOTS)
    `HK_ASSERT(
        UpdateOnOwnBank,
        result_update[lane] |-> result_index[lane][LANE_BITS-1:0] == LANE_BITS'(unsigned'(lane)))
  end

`ifndef SYNTHESIS
  // ghost update counts
  localparam int unsigned GHOST = 1 << ELEM_W;
  logic [GHOST-1:0]          ghost_pending_q;
  logic [GHOST-1:0][IDX_W:0] ghost_updates_q;
  logic                      ghost_counts_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghost_pending_q <= '0;
      ghost_updates_q <= '0;
    end else if (start_i) begin
      ghost_pending_q <= '0;
      ghost_updates_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < L; lane++) begin
        if (read_kind[lane] == READ_UPDATE || read_kind[lane] == READ_PIVOT_UPDATE) begin
          ghost_pending_q[read_elem[lane]] <= 1'b1;
        end
        if (write_q[lane]) begin
          ghost_pending_q[{write_slot_q[lane], LANE_BITS'(unsigned'(lane))}] <= 1'b0;
          ghost_updates_q[{
            write_slot_q[lane], LANE_BITS'(unsigned'(lane))
          }] <= ghost_updates_q[{write_slot_q[lane], LANE_BITS'(unsigned'(lane))}] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    ghost_counts_ok = ghost_pending_q == '0;
    for (int unsigned elem = 0; elem < E; elem++) begin
      if (ghost_updates_q[elem] != {1'b0, ELEM_ROW[elem]}) begin
        ghost_counts_ok = 1'b0;
      end
    end
  end

  for (genvar lane = 0; lane < L; lane++) begin : g_order_assert
    `HK_ASSERT(ReadAfterWriteBack,
               read_kind[lane] != READ_NONE |-> !ghost_pending_q[read_elem[lane]])
    `HK_ASSERT(
        ReadInColumnOrder,
        read_kind[lane] != READ_NONE |-> ghost_updates_q[read_elem[lane]] == {1'b0, read_col[lane]})
  end
  `HK_ASSERT(EveryUpdateApplied, run_q && last_col && off_q == OFF_W'(SPLIT) |-> ghost_counts_ok)
`endif

  `HK_COVER(CholPivotClamp, pivot_take && !pivot_ok)

endmodule
