// Denominator collection and sorted Capon peak search, two angles per cycle.
module hk_spec_peaks
  import hk_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // DENOMINATORS
    input  logic                                  den_valid_i,
    input  f32_t [  HK_LANES-1:0]                 den_i,
    input  logic [HK_CHAIN_W-1:0]                 den_chain_i,
    input  logic                                  den_last_i,
    // PEAKS, HELD UNTIL THE NEXT LAST DENOMINATOR
    output logic                                  done_o,
    output logic [  HK_PEAKS-1:0]                 peak_valid_o,
    output logic [  HK_PEAKS-1:0][HK_ANGLE_W-1:0] peak_angle_o,
    output f32_t [  HK_PEAKS-1:0]                 peak_den_o,
    output logic                                  den_nan_o
);

  `include "hk_assert.svh"

  localparam int unsigned A = HK_ANGLES;
  localparam int unsigned C = HK_CHAINS;
  localparam int unsigned PAIRS = A / 2;
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned BANK_PAIRS = C / 2;  // angle pairs per lane bank
  localparam int unsigned ENTRY_W = $clog2(BANK_PAIRS);
  // scan length
  localparam int unsigned DONE_COUNT = PAIRS + 3;
  localparam int unsigned CNT_W = $clog2(DONE_COUNT + 1);

  // banks from upper pair bits
  if (HK_LANES < 2) begin : g_lanes_check
    $error("hk_spec_peaks: %0d lanes given, the denominator banks need at least two", HK_LANES);
  end
  if (A % 2 != 0) begin : g_size_check
    $error("hk_spec_peaks: the angle count must be even");
  end
  // power-of-two bank size
  if (C < 4 || (C & (C - 1)) != 0 || PAIRS != HK_LANES * BANK_PAIRS) begin : g_bank_check
    $error("hk_spec_peaks: chains per lane must be a power of two of at least 4");
  end

  // numeric order, -0 equals +0
  function automatic logic less(input f32_t x, input f32_t y);
    logic result;
    if (x[30:0] == 31'h0 && y[30:0] == 31'h0) begin
      result = 1'b0;
    end else if (x[31] != y[31]) begin
      result = x[31];
    end else begin
      result = x[31] ? (x[30:0] > y[30:0]) : (x[30:0] < y[30:0]);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // SCAN
  // ---------------------------------------------------------------------------
  logic              busy_q;
  logic [ CNT_W-1:0] cnt_q;
  logic              fetch;
  logic              shift;
  logic              evaluate;
  logic [PAIR_W-1:0] fetch_pair;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      cnt_q  <= '0;
    end else if (den_last_i) begin
      busy_q <= 1'b1;
      cnt_q  <= '0;
    end else if (busy_q) begin
      if (cnt_q == CNT_W'(DONE_COUNT)) begin
        busy_q <= 1'b0;
      end else begin
        cnt_q <= cnt_q + 1'b1;
      end
    end
  end

  assign fetch = busy_q && (cnt_q < CNT_W'(PAIRS));
  assign shift = busy_q && (cnt_q <= CNT_W'(PAIRS));
  assign evaluate = busy_q && (cnt_q != '0) && (cnt_q <= CNT_W'(PAIRS + 1));
  assign fetch_pair = PAIR_W'(cnt_q);
  assign done_o = busy_q && (cnt_q == CNT_W'(DONE_COUNT));

  // ---------------------------------------------------------------------------
  // DENOMINATOR STORE
  // ---------------------------------------------------------------------------
  // Angle l*C + c sits in lane bank l, entry c/2, in the even or odd file by
  // the parity of c, so one entry holds an angle pair. Each pair is read one
  // cycle ahead of its fetch, pair 0 in the cycle of the last denominator.
  logic                      read_en;
  logic [        PAIR_W-1:0] read_pair;
  logic [        PAIR_W-1:0] next_pair;
  logic [PAIR_W-ENTRY_W-1:0] read_bank_q;
  f32_t [      HK_LANES-1:0] even_rdata;
  f32_t [      HK_LANES-1:0] odd_rdata;
  f32_t                      fetch_even;
  f32_t                      fetch_odd;
  logic                      write_even;
  logic                      write_odd;

  assign next_pair = PAIR_W'(cnt_q) + 1'b1;
  assign read_en = den_last_i || (busy_q && cnt_q < CNT_W'(PAIRS - 1));
  assign read_pair = den_last_i ? '0 : next_pair;
  assign write_even = den_valid_i && !den_chain_i[0];
  assign write_odd = den_valid_i && den_chain_i[0];

  for (genvar lane = 0; lane < HK_LANES; lane++) begin : g_bank
    hk_ram_regfile #(
        .WIDTH($bits(f32_t)),
        .DEPTH(BANK_PAIRS)
    ) u_even (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (read_en),
        .raddr_i(read_pair[ENTRY_W-1:0]),
        .rdata_o(even_rdata[lane]),
        .we_i   (write_even),
        .waddr_i(den_chain_i[HK_CHAIN_W-1:1]),
        .wdata_i(den_i[lane])
    );

    hk_ram_regfile #(
        .WIDTH($bits(f32_t)),
        .DEPTH(BANK_PAIRS)
    ) u_odd (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (read_en),
        .raddr_i(read_pair[ENTRY_W-1:0]),
        .rdata_o(odd_rdata[lane]),
        .we_i   (write_odd),
        .waddr_i(den_chain_i[HK_CHAIN_W-1:1]),
        .wdata_i(den_i[lane])
    );
  end

  // The read of pair 0 meets the write of the last denominator, and the
  // file returns the old word, so a denominator written to the entry being
  // read is forwarded.
  logic forward_even_q;
  logic forward_odd_q;
  f32_t forward_q;
  logic forward_hit;

  assign forward_hit = den_chain_i[HK_CHAIN_W-1:1] == read_pair[ENTRY_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_even_q <= 1'b0;
      forward_odd_q  <= 1'b0;
    end else if (read_en) begin
      forward_even_q <= write_even && forward_hit;
      forward_odd_q  <= write_odd && forward_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_en) begin
      read_bank_q <= read_pair[PAIR_W-1:ENTRY_W];
      forward_q   <= den_i[read_pair[PAIR_W-1:ENTRY_W]];
    end
  end

  assign fetch_even = forward_even_q ? forward_q : even_rdata[read_bank_q];
  assign fetch_odd  = forward_odd_q ? forward_q : odd_rdata[read_bank_q];

  // The window holds angles 2p-2 to 2p+1 while pair p-1 is evaluated, so the
  // two centres 2p-1 and 2p see both neighbours. Angles outside the table are
  // marked absent, which counts like a NaN neighbour.
  f32_t [3:0]                 window_q;
  logic [3:0]                 present_q;
  logic [3:1][HK_ANGLE_W-1:0] angle_q;  // angles of window entries 1 to 3
  logic                       nan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
      angle_q <= '0;
      nan_q <= 1'b0;
    end else if (den_last_i) begin
      present_q <= '0;
      nan_q <= 1'b0;
    end else if (shift) begin
      present_q  <= {fetch, fetch, present_q[3:2]};
      angle_q[1] <= angle_q[3];
      angle_q[2] <= {fetch_pair, 1'b0};
      angle_q[3] <= {fetch_pair, 1'b1};
      if (fetch) begin
        nan_q <= nan_q || hk_f32_is_nan(fetch_even) || hk_f32_is_nan(fetch_odd);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift) begin
      window_q[1:0] <= window_q[3:2];
      window_q[2]   <= fetch_even;
      window_q[3]   <= fetch_odd;
    end
  end

  // ---------------------------------------------------------------------------
  // PEAK TEST
  // ---------------------------------------------------------------------------
  // at most one candidate
  logic [           3:0] usable;
  logic                  less_10;
  logic                  less_21;
  logic                  less_32;
  logic                  peak_left;
  logic                  peak_right;
  logic                  candidate_valid_q;
  logic [HK_ANGLE_W-1:0] candidate_angle_q;
  f32_t                  candidate_den_q;

  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      usable[i] = present_q[i] && !hk_f32_is_nan(window_q[i]);
    end
    less_10 = less(window_q[1], window_q[0]);
    less_21 = less(window_q[2], window_q[1]);
    less_32 = less(window_q[3], window_q[2]);
    // left neighbours must be strictly larger, right neighbours at least equal
    peak_left = usable[1] && (!usable[0] || less_10) && (!usable[2] || !less_21);
    peak_right = usable[2] && (!usable[1] || less_21) && (!usable[3] || !less_32);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q <= 1'b0;
    end else begin
      candidate_valid_q <= evaluate && (peak_left || peak_right);
    end
  end

  always_ff @(posedge clk_i) begin
    if (peak_right) begin
      candidate_angle_q <= angle_q[2];
      candidate_den_q   <= window_q[2];
    end else begin
      candidate_angle_q <= angle_q[1];
      candidate_den_q   <= window_q[1];
    end
  end

  // ---------------------------------------------------------------------------
  // SORTED INSERT
  // ---------------------------------------------------------------------------
  // Candidates arrive in ascending angle order, so an equal denominator stays
  // behind the entries already in the list.
  logic [HK_PEAKS-1:0]                 list_valid_q;
  logic [HK_PEAKS-1:0][HK_ANGLE_W-1:0] list_angle_q;
  f32_t [HK_PEAKS-1:0]                 list_den_q;
  logic [HK_PEAKS-1:0]                 ahead;
  logic [HK_PEAKS-1:0]                 ahead_prev;
  logic [HK_PEAKS-1:0]                 prev_valid;
  logic [HK_PEAKS-1:0][HK_ANGLE_W-1:0] prev_angle;
  f32_t [HK_PEAKS-1:0]                 prev_den;

  // shift behind insert
  always_comb begin
    for (int unsigned i = 0; i < HK_PEAKS; i++) begin
      ahead[i] = !list_valid_q[i] || less(candidate_den_q, list_den_q[i]);
    end
    ahead_prev = {ahead[HK_PEAKS-2:0], 1'b0};
    prev_valid = {list_valid_q[HK_PEAKS-2:0], 1'b0};
    prev_angle[HK_PEAKS-1:1] = list_angle_q[HK_PEAKS-2:0];
    prev_angle[0] = '0;
    prev_den[HK_PEAKS-1:1] = list_den_q[HK_PEAKS-2:0];
    prev_den[0] = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_q <= '0;
    end else if (den_last_i) begin
      list_valid_q <= '0;
    end else if (candidate_valid_q) begin
      for (int unsigned i = 0; i < HK_PEAKS; i++) begin
        if (ahead[i]) begin
          list_valid_q[i] <= ahead_prev[i] ? prev_valid[i] : 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (candidate_valid_q) begin
      for (int unsigned i = 0; i < HK_PEAKS; i++) begin
        if (ahead[i]) begin
          if (ahead_prev[i]) begin
            list_angle_q[i] <= prev_angle[i];
            list_den_q[i]   <= prev_den[i];
          end else begin
            list_angle_q[i] <= candidate_angle_q;
            list_den_q[i]   <= candidate_den_q;
          end
        end
      end
    end
  end

  assign peak_valid_o = list_valid_q;
  assign peak_angle_o = list_angle_q;
  assign peak_den_o = list_den_q;
  assign den_nan_o = nan_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(NoDenominatorWhileScanning, den_valid_i |-> !busy_q)
  `HK_ASSERT(LastIsValid, den_last_i |-> den_valid_i)
  `HK_ASSERT(OneCandidate, evaluate |-> !(peak_left && peak_right))
  `HK_ASSERT(DoneAfterScan, den_last_i |-> ##(DONE_COUNT+1) done_o)
  `HK_ASSERT(PairReadBeforeFetch, fetch |-> $past(read_en) && $past(read_pair) == fetch_pair)

  for (genvar i = 1; i < HK_PEAKS; i++) begin : g_list_assert
    `HK_ASSERT(ListPacked, list_valid_q[i] |-> list_valid_q[i-1])
    `HK_ASSERT(ListSorted,
               list_valid_q[i] |-> !less(
                   list_den_q[i], list_den_q[i-1]
               ) && (less(
                   list_den_q[i-1], list_den_q[i]
               ) || list_angle_q[i-1] < list_angle_q[i]))
  end
  for (genvar i = 0; i < HK_PEAKS; i++) begin : g_order_assert
    `HK_ASSERT(AscendingCandidates,
               candidate_valid_q && list_valid_q[i] |-> candidate_angle_q > list_angle_q[i])
  end

  `HK_COVER(SpecDenNan, done_o && den_nan_o)
  `HK_COVER(SpecFourPeaks, done_o && (&peak_valid_o))

endmodule
