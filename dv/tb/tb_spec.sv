module tb_spec;
  import hk_pkg::*;

  localparam int unsigned A = HK_ANGLES;
  localparam int unsigned L = HK_LANES;
  localparam int unsigned C = HK_CHAINS;
  localparam int unsigned WORDS = HK_STEER_WORDS;
  localparam int unsigned DEPTH = HK_STEER_DEPTH;
  localparam int unsigned MAX_CASES = 64;
  localparam int unsigned RESET_CASE = 5;  // interrupted by a reset, then run again
  localparam int unsigned WATCHDOG = 40 * WORDS + MAX_CASES * (HK_SPEC_CYCLES + C + 40) + 2000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                        clk;
  logic                        rst_n;
  tab_req_t                    tab;
  logic      [           31:0] tab_rdata;
  logic                        steer_rd_en;
  logic                        steer_rd_sel;
  logic      [HK_STEER_AW-1:0] steer_rd_addr;
  cf16_t     [          L-1:0] steer_rdata;
  logic                        den_valid;
  f32_t      [          L-1:0] den;
  logic      [ HK_CHAIN_W-1:0] den_chain;
  logic                        den_last;
  chol_ctx_t                   den_ctx;
  sfu_req_t                    sfu_req;
  logic                        sfu_res_valid;
  f32_t                        sfu_res;
  logic                        res_valid;
  result_t                     res;

  hk_spec u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tab_i          (tab),
      .tab_rdata_o    (tab_rdata),
      .steer_rd_en_i  (steer_rd_en),
      .steer_rd_sel_i (steer_rd_sel),
      .steer_rd_addr_i(steer_rd_addr),
      .steer_rdata_o  (steer_rdata),
      .den_valid_i    (den_valid),
      .den_i          (den),
      .den_chain_i    (den_chain),
      .den_last_i     (den_last),
      .den_ctx_i      (den_ctx),
      .sfu_req_o      (sfu_req),
      .sfu_res_valid_i(sfu_res_valid),
      .sfu_res_i      (sfu_res),
      .res_valid_o    (res_valid),
      .res_o          (res)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;
  int unsigned checks;
  int unsigned cycle;

  function automatic void fail(input string text);
    errors++;
    if (errors < 30) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // CASES
  // ---------------------------------------------------------------------------
  int unsigned        case_count;
  string              case_name     [MAX_CASES];
  int                 case_exp      [MAX_CASES];
  logic        [ 7:0] case_flags    [MAX_CASES];
  logic        [15:0] case_tag      [MAX_CASES];
  logic        [15:0] case_cell     [MAX_CASES];
  int                 case_order    [MAX_CASES];
  f32_t               case_d        [MAX_CASES] [       A];
  f32_t               case_recip    [MAX_CASES] [       A];
  int unsigned        case_peaks    [MAX_CASES];
  logic        [ 7:0] case_flags_out[MAX_CASES];
  logic        [15:0] case_angle    [MAX_CASES] [HK_PEAKS];
  f32_t               case_power    [MAX_CASES] [HK_PEAKS];

  task automatic load_cases();
    string path;
    int fd;
    int got;
    int index;
    int exponent;
    int order;
    logic [31:0] word0;
    logic [31:0] word1;
    logic [31:0] word2;
    logic [31:0] word3;
    string name;
    if (!$value$plusargs("spec_vectors=%s", path)) begin
      $display("TEST FAILED: no +spec_vectors plusarg");
      $fatal(1);
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $fatal(1);
    end
    got = $fscanf(fd, "%d\n", case_count);
    if (got != 1 || case_count == 0 || case_count > MAX_CASES) begin
      $display("TEST FAILED: bad case count in %s", path);
      $fatal(1);
    end
    for (int unsigned c = 0; c < case_count; c++) begin
      got =
          $fscanf(fd, "%d %d %h %h %h %d %s\n", index, exponent, word0, word1, word2, order, name);
      if (got != 7 || index != int'(c)) begin
        $display("TEST FAILED: bad case header %0d", c);
        $fatal(1);
      end
      case_exp[c]   = exponent;
      case_flags[c] = word0[7:0];
      case_tag[c]   = word1[15:0];
      case_cell[c]  = word2[15:0];
      case_order[c] = order;
      case_name[c]  = name;
      for (int unsigned a = 0; a < A; a++) begin
        got = $fscanf(fd, "%h %h\n", word0, word1);
        if (got != 2) begin
          $display("TEST FAILED: short denominators in case %0d", c);
          $fatal(1);
        end
        case_d[c][a] = word0;
        case_recip[c][a] = word1;
      end
      got = $fscanf(fd, "%h %h", word0, word1);
      if (got != 2) begin
        $display("TEST FAILED: short record in case %0d", c);
        $fatal(1);
      end
      case_peaks[c] = word0;
      case_flags_out[c] = word1[7:0];
      for (int unsigned i = 0; i < HK_PEAKS; i++) begin
        got = $fscanf(fd, "%h %h", word2, word3);
        if (got != 2) begin
          $display("TEST FAILED: short peak list in case %0d", c);
          $fatal(1);
        end
        case_angle[c][i] = word2[15:0];
        case_power[c][i] = word3;
      end
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // SPECIAL-FUNCTION STAND-IN
  // ---------------------------------------------------------------------------
  // The reciprocal of every denominator comes with the case, computed exactly.
  logic        [HK_SFU_LAT-1:0] sfu_valid_q;
  f32_t                         sfu_value_q [HK_SFU_LAT];
  int                           cur_case;
  int unsigned                  last_cycle;
  int unsigned                  sfu_issues;
  int                           sfu_offset;

  assign sfu_res_valid = sfu_valid_q[HK_SFU_LAT-1];
  assign sfu_res = sfu_value_q[HK_SFU_LAT-1];

  function automatic f32_t recip_lookup(input f32_t x);
    for (int unsigned a = 0; a < A; a++) begin
      if (case_d[cur_case][a] == x) return case_recip[cur_case][a];
    end
    fail($sformatf("reciprocal of %08h, which is no denominator of the case", x));
    return '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sfu_valid_q <= '0;
    end else begin
      sfu_valid_q <= {sfu_valid_q[HK_SFU_LAT-2:0], sfu_req.valid};
      for (int unsigned i = 1; i < HK_SFU_LAT; i++) sfu_value_q[i] <= sfu_value_q[i-1];
      if (sfu_req.valid) begin
        checks++;
        if (sfu_req.op != SFU_RECIP) fail("special-function request is no reciprocal");
        sfu_value_q[0] <= recip_lookup(sfu_req.x);
        // the n-th reciprocal of a request issues at one fixed offset plus n
        if (sfu_offset < 0) begin
          sfu_offset = int'(cycle - last_cycle - sfu_issues);
        end else if (int'(cycle - last_cycle - sfu_issues) != sfu_offset) begin
          fail($sformatf(
               "reciprocal %0d issued %0d cycles after the last denominator",
               sfu_issues,
               cycle - last_cycle
               ));
        end
        sfu_issues++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STEERING TABLE
  // ---------------------------------------------------------------------------
  logic [31:0] table_model[WORDS];

  task automatic idle_inputs();
    tab = '0;
    steer_rd_en = 1'b0;
    steer_rd_sel = 1'b0;
    steer_rd_addr = '0;
  endtask

  task automatic table_read(input int unsigned word, input bit expect_held);
    logic [31:0] previous;
    previous = tab_rdata;
    tab = '0;
    tab.valid = 1'b1;
    tab.sel = TAB_STEER;
    tab.addr = HK_TAB_ADDR_W'(word);
    @(negedge clk);
    idle_inputs();
    checks++;
    if (expect_held && tab_rdata != previous) fail("table read data changed previous its latency");
    @(negedge clk);
    checks++;
    if (tab_rdata != table_model[word]) begin
      fail($sformatf("table word %0d reads %08h, expected %08h", word, tab_rdata, table_model[word]
           ));
    end
  endtask

  task automatic table_test();
    logic [31:0] held;
    int unsigned addr;
    // write every word, with gaps
    for (int unsigned w = 0; w < WORDS; w++) begin
      tab = '0;
      tab.valid = 1'b1;
      tab.write = 1'b1;
      tab.sel = TAB_STEER;
      tab.addr = HK_TAB_ADDR_W'(w);
      tab.wdata = $urandom();
      table_model[w] = tab.wdata;
      @(negedge clk);
      idle_inputs();
      if ($urandom_range(0, 3) == 0) @(negedge clk);
    end
    // a calibration access must not reach the steering table
    tab = '0;
    tab.valid = 1'b1;
    tab.write = 1'b1;
    tab.sel = TAB_CAL;
    tab.addr = '0;
    tab.wdata = ~table_model[0];
    @(negedge clk);
    idle_inputs();
    // read back, checking the latency and the hold
    for (int unsigned i = 0; i < 64; i++) begin
      table_read($urandom_range(0, WORDS - 1), i > 0);
      held = tab_rdata;
      repeat ($urandom_range(
          0, 3
      )) begin
        @(negedge clk);
        checks++;
        if (tab_rdata != held) fail("table read data not held");
      end
    end
    table_read(0, 1'b1);
    table_read(WORDS - 1, 1'b1);
    // steering reads: one address of every bank, data in the next cycle
    for (int unsigned i = 0; i < 64; i++) begin
      addr = $urandom_range(0, DEPTH - 1);
      steer_rd_en = 1'b1;
      steer_rd_sel = 1'b1;
      steer_rd_addr = HK_STEER_AW'(addr);
      @(negedge clk);
      idle_inputs();
      for (int unsigned lane = 0; lane < L; lane++) begin
        checks++;
        if (steer_rdata[lane] != table_model[lane*DEPTH+addr]) begin
          fail($sformatf(
               "steering read bank %0d address %0d gives %08h, expected %08h",
               lane,
               addr,
               steer_rdata[lane],
               table_model[lane*DEPTH+addr]
               ));
        end
      end
      if ($urandom_range(0, 2) == 0) @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // DENOMINATORS AND RECORDS
  // ---------------------------------------------------------------------------
  int unsigned records;
  bit reset_mid_search;  // a record was due when rst_n fell
  int unsigned expect_cycle;
  bit          expect_record;

  task automatic present_case(input int unsigned c);
    int unsigned order[C];
    int unsigned pick;
    int unsigned swap;
    for (int unsigned i = 0; i < C; i++) order[i] = i;
    if (case_order[c] != 0) begin
      for (int unsigned i = C - 1; i > 0; i--) begin
        pick = $urandom_range(0, i);
        swap = order[i];
        order[i] = order[pick];
        order[pick] = swap;
      end
    end
    cur_case   = c;
    sfu_issues = 0;
    for (int unsigned i = 0; i < C; i++) begin
      den_valid = 1'b1;
      den_chain = HK_CHAIN_W'(order[i]);
      for (int unsigned lane = 0; lane < L; lane++) begin
        den[lane] = case_d[c][lane*C+order[i]];
      end
      den_last = (i == C - 1);
      den_ctx = {$urandom(), $urandom(), $urandom(), $urandom()};
      den_ctx.req.tag = case_tag[c];
      den_ctx.req.cell_idx = case_cell[c];
      den_ctx.req.flags[7:0] = case_flags[c];
      den_ctx.scale_exp = HK_EXP_W'(case_exp[c]);
      if (i == C - 1) begin
        last_cycle = cycle;
        expect_cycle = cycle + HK_SPEC_CYCLES;
        expect_record = 1'b1;
      end
      @(negedge clk);
    end
    den_valid = 1'b0;
    den_last = 1'b0;
    den = '0;
  endtask

  always @(negedge clk) begin
    if (rst_n && res_valid) begin
      checks++;
      records++;
      if (!expect_record) begin
        fail("record without a request");
      end else begin
        expect_record = 1'b0;
        if (cycle != expect_cycle) begin
          fail($sformatf(
               "record %0d cycles after the last denominator, expected %0d",
               cycle - last_cycle,
               HK_SPEC_CYCLES
               ));
        end
        if (sfu_issues != case_peaks[cur_case]) begin
          fail($sformatf(
               "case %s: %0d reciprocals for %0d peaks",
               case_name[cur_case],
               sfu_issues,
               case_peaks[cur_case]
               ));
        end
        if (res.tag != case_tag[cur_case] || res.cell_idx != case_cell[cur_case] ||
            res.scale_exp != HK_EXP_W'(case_exp[cur_case])) begin
          fail($sformatf("case %s: record context fields differ", case_name[cur_case]));
        end
        if (res.flags != case_flags_out[cur_case] || res.count != 8'(case_peaks[cur_case])) begin
          fail($sformatf(
               "case %s: flags %02h count %0d, expected %02h and %0d",
               case_name[cur_case],
               res.flags,
               res.count,
               case_flags_out[cur_case],
               case_peaks[cur_case]
               ));
        end
        for (int unsigned i = 0; i < HK_PEAKS; i++) begin
          if (res.angle[i] != case_angle[cur_case][i] ||
              res.power[i] != case_power[cur_case][i]) begin
            fail($sformatf(
                 "case %s peak %0d: angle %0d power %08h, expected %0d and %08h",
                 case_name[cur_case],
                 i,
                 res.angle[i],
                 res.power[i],
                 case_angle[cur_case][i],
                 case_power[cur_case][i]
                 ));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned word;
    errors = 0;
    checks = 0;
    cycle = 0;
    records = 0;
    expect_record = 1'b0;
    reset_mid_search = 1'b0;
    sfu_offset = -1;
    cur_case = 0;
    idle_inputs();
    den_valid = 1'b0;
    den_last = 1'b0;
    den_chain = '0;
    den = '0;
    den_ctx = '0;
    // a falling edge ahead of the first clock edge resets every flop
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    load_cases();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    table_test();

    for (int unsigned c = 0; c < case_count; c++) begin
      repeat ($urandom_range(0, 4)) @(negedge clk);
      present_case(c);
      if (c == RESET_CASE) begin
        // reset in mid-search, then a table read and the same case at once
        repeat ($urandom_range(1, HK_SPEC_CYCLES - 4)) @(negedge clk);
        reset_mid_search = expect_record;
        rst_n = 1'b0;
        expect_record = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        word  = $urandom_range(0, WORDS - 1);
        fork
          table_read(word, 1'b0);
          present_case(c);
        join
      end
      wait (!expect_record);
      @(negedge clk);
    end
    repeat (HK_SFU_LAT + 4) @(negedge clk);

    checks++;
    if (records != case_count) fail($sformatf("%0d records for %0d cases", records, case_count));
    if (!reset_mid_search) fail("no reset fell in mid-search");
    $display("MEASURED hk_spec record %0d cycles after the last denominator, reciprocals from %0d",
             HK_SPEC_CYCLES, sfu_offset);
    $display("cases %0d, records %0d, checks %0d, errors %0d", case_count, records, checks, errors);
    if (errors != 0 || checks == 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

endmodule

// Proof properties of the spectrum unit, checked in simulation too. The
// testbench presents chains in random order, with a changing context and
// closer than one lane occupancy, which the unit allows but hk_chol never
// does, so the Cholesky side's burst rules are not asserted here.
bind hk_spec fv_spec_check #(
    .CHECK_ENV(1'b0)
) u_fv_spec_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .den_valid_i(den_valid_i),
    .den_chain_i(den_chain_i),
    .den_last_i (den_last_i),
    .den_ctx_i  (den_ctx_i),
    .res_valid_i(res_valid_o),
    .res_i      (res_o)
);
