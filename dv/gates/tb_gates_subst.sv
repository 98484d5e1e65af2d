// Gate-level test of the synthesized hk_chol_subst and its z files, started from unknown state.
`timescale 1ps / 1ps
module tb_gates_subst;

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  // Icarus cannot read hk_pkg, so the sizes and packed layouts the bench
  // needs are repeated from it here, at HK_LAYOUT_LANES=4 and
  // HK_LAYOUT_ANGLES=64. Each slice keeps the 16 chains of production.
  localparam int unsigned LANES = 4;
  localparam int unsigned ANGLES = 64;
  localparam int unsigned CHAINS = ANGLES / LANES;
  localparam int unsigned SUB_LEN = 16;
  localparam int unsigned UPPER = SUB_LEN * (SUB_LEN - 1) / 2;
  localparam int unsigned SUB_STEPS = UPPER + 2 * SUB_LEN;
  localparam int unsigned PERIOD = CHAINS;  // one issue per chain and step
  localparam int unsigned LANE_STAGES = 6;
  localparam int unsigned SUB_ISSUE = SUB_STEPS * PERIOD;
  localparam int unsigned SUB_CYCLES = SUB_ISSUE + LANE_STAGES + 2;
  localparam int unsigned TRACE = ANGLES * SUB_STEPS;
  localparam int unsigned FACTOR_AW = 7;
  localparam int unsigned STEER_AW = 8;
  localparam int unsigned CHAIN_W = 4;

  // hk_chol starts the substitution three cycles before its first issue
  localparam int unsigned ISSUE_AFTER_START = 3;
  // first and last cycle after the start with a denominator
  localparam int unsigned DEN_FIRST = ISSUE_AFTER_START + SUB_CYCLES - CHAINS + 1;
  localparam int unsigned DEN_LAST = ISSUE_AFTER_START + SUB_CYCLES;

  localparam int unsigned OP_W = 143;  // lane_op_t
  localparam int unsigned RES_W = 78;  // lane_res_t
  localparam int unsigned DEST_W = 10;
  localparam logic [2:0] LOP_NMACC = 3'd2;
  localparam logic [2:0] LOP_SQMAG = 3'd3;
  localparam logic [2:0] LOP_SCALE2 = 3'd5;
  localparam logic OWN_COV = 1'b0;
  localparam logic OWN_CHOL = 1'b1;
  localparam int unsigned MODEL_INVALID = 1;  // status bits of the model
  localparam int unsigned MODEL_NAN = 2;

  localparam int unsigned HALF_PERIOD = 1250;  // 400 MHz in picoseconds
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned MAX_CASES = 64;
  localparam int unsigned RESET_CASE = 5;  // cut by a reset, then run again
  localparam int unsigned WATCHDOG = 100_000;

  `include "tb_gates_unit.svh"

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  logic                   start = 1'b0;
  wire                    lanes_release;
  logic [ SUB_LEN*32-1:0] pivot = 'x;
  wire                    factor_re;
  wire  [  FACTOR_AW-1:0] factor_raddr;
  logic [           31:0] factor_rdata = 'x;
  wire                    steer_rd_en;
  wire                    steer_rd_sel;
  wire  [   STEER_AW-1:0] steer_rd_addr;
  logic [   LANES*32-1:0] steer_rdata = 'x;
  wire  [ LANES*OP_W-1:0] lane_op_bus;
  logic [LANES*RES_W-1:0] lane_res_bus = 'x;
  wire                    den_valid;
  wire  [   LANES*32-1:0] den_bus;
  wire  [    CHAIN_W-1:0] den_chain;
  wire                    den_last;
  wire  [       OP_W-1:0] lane_op           [LANES];
  wire  [           31:0] den               [LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_op[lane] = lane_op_bus[OP_W*lane+:OP_W];
    assign den[lane] = den_bus[32*lane+:32];
  end

  // ---------------------------------------------------------------------------
  // NETLIST
  // ---------------------------------------------------------------------------
  hk_chol_subst u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (start),
      .release_o      (lanes_release),
      .pivot_i        (pivot),
      .factor_re_o    (factor_re),
      .factor_raddr_o (factor_raddr),
      .factor_rdata_i (factor_rdata),
      .steer_rd_en_o  (steer_rd_en),
      .steer_rd_sel_o (steer_rd_sel),
      .steer_rd_addr_o(steer_rd_addr),
      .steer_rdata_i  (steer_rdata),
      .lane_op_o      (lane_op_bus),
      .lane_res_i     (lane_res_bus),
      .den_valid_o    (den_valid),
      .den_o          (den_bus),
      .den_chain_o    (den_chain),
      .den_last_o     (den_last)
  );

  // ---------------------------------------------------------------------------
  // CONTROL OUTPUTS
  // ---------------------------------------------------------------------------
  wire [LANES+5:0] control;

  assign control[5:0] = {lanes_release, factor_re, steer_rd_sel, steer_rd_en, den_valid, den_last};
  for (genvar lane = 0; lane < LANES; lane++) begin : g_control
    assign control[6+lane] = lane_op_bus[OP_W*lane+OP_W-1];
  end

  always @(negedge clk) begin
    if (powered) begin
      if (control_sample(^{control, den_chain} === 1'bx, control !== '0)) begin
        $display("ERROR cycle %0d: control outputs %b, den_chain_o %b", cycle, control, den_chain);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CASE DATA
  // ---------------------------------------------------------------------------
  // One case at a time from the file: the pivot pairs, the factor entries in
  // the order of the steps, the steering words, the model's lane steps of
  // every angle and the denominators.
  int                 vector_file;
  int unsigned        case_count = 0;
  string              case_name;
  logic        [31:0] case_pair      [       SUB_LEN];
  logic        [31:0] case_upper     [         UPPER];
  logic        [31:0] case_steer     [ANGLES*SUB_LEN];
  logic        [ 2:0] trace_opc      [         TRACE];
  logic        [31:0] trace_x        [         TRACE];
  logic        [31:0] trace_y        [         TRACE];
  logic        [63:0] trace_e        [         TRACE];
  logic        [63:0] trace_result   [         TRACE];
  logic        [ 1:0] trace_status   [         TRACE];
  logic        [31:0] case_den       [        ANGLES];

  task automatic open_vectors(input string path);
    int got;
    int unsigned lanes;
    int unsigned angles;
    int unsigned sub_len;
    vector_file = $fopen(path, "r");
    if (vector_file == 0) begin
      check(1'b0, $sformatf("cannot open vector file %s", path));
      return;
    end
    got = $fscanf(vector_file, "%d %d %d %d\n", lanes, angles, sub_len, case_count);
    if (got != 4 || lanes != LANES || angles != ANGLES || sub_len != SUB_LEN ||
        case_count == 0 || case_count > MAX_CASES) begin
      check(1'b0, $sformatf("vector file %s does not match the bench", path));
      case_count = 0;
    end
  endtask

  function automatic bit load_case(input int unsigned c);
    int got;
    int index;
    int opc;
    int status;
    bit ok;
    got = $fscanf(vector_file, " case %d %s", index, case_name);
    if (got != 2 || index != int'(c)) begin
      check(1'b0, $sformatf("bad header of case %0d", c));
      return 1'b0;
    end
    ok = 1'b1;
    for (int unsigned i = 0; i < SUB_LEN; i++) ok &= $fscanf(vector_file, "%h", case_pair[i]) == 1;
    for (int unsigned u = 0; u < UPPER; u++) ok &= $fscanf(vector_file, "%h", case_upper[u]) == 1;
    for (int unsigned w = 0; w < ANGLES * SUB_LEN; w++) begin
      ok &= $fscanf(vector_file, "%h", case_steer[w]) == 1;
    end
    for (int unsigned t = 0; t < TRACE; t++) begin
      got = $fscanf(
          vector_file,
          "%d %h %h %h %h %d",
          opc,
          trace_x[t],
          trace_y[t],
          trace_e[t],
          trace_result[t],
          status
      );
      ok &= got == 6;
      trace_opc[t] = 3'(opc);
      trace_status[t] = {(status & MODEL_INVALID) != 0, (status & MODEL_NAN) != 0};
    end
    for (int unsigned a = 0; a < ANGLES; a++) ok &= $fscanf(vector_file, "%h", case_den[a]) == 1;
    check(ok, $sformatf("case %0d %s ends early", c, case_name));
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // SCHEDULE
  // ---------------------------------------------------------------------------
  // Step s of chain c issues at start + 3 + s * PERIOD + c on every lane,
  // its operands are read two cycles ahead, its result is due LANE_STAGES
  // later, and the denominators leave one chain a cycle at the end.
  logic            running = 1'b0;  // between a start and its last denominator
  longint unsigned start_cycle = 0;

  function automatic longint issue_index(input longint unsigned at);
    return longint'(at) - longint'(start_cycle) - longint'(ISSUE_AFTER_START);
  endfunction

  // Row i takes i updates, its scale and its magnitude. Its first step reads
  // the steering word.
  function automatic int unsigned step_row(input int unsigned step);
    int unsigned row;
    int unsigned base;
    row  = 0;
    base = 0;
    while (base + row + 2 <= step) begin
      base += row + 2;
      row++;
    end
    return row;
  endfunction

  function automatic bit first_step(input int unsigned step);
    int unsigned row;
    row = step_row(step);
    return step == row * (row + 3) / 2;
  endfunction

  // ---------------------------------------------------------------------------
  // FACTOR STORE AND STEERING TABLE
  // ---------------------------------------------------------------------------
  // The factor entry comes in the cycle after its read and holds, as from
  // hk_chol's store. The steering banks answer in the cycle after a read and
  // give unknown data otherwise, as the macro does after a host write.
  int unsigned factor_reads = 0;
  int unsigned steer_reads = 0;

  always @(posedge clk) begin
    if (factor_re === 1'b1) begin
      factor_rdata <= (factor_raddr < UPPER) ? case_upper[factor_raddr] : 'x;
      factor_reads++;
    end else if (factor_re !== 1'b0) begin
      factor_rdata <= 'x;
    end
    if (steer_rd_en === 1'b1) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        steer_rdata[32*lane+:32] <=
            case_steer[(lane * CHAINS + steer_rd_addr / SUB_LEN) * SUB_LEN + steer_rd_addr % SUB_LEN];
      end
      steer_reads++;
    end else begin
      steer_rdata <= 'x;
    end
  end

  // ---------------------------------------------------------------------------
  // LANE STAND-IN
  // ---------------------------------------------------------------------------
  // Each operation is compared with the model's step of its angle and slot.
  // Only an exact match gets the model's result back, LANE_STAGES cycles
  // later with the operation's own destination, and anything else gets
  // unknown data. Cycles without an own result carry results of the other
  // owner, half of them with a destination that the unit has just used.
  logic [RES_W-1:0] result_next[LANES];
  logic [RES_W-1:0] result_pipe[LANE_STAGES-1][LANES];  // the last stage is the port
  logic [DEST_W-1:0] last_dest[LANES];
  int unsigned lane_ops = 0;
  int unsigned ops_matched = 0;
  int unsigned ops_different = 0;
  int unsigned foreign_results = 0;

  function automatic string op_text(input logic [OP_W-1:0] op);
    return $sformatf(
        "valid %b opc %0d owner %b x %h y %h e %h",
        op[142],
        op[141:139],
        op[138],
        op[127:96],
        op[95:64],
        op[63:0]
    );
  endfunction

  always @(negedge clk) begin
    longint index;
    for (int unsigned lane = 0; lane < LANES; lane++) result_next[lane] = '0;
    index = issue_index(cycle);
    if (rst_n === 1'b1 && running && index >= 0 && index < longint'(SUB_ISSUE)) begin
      int unsigned step;
      int unsigned chain;
      int unsigned t;
      bit same;
      step  = int'(index) / PERIOD;
      chain = int'(index) % PERIOD;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        logic [OP_W-1:0] op;
        op = lane_op[lane];
        t  = (lane * CHAINS + chain) * SUB_STEPS + step;
        lane_ops++;
        // a magnitude step takes no y operand
        same = op[142] === 1'b1 && op[141:139] === trace_opc[t] && op[138] === OWN_CHOL &&
            op[127:96] === trace_x[t] && op[63:0] === trace_e[t] &&
            (trace_opc[t] == LOP_SQMAG || op[95:64] === trace_y[t]);
        if (same) begin
          ops_matched++;
          checks++;
        end else begin
          ops_different++;
          check(1'b0, $sformatf(
                "case %s lane %0d angle %0d step %0d: %s, model opc %0d x %h y %h e %h",
                case_name,
                lane,
                lane * CHAINS + chain,
                step,
                op_text(
                    op
                ),
                trace_opc[t],
                trace_x[t],
                trace_y[t],
                trace_e[t]
                ));
        end
        last_dest[lane] = op[137:128];
        result_next[lane] = {
          1'b1, OWN_CHOL, op[137:128], same ? trace_result[t] : 64'bx, trace_status[t]
        };
      end
    end else if (rst_n === 1'b1) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        check(lane_op[lane][OP_W-1] === 1'b0, $sformatf(
              "lane %0d operation outside the substitution: %s", lane, op_text(lane_op[lane])));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      for (int unsigned stage = 0; stage < LANE_STAGES - 1; stage++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) result_pipe[stage][lane] <= '0;
      end
      lane_res_bus <= '0;
    end else if (rst_n === 1'b1) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        logic [RES_W-1:0] result;
        result_pipe[0][lane] <= result_next[lane];
        for (int unsigned stage = 1; stage < LANE_STAGES - 1; stage++) begin
          result_pipe[stage][lane] <= result_pipe[stage-1][lane];
        end
        result = result_pipe[LANE_STAGES-2][lane];
        if (result[RES_W-1] !== 1'b1) begin
          result = {1'b1, OWN_COV, DEST_W'($urandom()), $urandom(), $urandom(), 2'($urandom())};
          if ($urandom_range(0, 1) == 1 && ^last_dest[lane] !== 1'bx) begin
            result[75:66] = last_dest[lane];
          end
          foreign_results++;
        end
        lane_res_bus[RES_W*lane+:RES_W] <= result;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STEERING READS, RELEASE AND DENOMINATORS
  // ---------------------------------------------------------------------------
  int unsigned dens_checked = 0;
  int unsigned releases = 0;
  bit          case_done = 1'b0;

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      longint index;
      longint read_index;
      bit want_read;
      bit want_release;
      bit want_den;
      bit want_last;
      int unsigned chain;
      index = issue_index(cycle);
      read_index = index + 2;
      want_read = running && read_index >= 0 && read_index < longint'(SUB_ISSUE) &&
          first_step(int'(read_index) / PERIOD);
      want_release = running && index == longint'(SUB_ISSUE);
      want_den = running && cycle >= start_cycle + DEN_FIRST && cycle <= start_cycle + DEN_LAST;
      want_last = running && cycle == start_cycle + DEN_LAST;
      chain = int'(cycle - start_cycle - DEN_FIRST);

      // steering
      check(steer_rd_en === want_read, $sformatf(
            "steer_rd_en_o %b, expected %b", steer_rd_en, want_read));
      check(steer_rd_sel === want_read, $sformatf(
            "steer_rd_sel_o %b, expected %b", steer_rd_sel, want_read));
      if (want_read && steer_rd_en === 1'b1) begin
        check(steer_rd_addr === STEER_AW'((int'(read_index) % PERIOD) * SUB_LEN + step_row(
              int'(read_index) / PERIOD)), $sformatf(
              "steering read of address %0d at step %0d chain %0d",
              steer_rd_addr,
              int'(read_index) / PERIOD,
              int'(read_index) % PERIOD
              ));
      end
      if (!running) check(factor_re === 1'b0, "factor read outside the substitution");

      // release
      check(lanes_release === want_release, $sformatf(
            "release_o %b, expected %b", lanes_release, want_release));
      if (lanes_release === 1'b1) releases++;

      // denominators
      check(den_valid === want_den && den_last === want_last, $sformatf(
            "den_valid_o %b den_last_o %b, expected %b %b", den_valid, den_last, want_den, want_last
            ));
      if (want_den) begin
        check(den_chain === CHAIN_W'(chain), $sformatf(
              "den_chain_o %0d, expected %0d", den_chain, chain));
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          dens_checked++;
          check(den[lane] === case_den[lane*CHAINS+chain], $sformatf(
                "case %s: d[%0d] is %h, model %h",
                case_name,
                lane * CHAINS + chain,
                den[lane],
                case_den[lane*CHAINS+chain]
                ));
        end
      end
      if (want_last) begin
        running   = 1'b0;
        case_done = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Z FILES
  // ---------------------------------------------------------------------------
  // Traffic at the pins of each fakeregfile_128x64 instance of the netlist.
  // A read counts as after a write when the cycle before wrote another word.
  int unsigned z_writes[LANES];
  int unsigned z_reads[LANES];
  int unsigned z_reads_beside[LANES];  // a write to another word on the same edge
  int unsigned z_reads_after[LANES];  // a write to another word on the edge before
  logic [6:0] z_last_waddr[LANES];
  bit z_wrote[LANES];

  task automatic count_z(input int unsigned lane, input logic ren, input logic [6:0] raddr,
                         input logic wen, input logic [6:0] waddr);
    if (rst_n !== 1'b1) begin
      z_wrote[lane] = 1'b0;
      return;
    end
    if (ren === 1'b1) begin
      z_reads[lane]++;
      if (wen === 1'b1 && waddr !== raddr) z_reads_beside[lane]++;
      if (z_wrote[lane] && z_last_waddr[lane] !== raddr) z_reads_after[lane]++;
    end
    z_wrote[lane] = wen === 1'b1;
    z_last_waddr[lane] = waddr;
    if (wen === 1'b1) z_writes[lane]++;
  endtask

  // The netlist keeps each slice a module of its own, with the wrapper
  // flattened into it.
  always @(negedge clk) begin
    count_z(0, u_dut.\g_lane[0].u_chains .\u_zfile.g_macro.g_128x64.u_macro .ren_in,
            u_dut.\g_lane[0].u_chains .\u_zfile.g_macro.g_128x64.u_macro .raddr_in,
            u_dut.\g_lane[0].u_chains .\u_zfile.g_macro.g_128x64.u_macro .wen_in,
            u_dut.\g_lane[0].u_chains .\u_zfile.g_macro.g_128x64.u_macro .waddr_in);
    count_z(1, u_dut.\g_lane[1].u_chains .\u_zfile.g_macro.g_128x64.u_macro .ren_in,
            u_dut.\g_lane[1].u_chains .\u_zfile.g_macro.g_128x64.u_macro .raddr_in,
            u_dut.\g_lane[1].u_chains .\u_zfile.g_macro.g_128x64.u_macro .wen_in,
            u_dut.\g_lane[1].u_chains .\u_zfile.g_macro.g_128x64.u_macro .waddr_in);
    count_z(2, u_dut.\g_lane[2].u_chains .\u_zfile.g_macro.g_128x64.u_macro .ren_in,
            u_dut.\g_lane[2].u_chains .\u_zfile.g_macro.g_128x64.u_macro .raddr_in,
            u_dut.\g_lane[2].u_chains .\u_zfile.g_macro.g_128x64.u_macro .wen_in,
            u_dut.\g_lane[2].u_chains .\u_zfile.g_macro.g_128x64.u_macro .waddr_in);
    count_z(3, u_dut.\g_lane[3].u_chains .\u_zfile.g_macro.g_128x64.u_macro .ren_in,
            u_dut.\g_lane[3].u_chains .\u_zfile.g_macro.g_128x64.u_macro .raddr_in,
            u_dut.\g_lane[3].u_chains .\u_zfile.g_macro.g_128x64.u_macro .wen_in,
            u_dut.\g_lane[3].u_chains .\u_zfile.g_macro.g_128x64.u_macro .waddr_in);
  end

  // ---------------------------------------------------------------------------
  // CASES
  // ---------------------------------------------------------------------------
  task automatic begin_case();
    running   = 1'b1;
    case_done = 1'b0;
    start <= 1'b1;
    for (int unsigned i = 0; i < SUB_LEN; i++) pivot[32*i+:32] <= case_pair[i];
  endtask

  // Called at a rising edge, the start is high in the cycle that follows.
  task automatic present_case();
    start_cycle = cycle + 1;
    begin_case();
    @(posedge clk);
    start <= 1'b0;
  endtask

  // Returns at the rising edge after the last denominator, the first edge at
  // which the next start may be taken.
  task automatic wait_case();
    while (!case_done && cycle <= start_cycle + DEN_LAST + 2) @(posedge clk);
    check(case_done, $sformatf("case %s: no last denominator", case_name));
    running = 1'b0;
    pivot <= 'x;
  endtask

  // ---------------------------------------------------------------------------
  // TEST
  // ---------------------------------------------------------------------------
  // From unknown state: reset, then every case back to back. One case is cut
  // by a reset in mid-substitution and starts again in the first cycle after
  // that reset, over the z words it had written.
  initial begin
    string path;
    int unsigned runs;
    int unsigned loaded;
    bit z_used;
    if (!$value$plusargs("subst_vectors=%s", path)) path = "build/vectors/gates/subst_gates.txt";
    open_vectors(path);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      z_writes[lane] = 0;
      z_reads[lane] = 0;
      z_reads_beside[lane] = 0;
      z_reads_after[lane] = 0;
      z_wrote[lane] = 1'b0;
      last_dest[lane] = 'x;
    end

    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n  = 1'b1;

    runs   = 0;
    loaded = 0;
    @(posedge clk);
    for (int unsigned c = 0; c < case_count; c++) begin
      if (!load_case(c)) break;
      loaded++;
      repeat ($urandom_range(0, 3)) @(posedge clk);
      present_case();
      runs++;
      if (c == RESET_CASE) begin
        // Reset in mid-substitution, then the same case again at once. The
        // reset comes between the edges, so that no falling-edge check races it.
        repeat ($urandom_range(PERIOD * 8, SUB_ISSUE - PERIOD)) @(posedge clk);
        @(negedge clk);
        #(HALF_PERIOD / 2);
        rst_n   = 1'b0;
        running = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        start_cycle = cycle;
        begin_case();
        @(posedge clk);
        start <= 1'b0;
        runs++;
      end
      wait_case();
    end
    repeat (LANE_STAGES + 4) @(posedge clk);

    z_used = 1'b1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      z_used &= z_writes[lane] != 0 && z_reads_beside[lane] != 0 && z_reads_after[lane] != 0;
    end
    check(
        loaded == case_count && case_count != 0 && ops_matched == lane_ops &&
              lane_ops >= case_count * SUB_ISSUE * LANES,
        $sformatf(
        "%0d of %0d cases loaded, %0d of %0d lane operations equal",
        loaded,
        case_count,
        ops_matched,
        lane_ops
        ));
    check(dens_checked == case_count * ANGLES && releases == case_count, $sformatf(
          "%0d denominators and %0d releases for %0d cases", dens_checked, releases, case_count));
    check(z_used, "a z file without writes, or without reads beside and after other writes");
    $display(
        "GATES cases: %0d cases in %0d runs, one cut by a reset, %0d lane operations, %0d equal to the model, %0d different, %0d denominators checked, %0d releases, %0d factor reads, %0d steering reads, %0d results of the other owner",
        case_count, runs, lane_ops, ops_matched, ops_different, dens_checked, releases,
        factor_reads, steer_reads, foreign_results);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      $display(
          "GATES z files: slice %0d, %0d writes, %0d reads, %0d beside a write to another word, %0d in the cycle after a write to another word",
          lane, z_writes[lane], z_reads[lane], z_reads_beside[lane], z_reads_after[lane]);
    end
    finish();
  end

endmodule
