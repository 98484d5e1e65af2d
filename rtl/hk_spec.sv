// Steering table, Capon peak search and peak power rescale.
module hk_spec
  import hk_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // TABLE ACCESS
    input  tab_req_t                    tab_i,
    output logic      [           31:0] tab_rdata_o,
    // STEERING READ FOR SUBSTITUTION
    input  logic                        steer_rd_en_i,
    input  logic                        steer_rd_sel_i,
    input  logic      [HK_STEER_AW-1:0] steer_rd_addr_i,
    output cf16_t     [   HK_LANES-1:0] steer_rdata_o,
    // DENOMINATORS
    input  logic                        den_valid_i,
    input  f32_t      [   HK_LANES-1:0] den_i,
    input  logic      [ HK_CHAIN_W-1:0] den_chain_i,
    input  logic                        den_last_i,
    // record uses part of context
    /* verilator lint_off UNUSEDSIGNAL */
    input  chol_ctx_t                   den_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // SPECIAL FUNCTIONS
    output sfu_req_t                    sfu_req_o,
    input  logic                        sfu_res_valid_i,
    input  f32_t                        sfu_res_i,
    // RESULT RECORD
    output logic                        res_valid_o,
    output result_t                     res_o
);

  `include "hk_assert.svh"

  localparam int unsigned BANK_W = $clog2(HK_LANES);
  localparam int unsigned PEAK_W = $clog2(HK_PEAKS);
  // The peak list is final LIST_READY cycles after the last denominator. In
  // the power phase that follows, peak i issues in cycle i+1, its reciprocal
  // returns HK_SFU_LAT cycles later and its power two cycles after that.
  localparam int unsigned LIST_READY = HK_ANGLES / 2 + 4;
  localparam int unsigned RESULT_FIRST = 1 + HK_SFU_LAT;
  localparam int unsigned POWER_FIRST = RESULT_FIRST + 2;
  localparam int unsigned RECORD = POWER_FIRST + HK_PEAKS;
  localparam int unsigned CNT_W = $clog2(RECORD + 1);

  // banks from upper index bits
  if (HK_LANES < 2) begin : g_lanes_check
    $error("hk_spec: %0d lanes given, the steering banks need at least two", HK_LANES);
  end
  if (HK_STEER_DEPTH != 2 ** HK_STEER_AW || HK_LANES != 2 ** BANK_W ||
      HK_STEER_WORDS != HK_LANES * HK_STEER_DEPTH) begin : g_table_check
    $error("hk_spec: steering banks must split the word index into bank and address");
  end
  if (LIST_READY + 1 + RECORD != HK_SPEC_CYCLES) begin : g_length_check
    $error("hk_spec: record timing differs from HK_SPEC_CYCLES");
  end

  // ---------------------------------------------------------------------------
  // STEERING TABLE
  // ---------------------------------------------------------------------------
  // Word a*M+i sits in bank floor(a/C) at address (a mod C)*M+i, so the bank is
  // the word index above the bank address. The address pins switch on
  // steer_rd_sel_i, and the write select leaves out the table valid, so that
  // every pin but the enables comes from registers without reset. A reset
  // must leave them as they are and drop only the enables.
  logic                      tab_hit;
  logic [  BANK_W-1:0]       tab_bank;
  logic [HK_LANES-1:0][31:0] bank_rdata;
  logic                      tab_read_q;
  logic [  BANK_W-1:0]       tab_bank_q;
  logic [        31:0]       tab_rdata_q;

  assign tab_hit  = tab_i.valid && (tab_i.sel == TAB_STEER);
  assign tab_bank = tab_i.addr[HK_STEER_AW+:BANK_W];

  for (genvar lane = 0; lane < HK_LANES; lane++) begin : g_bank
    localparam int unsigned BANK = lane;

    hk_ram_1p #(
        .WIDTH(32),
        .DEPTH(HK_STEER_DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (steer_rd_en_i || (tab_hit && tab_bank == BANK_W'(BANK))),
        .we_i   (tab_i.write && tab_i.sel == TAB_STEER && !steer_rd_sel_i),
        .addr_i (steer_rd_sel_i ? steer_rd_addr_i : tab_i.addr[HK_STEER_AW-1:0]),
        .wdata_i(tab_i.wdata),
        .rdata_o(bank_rdata[lane])
    );

    assign steer_rdata_o[lane] = bank_rdata[lane];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tab_read_q  <= 1'b0;
      tab_bank_q  <= '0;
      tab_rdata_q <= '0;
    end else begin
      tab_read_q <= tab_hit && !tab_i.write;
      if (tab_hit && !tab_i.write) begin
        tab_bank_q <= tab_bank;
      end
      if (tab_read_q) begin
        tab_rdata_q <= bank_rdata[tab_bank_q];
      end
    end
  end

  assign tab_rdata_o = tab_rdata_q;

  // ---------------------------------------------------------------------------
  // PEAK SEARCH
  // ---------------------------------------------------------------------------
  logic                                list_done;
  logic [HK_PEAKS-1:0]                 peak_valid;
  logic [HK_PEAKS-1:0][HK_ANGLE_W-1:0] peak_angle;
  f32_t [HK_PEAKS-1:0]                 peak_den;
  logic                                den_nan;

  hk_spec_peaks u_peaks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .den_valid_i (den_valid_i),
      .den_i       (den_i),
      .den_chain_i (den_chain_i),
      .den_last_i  (den_last_i),
      .done_o      (list_done),
      .peak_valid_o(peak_valid),
      .peak_angle_o(peak_angle),
      .peak_den_o  (peak_den),
      .den_nan_o   (den_nan)
  );

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  spec_state_e                 state_q;
  logic        [    CNT_W-1:0] cnt_q;
  logic        [ HK_TAG_W-1:0] tag_q;
  logic        [HK_CELL_W-1:0] cell_q;
  logic        [          7:0] flags_q;
  logic signed [ HK_EXP_W-1:0] scale_exp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SPEC_IDLE;
      cnt_q   <= '0;
    end else begin
      unique case (state_q)
        SPEC_IDLE, SPEC_COLLECT: begin
          if (den_last_i) begin
            state_q <= SPEC_SEARCH;
          end else if (den_valid_i) begin
            state_q <= SPEC_COLLECT;
          end
        end
        SPEC_SEARCH: begin
          if (list_done) begin
            state_q <= SPEC_POWER;
            cnt_q   <= '0;
          end
        end
        SPEC_POWER: begin
          if (cnt_q == CNT_W'(RECORD)) begin
            state_q <= SPEC_IDLE;
          end else begin
            cnt_q <= cnt_q + 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
      cell_q <= '0;
      flags_q <= '0;
      scale_exp_q <= '0;
    end else if (den_last_i) begin
      tag_q <= den_ctx_i.req.tag;
      cell_q <= den_ctx_i.req.cell_idx;
      flags_q <= den_ctx_i.req.flags[7:0];
      scale_exp_q <= den_ctx_i.scale_exp;
    end
  end

  // ---------------------------------------------------------------------------
  // RECIPROCALS
  // ---------------------------------------------------------------------------
  // Slots keep their cycles whether or not the list fills them, and an empty
  // slot issues nothing.
  logic     [PEAK_W-1:0] issue_slot;
  sfu_req_t              sfu_req_q;

  assign issue_slot = PEAK_W'(cnt_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sfu_req_q <= '0;
    end else if ((state_q == SPEC_POWER) && (cnt_q < CNT_W'(HK_PEAKS))) begin
      sfu_req_q.valid <= peak_valid[issue_slot];
      sfu_req_q.op <= SFU_RECIP;
      sfu_req_q.x <= peak_den[issue_slot];
    end else begin
      sfu_req_q.valid <= 1'b0;
    end
  end

  assign sfu_req_o = sfu_req_q;

  // ---------------------------------------------------------------------------
  // EXPONENT RESCALE
  // ---------------------------------------------------------------------------
  // rounds only below normal range
  typedef logic signed [HK_EXP_W-1:0] exp_t;

  localparam int unsigned SIG_W = 24;
  localparam int unsigned LZC_W = $clog2(SIG_W + 3);

  logic [         7:0] recip_exp;
  logic [   SIG_W-1:0] recip_sig;
  logic [   LZC_W-1:0] recip_lzc;
  logic [   SIG_W+1:0] scale_mag_q;
  logic [   LZC_W-1:0] scale_lzc_q;
  exp_t                scale_norm_q;
  logic                scale_sign_q;
  logic                scale_nan_q;
  logic                scale_inf_q;
  logic                scale_zero_q;
  f32_t                power;
  f32_t [HK_PEAKS-1:0] power_q;

  always_comb begin
    recip_exp = (sfu_res_i[30:23] == 8'h00) ? 8'h01 : sfu_res_i[30:23];
    recip_sig = {sfu_res_i[30:23] != 8'h00, sfu_res_i[22:0]};
    recip_lzc = LZC_W'(SIG_W);
    for (int unsigned bit_index = 0; bit_index < SIG_W; bit_index++) begin
      if (recip_sig[bit_index]) begin
        recip_lzc = LZC_W'(SIG_W - 1 - bit_index);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    scale_mag_q  <= {recip_sig, 2'b00};
    scale_lzc_q  <= recip_lzc;
    scale_norm_q <= exp_t'(recip_exp) - exp_t'(recip_lzc) + scale_exp_q;
    scale_sign_q <= sfu_res_i[31];
    scale_nan_q  <= hk_f32_is_nan(sfu_res_i);
    scale_inf_q  <= (sfu_res_i[30:23] == 8'hff) && (sfu_res_i[22:0] == 23'h0);
    scale_zero_q <= (sfu_res_i[30:0] == 31'h0);
  end

  hk_fp_round #(
      .WIDTH(SIG_W + 2)
  ) u_round (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .sign_i  (scale_sign_q),
      .mag_i   (scale_mag_q),
      .lzc_i   (scale_lzc_q),
      .exp_i   (scale_norm_q),
      .nan_i   (scale_nan_q),
      .inf_i   (scale_inf_q),
      .zero_i  (scale_zero_q),
      .result_o(power)
  );

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < HK_PEAKS; i++) begin
      if (state_q == SPEC_POWER && cnt_q == CNT_W'(POWER_FIRST + i)) begin
        power_q[i] <= power;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RESULT RECORD
  // ---------------------------------------------------------------------------
  localparam req_flags_t DEN_NAN_FLAG = '{den_nan: 1'b1, default: '0};

  logic [7:0] count;

  always_comb begin
    count = '0;
    for (int unsigned i = 0; i < HK_PEAKS; i++) begin
      count = count + 8'(peak_valid[i]);
    end
    res_o.tag = tag_q;
    res_o.cell_idx = cell_q;
    res_o.flags = flags_q | (den_nan ? DEN_NAN_FLAG[7:0] : 8'h00);
    res_o.count = count;
    res_o.scale_exp = scale_exp_q;
    for (int unsigned i = 0; i < HK_PEAKS; i++) begin
      res_o.angle[i] = peak_valid[i] ? 16'(peak_angle[i]) : HK_NO_ANGLE;
      res_o.power[i] = peak_valid[i] ? power_q[i] : 32'h0;
    end
  end

  assign res_valid_o = (state_q == SPEC_POWER) && (cnt_q == CNT_W'(RECORD));

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(TableAndSteerApart, !(tab_hit && steer_rd_en_i))
  `HK_ASSERT(SteerReadSelected, steer_rd_en_i |-> steer_rd_sel_i)
  `HK_ASSERT(TableNotSelected, tab_hit |-> !steer_rd_sel_i)
  `HK_ASSERT(TableIndexInRange, tab_hit |-> 32'(tab_i.addr) < HK_STEER_WORDS)
  `HK_ASSERT(DenominatorsWhenIdle, den_valid_i |-> state_q == SPEC_IDLE || state_q == SPEC_COLLECT)
  `HK_ASSERT(RecordTiming, den_last_i |-> ##(HK_SPEC_CYCLES) res_valid_o)
  `HK_ASSERT(SearchEndsInTime, den_last_i |-> ##(LIST_READY) list_done)

`ifndef SYNTHESIS
  // one reciprocal per issued slot
  logic recip_due;

  assign recip_due = (state_q == SPEC_POWER) && (cnt_q >= CNT_W'(RESULT_FIRST)) &&
      (cnt_q < CNT_W'(RESULT_FIRST + HK_PEAKS)) && peak_valid[PEAK_W'(cnt_q-CNT_W'(RESULT_FIRST))];

  `HK_ASSERT(RecipResult, sfu_res_valid_i == recip_due)

  // every chain exactly once
  logic [HK_CHAINS-1:0] chains_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chains_seen_q <= '0;
    end else if (den_last_i) begin
      chains_seen_q <= '0;
    end else if (den_valid_i) begin
      chains_seen_q[den_chain_i] <= 1'b1;
    end
  end

  `HK_ASSERT(ChainOnce, den_valid_i |-> !chains_seen_q[den_chain_i])
  `HK_ASSERT(
      AllChainsBeforeLast,
      den_last_i |-> (chains_seen_q | ({{(HK_CHAINS - 1) {1'b0}}, 1'b1} << den_chain_i)) == '1)
`endif

endmodule
