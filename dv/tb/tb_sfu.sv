// Unit testbench of hk_sfu against exact reference vectors.
module tb_sfu;
  import hk_pkg::*;

  localparam int unsigned ClkPeriod = 10;
  localparam int unsigned Ring = 64;
  localparam int unsigned MaxOps = 131072;
  localparam int unsigned SweepLen = 1 << 23;
  localparam int unsigned MaxRuns = 32;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned Stages = 7;  // vI, vQ, c, D, r, c_iq, c_qq
  localparam longint unsigned CycleLimit = 80_000_000;
  localparam int unsigned SolveLimit = 60_000;

  typedef enum int {
    PORT_NONE,
    PORT_CHOL,
    PORT_SPEC
  } port_e;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  sfu_req_t                      chol_req;
  sfu_req_t                      spec_req;
  logic                          chol_res_valid;
  logic                          spec_res_valid;
  f32_t                          res;
  logic                          solve_start;
  logic          [HK_WLOG_W-1:0] solve_wlog;
  logic          [HK_CHAN_W-1:0] solve_chan;
  iqc_sums_t                     solve_sums;
  logic                          solve_valid;
  iqc_solution_t                 solve_sol;
  logic                          solve_done;
  logic                          solve_busy;

  hk_sfu u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .chol_req_i      (chol_req),
      .spec_req_i      (spec_req),
      .chol_res_valid_o(chol_res_valid),
      .spec_res_valid_o(spec_res_valid),
      .res_o           (res),
      .solve_start_i   (solve_start),
      .solve_wlog_i    (solve_wlog),
      .solve_chan_o    (solve_chan),
      .solve_sums_i    (solve_sums),
      .solve_valid_o   (solve_valid),
      .solve_o         (solve_sol),
      .solve_done_o    (solve_done),
      .solve_busy_o    (solve_busy)
  );

  initial clk = 1'b0;
  always #(ClkPeriod / 2) clk = !clk;

  // ---------------------------------------------------------------------------
  // VECTORS
  // ---------------------------------------------------------------------------
  string         vec_dir;
  int unsigned   op_count;
  sfu_op_e       op_kind     [  MaxOps];
  f32_t          op_x        [  MaxOps];
  f32_t          op_expected [  MaxOps];
  f32_t          sweep_words [SweepLen];

  int unsigned   run_count;
  int unsigned   run_wlog    [ MaxRuns];
  int unsigned   run_force   [ MaxRuns];
  string         run_label   [ MaxRuns];
  iqc_sums_t     run_sums    [ MaxRuns] [HK_CHANNELS];
  iqc_solution_t run_expected[ MaxRuns] [HK_CHANNELS];
  int unsigned   run_stages  [ MaxRuns] [HK_CHANNELS];  // binary32 values formed
  f32_t          run_values  [ MaxRuns] [HK_CHANNELS]                            [Stages];

  task automatic load_ops();
    int fd;
    int op;
    int code;
    logic [31:0] x;
    logic [31:0] expected;
    fd = $fopen({vec_dir, "/ops.txt"}, "r");
    if (fd == 0) fail_now({"cannot open ", vec_dir, "/ops.txt"});
    op_count = 0;
    while (!$feof(
        fd
    ) && op_count < MaxOps) begin
      code = $fscanf(fd, "%d %h %h\n", op, x, expected);
      if (code != 3) break;
      op_kind[op_count]     = (op == 1) ? SFU_RSQRT : SFU_RECIP;
      op_x[op_count]        = x;
      op_expected[op_count] = expected;
      op_count++;
    end
    $fclose(fd);
    if (op_count == 0) fail_now("no operation vectors");
  endtask

  task automatic load_solver();
    int fd;
    int code;
    string tag;
    string label;
    int wlog;
    int force_kind;
    longint values[6];
    logic [31:0] stage_values[Stages];
    int chan;
    fd = $fopen({vec_dir, "/solve.txt"}, "r");
    if (fd == 0) fail_now({"cannot open ", vec_dir, "/solve.txt"});
    run_count = 0;
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "run %d %d %s\n", wlog, force_kind, label);
      if (code != 3) break;
      if (run_count == MaxRuns) fail_now("too many solver runs");
      run_wlog[run_count]  = wlog;
      run_force[run_count] = force_kind;
      run_label[run_count] = label;
      for (chan = 0; chan < HK_CHANNELS; chan++) begin
        code = $fscanf(fd, "sums %d %d %d %d %d\n", values[0], values[1], values[2], values[3],
                       values[4]);
        if (code != 5) fail_now("malformed sums line");
        run_sums[run_count][chan] = '{
            s_i: HK_SUM_W'(values[0]),
            s_q: HK_SUM_W'(values[1]),
            s_ii: HK_SQ_W'(values[2]),
            s_qq: HK_SQ_W'(values[3]),
            s_iq: HK_SQ_W'(values[4])
        };
      end
      for (chan = 0; chan < HK_CHANNELS; chan++) begin
        code = $fscanf(
            fd,
            "expect %d %d %d %d %d %d %h %h %h %h %h %h %h\n",
            values[0],
            values[1],
            values[2],
            values[3],
            values[4],
            values[5],
            stage_values[0],
            stage_values[1],
            stage_values[2],
            stage_values[3],
            stage_values[4],
            stage_values[5],
            stage_values[6]
        );
        if (code != 13) fail_now("malformed expect line");
        run_stages[run_count][chan] = int'(values[5]);
        for (int unsigned stage = 0; stage < Stages; stage++) begin
          run_values[run_count][chan][stage] = stage_values[stage];
        end
        run_expected[run_count][chan] = '{
            chan: HK_CHAN_W'(chan),
            reason: iqc_reject_e'(values[0]),
            coef: '{
                c_iq: HK_COEF_W'(values[1]),
                c_qq: HK_COEF_W'(values[2]),
                dc_i: HK_SAMPLE_W'(values[3]),
                dc_q: HK_SAMPLE_W'(values[4])
            }
        };
      end
      run_count++;
    end
    $fclose(fd);
    if (run_count == 0) fail_now("no solver runs");
  endtask

  // ---------------------------------------------------------------------------
  // SCOREBOARD AND DRIVER
  // ---------------------------------------------------------------------------
  // One process checks the outputs sampled at a clock edge and then drives
  // the next request. A request driven after edge n is due at edge
  // n + HK_SFU_LAT + 1, when the result of latency HK_SFU_LAT is sampled.
  typedef enum int {
    MODE_IDLE,
    MODE_OPS,
    MODE_TRAFFIC,
    MODE_SWEEP,
    MODE_RELEASE
  } mode_e;

  longint unsigned       cycle;
  port_e                 sb_port                                   [Ring];
  f32_t                  sb_value                                  [Ring];
  f32_t                  sb_x                                      [Ring];
  sfu_op_e               sb_op                                     [Ring];
  int unsigned           errors;
  longint unsigned       results_checked;
  longint unsigned       idle_checked;
  longint unsigned       chol_issued;
  longint unsigned       spec_issued;
  longint unsigned       back_to_back;
  longint unsigned       port_switches;
  port_e                 last_port;

  mode_e                 mode;
  int unsigned           mode_percent;  // issue or gap probability
  int unsigned           ops_next;
  int unsigned           ops_end;
  sfu_op_e               sweep_op;
  logic            [7:0] sweep_field;
  int unsigned           sweep_next;
  logic                  release_pending;

  function automatic void report_error(string message);
    errors++;
    if (errors <= MaxErrors) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  task automatic fail_now(string message);
    $display("ERROR %s", message);
    $display("TEST FAILED");
    $fatal(1, message);
  endtask

  function automatic void clear_scoreboard();
    for (int unsigned idx = 0; idx < Ring; idx++) sb_port[idx] = PORT_NONE;
  endfunction

  function automatic port_e random_port();
    return ($urandom_range(1) == 0) ? PORT_CHOL : PORT_SPEC;
  endfunction

  task automatic issue(port_e port, sfu_op_e op, f32_t x, f32_t expected);
    automatic int unsigned slot = int'((cycle + HK_SFU_LAT + 1) % Ring);
    if (port != PORT_NONE) begin
      if (sb_port[slot] != PORT_NONE) report_error("scoreboard slot taken");
      sb_port[slot]  = port;
      sb_value[slot] = expected;
      sb_x[slot]     = x;
      sb_op[slot]    = op;
      if (port == PORT_CHOL) chol_issued++;
      else spec_issued++;
      if (last_port != PORT_NONE) back_to_back++;
      if (last_port != PORT_NONE && last_port != port) port_switches++;
    end
    last_port = port;
    chol_req <= '{valid: port == PORT_CHOL, op: op, x: x};
    spec_req <= '{valid: port == PORT_SPEC, op: op, x: x};
  endtask

  function automatic void check_outputs();
    automatic int unsigned slot = int'((cycle + 1) % Ring);
    if (!rst_n) begin
      if (chol_res_valid || spec_res_valid || solve_valid || solve_done) begin
        report_error("output valid during reset");
      end
    end else if (sb_port[slot] != PORT_NONE) begin
      if (chol_res_valid !== (sb_port[slot] == PORT_CHOL) ||
          spec_res_valid !== (sb_port[slot] == PORT_SPEC)) begin
        report_error($sformatf(
                     "result valid chol %b spec %b, expected port %s",
                     chol_res_valid,
                     spec_res_valid,
                     sb_port[slot].name()
                     ));
      end else if (res !== sb_value[slot]) begin
        report_error(
            $sformatf(
            "%s(%08x) = %08x, expected %08x", sb_op[slot].name(), sb_x[slot], res, sb_value[slot]));
      end
      results_checked++;
    end else begin
      if (chol_res_valid !== 1'b0 || spec_res_valid !== 1'b0) begin
        report_error($sformatf(
                     "unexpected result valid chol %b spec %b", chol_res_valid, spec_res_valid));
      end
      idle_checked++;
    end
    sb_port[slot] = PORT_NONE;
  endfunction

  always @(posedge clk) begin
    automatic int unsigned pick;
    check_outputs();
    cycle = cycle + 1;
    if (cycle > CycleLimit) fail_now("cycle watchdog");
    if (!rst_n && !release_pending) begin
      issue(PORT_NONE, SFU_RECIP, 32'h0, 32'h0);
    end else begin
      unique case (mode)
        MODE_OPS: begin
          if ($urandom_range(99) < mode_percent) begin
            issue(PORT_NONE, SFU_RECIP, 32'h0, 32'h0);
          end else begin
            pick = ops_next % op_count;
            issue(random_port(), op_kind[pick], op_x[pick], op_expected[pick]);
            ops_next++;
            if (ops_next == ops_end) mode = MODE_IDLE;
          end
        end
        MODE_TRAFFIC: begin
          pick = $urandom_range(op_count - 1);
          if ($urandom_range(99) < mode_percent) begin
            issue(random_port(), op_kind[pick], op_x[pick], op_expected[pick]);
          end else begin
            issue(PORT_NONE, SFU_RECIP, 32'h0, 32'h0);
          end
        end
        MODE_SWEEP: begin
          issue(random_port(), sweep_op, {1'b0, sweep_field, 23'(sweep_next)},
                sweep_words[sweep_next]);
          sweep_next++;
          if (sweep_next == SweepLen) mode = MODE_IDLE;
        end
        MODE_RELEASE: begin
          // reset ends at this edge and the first request comes with it
          rst_n <= 1'b1;
          release_pending = 1'b0;
          pick = $urandom_range(op_count - 1);
          issue(PORT_CHOL, op_kind[pick], op_x[pick], op_expected[pick]);
          mode = MODE_TRAFFIC;
        end
        default: issue(PORT_NONE, SFU_RECIP, 32'h0, 32'h0);
      endcase
    end
  end

  task automatic idle_cycles(int unsigned count);
    mode = MODE_IDLE;
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    idle_cycles(HK_SFU_LAT + 2);
  endtask

  task automatic run_ops(int unsigned first, int unsigned count, int unsigned gap_percent);
    ops_next     = first;
    ops_end      = first + count;
    mode_percent = gap_percent;
    mode         = MODE_OPS;
    wait (mode == MODE_IDLE);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // SOLVER CHECKER
  // ---------------------------------------------------------------------------
  int unsigned     active_run;
  logic            busy_expected;
  int unsigned     next_chan;
  int unsigned     solve_channels_checked;
  int unsigned     solve_runs_done;
  int unsigned     reasons_seen           [5];
  int unsigned     valid_pulses;
  longint unsigned busy_cycles;
  longint unsigned stages_checked;

  always_comb solve_sums = run_sums[active_run][solve_chan];

  function automatic string solution_text(iqc_solution_t solution);
    return $sformatf(
        "reason %0d c_iq %0d c_qq %0d dc %0d %0d",
        solution.reason,
        $signed(
            solution.coef.c_iq
        ),
        $signed(
            solution.coef.c_qq
        ),
        $signed(
            solution.coef.dc_i
        ),
        $signed(
            solution.coef.dc_q
        )
    );
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_expected = 1'b0;
      busy_cycles   = 0;
    end else begin
      if (solve_busy !== busy_expected) begin
        report_error($sformatf("solve_busy_o %b, expected %b", solve_busy, busy_expected));
      end
      busy_cycles = solve_busy ? busy_cycles + 1 : 0;
      if (busy_cycles > SolveLimit) fail_now("solver watchdog");
      if (solve_valid) begin
        check_stages();
        valid_pulses++;
        if (int'(solve_sol.chan) != next_chan) begin
          report_error($sformatf("solver channel %0d, expected %0d", solve_sol.chan, next_chan));
        end else if (solve_sol.reason !== run_expected[active_run][next_chan].reason ||
                     solve_sol.coef !== run_expected[active_run][next_chan].coef) begin
          report_error({
                       $sformatf("run %s channel %0d: ", run_label[active_run], next_chan),
                       solution_text(solve_sol),
                       ", expected ",
                       solution_text(run_expected[active_run][next_chan])
                       });
        end
        reasons_seen[int'(solve_sol.reason)]++;
        solve_channels_checked++;
        next_chan++;
      end
      if (solve_done) begin
        if (next_chan != HK_CHANNELS) begin
          report_error($sformatf("solve_done_o after %0d channels", next_chan));
        end
        solve_runs_done++;
        busy_expected = 1'b0;
      end
      if (solve_start) begin
        busy_expected = 1'b1;
        next_chan     = 0;
      end
    end
  end

  // The binary32 values inside the solver are compared as far as the
  // reference forms them. A zero c_iq may carry either sign.
  function automatic void check_stages();
    f32_t formed[Stages];
    f32_t expected;
    formed[0] = {1'b0, u_dut.u_solver.var_i_f_q};
    formed[1] = {1'b0, u_dut.u_solver.var_q_f_q};
    formed[2] = u_dut.u_solver.cov_f_q;
    formed[3] = u_dut.u_solver.det_q;
    formed[4] = u_dut.u_solver.root_q;
    formed[5] = u_dut.u_solver.coef_iq_f_q;
    formed[6] = u_dut.u_solver.coef_qq_f_q;
    if (next_chan >= HK_CHANNELS) return;
    for (int unsigned stage = 0; stage < run_stages[active_run][next_chan]; stage++) begin
      expected = run_values[active_run][next_chan][stage];
      if (stage == 5 && formed[stage][30:0] == '0 && expected[30:0] == '0) continue;
      if (formed[stage] !== expected) begin
        report_error($sformatf(
                     "run %s channel %0d: binary32 value %0d is %08x, expected %08x",
                     run_label[active_run],
                     next_chan,
                     stage,
                     formed[stage],
                     expected
                     ));
      end
      stages_checked++;
    end
  endfunction

  task automatic start_run(int unsigned run);
    @(posedge clk);
    active_run = run;
    solve_wlog  <= HK_WLOG_W'(run_wlog[run]);
    solve_start <= 1'b1;
    @(posedge clk);
    solve_start <= 1'b0;
  endtask

  // one solver run under background traffic, returning its cycle count
  task automatic solve_with_traffic(int unsigned run, int unsigned percent,
                                    output longint unsigned cycles);
    automatic longint unsigned started;
    automatic int unsigned done_before = solve_runs_done;
    mode_percent = percent;
    mode = MODE_TRAFFIC;
    start_run(run);
    started = cycle;
    wait (solve_runs_done != done_before);
    cycles = cycle - started + 1;
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // W CHANGE DURING A SOLVE
  // ---------------------------------------------------------------------------
  // The solver works on one window with its W (specification, Solver), so
  // solve_wlog_i may move once the start is taken. From the cycle after the
  // start the port holds other_wlog, or alternates between other_wlog and
  // other_wlog + 1, and every result must still be that of the run's W.
  int unsigned     wlog_change_runs;
  longint unsigned wlog_moved_cycles;

  task automatic solve_with_wlog_change(int unsigned run, int unsigned other_wlog, bit alternate);
    automatic int unsigned done_before = solve_runs_done;
    automatic int unsigned step = 0;
    mode_percent = 60;
    mode = MODE_TRAFFIC;
    start_run(run);
    while (solve_runs_done == done_before) begin
      solve_wlog <= HK_WLOG_W'(other_wlog + ((alternate && step % 2 == 1) ? 1 : 0));
      step++;
      @(posedge clk);
      if (solve_busy && solve_wlog != HK_WLOG_W'(run_wlog[run])) wlog_moved_cycles++;
    end
    solve_wlog <= HK_WLOG_W'(run_wlog[run]);
    wlog_change_runs++;
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  longint unsigned solve_cycles_idle;
  longint unsigned solve_cycles_busy;
  longint unsigned solve_cycles;
  longint unsigned sweep_total;

  task automatic run_sweeps();
    int fd;
    int sweep_fd;
    int code;
    int op;
    int field;
    int count;
    string path;
    fd = $fopen({vec_dir, "/sweeps.txt"}, "r");
    if (fd == 0) fail_now({"cannot open ", vec_dir, "/sweeps.txt"});
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%d %d %d %s\n", op, field, count, path);
      if (code != 4) break;
      if (count != SweepLen) fail_now("sweep length");
      // The list names each file where it was written, and a run may see the
      // folder under another path, so the file is opened from the vector folder.
      for (int index = path.len() - 1; index >= 0; index--) begin
        if (path[index] == "/") begin
          path = path.substr(index + 1, path.len() - 1);
          break;
        end
      end
      path = {vec_dir, "/", path};
      sweep_fd = $fopen(path, "rb");
      if (sweep_fd == 0) fail_now({"cannot open ", path});
      code = $fread(sweep_words, sweep_fd);
      $fclose(sweep_fd);
      if (code != 4 * SweepLen) fail_now({"short sweep file ", path});
      sweep_op    = (op == 1) ? SFU_RSQRT : SFU_RECIP;
      sweep_field = 8'(field);
      sweep_next  = 0;
      mode        = MODE_SWEEP;
      wait (mode == MODE_IDLE);
      drain();
      sweep_total += SweepLen;
      $display("- sweep %s field %0d: %0d significands", sweep_op.name(), field, SweepLen);
    end
    $fclose(fd);
  endtask

  // reset asserted between edges, released at an edge together with a request
  task automatic reset_and_release(int unsigned cycles, int unsigned percent);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    mode  = MODE_IDLE;
    clear_scoreboard();
    repeat (cycles) @(posedge clk);
    clear_scoreboard();
    mode_percent    = percent;
    release_pending = 1'b1;
    mode            = MODE_RELEASE;
    wait (rst_n);
  endtask

  initial begin
    automatic int unsigned pulses_before;
    cycle = 0;
    errors = 0;
    active_run = 0;
    busy_expected = 1'b0;
    last_port = PORT_NONE;
    mode = MODE_IDLE;
    release_pending = 1'b0;
    wlog_change_runs = 0;
    wlog_moved_cycles = 0;
    solve_start = 1'b0;
    solve_wlog = '0;
    chol_req = '0;
    spec_req = '0;
    clear_scoreboard();
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    if (!$value$plusargs("sfu_vectors=%s", vec_dir)) fail_now("missing +sfu_vectors=DIR");
    load_ops();
    load_solver();

    // reset, then a request in the first cycle after it
    repeat (4) @(posedge clk);
    mode_percent    = 50;
    release_pending = 1'b1;
    mode            = MODE_RELEASE;
    wait (rst_n);
    repeat (100) @(posedge clk);
    drain();

    // every operation vector, back to back and with gaps
    run_ops(0, op_count, 0);
    run_ops(0, op_count / 4, 30);

    // solver runs, first alone and then under traffic
    solve_with_traffic(0, 0, solve_cycles_idle);
    for (int unsigned run = 0; run < run_count; run++) begin
      if (run_force[run] == 1) force u_dut.u_solver.det_q = 32'h7f80_0000;
      if (run_force[run] == 2) force u_dut.u_solver.root_q = 32'h0000_0000;
      if (run_force[run] == 3) force u_dut.u_solver.det_q = 32'h7fc0_0000;
      solve_with_traffic(run, 60, solve_cycles);
      release u_dut.u_solver.det_q;
      release u_dut.u_solver.root_q;
    end
    solve_with_traffic(1, 95, solve_cycles_busy);

    // A saturated pipeline keeps the solver off it, so channel 0 of run 0,
    // which needs its reciprocal square root, is not reported.
    mode_percent = 100;
    mode = MODE_TRAFFIC;
    start_run(0);
    pulses_before = valid_pulses;
    repeat (3000) @(posedge clk);
    if (valid_pulses != pulses_before) report_error("solver reported under a saturated pipeline");
    mode_percent = 50;
    wait (solve_runs_done == run_count + 3);
    drain();

    // reset in mid-traffic and in mid-solve, then traffic from the first cycle
    mode_percent = 80;
    mode = MODE_TRAFFIC;
    start_run(2);
    repeat (700) @(posedge clk);
    if (!solve_busy) report_error("solver not busy before the reset");
    reset_and_release(3, 80);
    repeat (2000) @(posedge clk);
    solve_with_traffic(2, 40, solve_cycles);

    // W moved on the port during a solve, at W 18 and at W 14
    for (int unsigned run = 0; run < run_count; run++) begin
      if (run_label[run] == "w18_fullscale") solve_with_wlog_change(run, 14, 1'b0);
      if (run_label[run] == "w14_balanced_imbalanced") solve_with_wlog_change(run, 17, 1'b1);
    end

    // full significand sweeps, one issue per cycle
    run_sweeps();

    $display("MEASURED sfu latency %0d cycles, %0d results checked, %0d idle cycles checked",
             HK_SFU_LAT, results_checked, idle_checked);
    $display("MEASURED sfu issues chol %0d spec %0d, back to back %0d, port switches %0d",
             chol_issued, spec_issued, back_to_back, port_switches);
    $display("MEASURED sfu sweeps %0d significands", sweep_total);
    $display("MEASURED sfu solver %0d runs, %0d channels", solve_runs_done, solve_channels_checked);
    $display("MEASURED sfu solver binary32 values checked %0d", stages_checked);
    $display("MEASURED sfu solver reasons none %0d zero_var %0d gain %0d det %0d phase %0d",
             reasons_seen[0], reasons_seen[1], reasons_seen[2], reasons_seen[3], reasons_seen[4]);
    $display("MEASURED sfu solver cycles %0d idle, %0d with 95%% traffic", solve_cycles_idle,
             solve_cycles_busy);
    $display("MEASURED sfu solver runs with W moved after the start %0d, busy cycles with W moved %0d",
             wlog_change_runs, wlog_moved_cycles);
    if (wlog_change_runs != 2 || wlog_moved_cycles < 100) begin
      report_error($sformatf(
                   "%0d runs with W moved, %0d busy cycles with W moved",
                   wlog_change_runs,
                   wlog_moved_cycles
                   ));
    end
    if (errors != 0 || results_checked == 0 || solve_channels_checked == 0 ||
        sweep_total == 0) begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "tb_sfu failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
