module tb_top_sfu_share;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  // The corrector solver takes only the special-function cycles that the
  // Cholesky and spectrum units leave (specification, Special-function
  // unit). Two windows are solved while the 32-entry queue is kept full
  // with a 64-cycle memory and four reads outstanding. The stream, its
  // solved sets and registers, and every record must match the model, each
  // solve must end within 8,192 cycles while the request units use the
  // unit, and latency and request period must keep the specification's
  // bounds. The requests are started at a cycle chosen so that the first
  // solve covers the four reciprocals of one request and every reciprocal
  // root of the next one's factorization.
  localparam logic [31:0] RowBase = 32'h3000_0000;
  localparam int unsigned SolveBound = 8192;  // specification, Solver
  localparam int unsigned Solves = 2;
  localparam int unsigned WindowSamples = (1 << HK_WLOG_MIN) * HK_CHANNELS;
  localparam int unsigned SolveStartDelay = 5;  // interface, IQC_STATUS busy bit
  localparam int unsigned FactorIssues = HK_SUB_LEN;  // one RSQRT per pivot
  localparam int unsigned SpectrumIssues = 4;  // specification, Special-function unit
  localparam int unsigned SolveLead = 128;  // solve start ahead of the first reciprocal

  bit stream_done = 1'b0;
  bit watching = 1'b0;

  // solver runs as the ports of the special-function unit show them
  int unsigned solves_seen = 0;
  longint unsigned solve_cycles = 0;
  longint unsigned solve_longest = 0;
  longint unsigned solve_first_cycle[Solves];
  int unsigned solve_chol[Solves];  // Cholesky issues during the solve
  int unsigned solve_spec[Solves];  // spectrum issues during the solve
  int unsigned run_chol = 0;
  int unsigned run_spec = 0;
  int unsigned solves_full = 0;  // solves with the queue read full in them
  bit full_in_solve = 1'b0;

  always @(posedge env.clk) begin
    if (watching && !env.in_reset) begin
      if (env.u_dut.u_sfu.solve_busy_o) begin
        if (solve_cycles == 0 && solves_seen < Solves) solve_first_cycle[solves_seen] = env.cycle;
        solve_cycles++;
        if (env.u_dut.u_sfu.chol_req_i.valid) run_chol++;
        if (env.u_dut.u_sfu.spec_req_i.valid) run_spec++;
      end else if (solve_cycles != 0) begin
        if (solves_seen < Solves) begin
          solve_chol[solves_seen] = run_chol;
          solve_spec[solves_seen] = run_spec;
        end
        solves_seen++;
        if (solve_cycles > solve_longest) solve_longest = solve_cycles;
        if (full_in_solve) solves_full++;
        $display(
            "NOTE cycle %0d: solve of %0d cycles, %0d Cholesky and %0d spectrum issues to the unit in it",
            env.cycle, solve_cycles, run_chol, run_spec);
        solve_cycles = 0;
        run_chol = 0;
        run_spec = 0;
        full_in_solve = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PORT MARKS
  // ---------------------------------------------------------------------------
  // Setup cycle of the last accepted push, first ADC sample of the stream
  // and the last sample of its first window.
  longint unsigned push_setup_cycle = 0;
  longint unsigned first_sample_cycle = 0;
  longint unsigned window_end_cycle = 0;
  longint unsigned samples_seen = 0;

  always @(posedge env.clk) begin
    if (watching && !env.in_reset) begin
      if (env.write_setup(REG_REQ_PUSH)) push_setup_cycle = env.cycle;
      if (env.adc_valid) begin
        if (samples_seen == 0) first_sample_cycle = env.cycle;
        samples_seen++;
        if (samples_seen == WindowSamples) window_end_cycle = env.cycle;
      end
    end
  end

  // Replay cycles from the first sample of the stream to the last sample of
  // its first window. No pause may fall between them, so that the last
  // sample's cycle follows from the first one's.
  function automatic bit first_window_span(output longint unsigned span);
    int fd;
    string text;
    longint unsigned samples;
    span = 0;
    samples = 0;
    fd = env.open_vector("iqc_share_in.txt");
    if (fd == 0) return 1'b0;
    while ($fgets(
        text, fd
    ) != 0) begin
      int unsigned valid, channel, value_i, value_q, chirp, ready;
      if (text.len() == 0 || text.getc(0) == "#") continue;
      if (text.getc(0) != "D") begin
        if (samples != 0) break;
        continue;
      end
      if ($sscanf(text, "D %d %h %h %h %d %d", valid, channel, value_i, value_q, chirp, ready) != 6)
        break;
      if (samples != 0 || valid != 0) span++;
      if (valid != 0) samples++;
      if (samples == WindowSamples) begin
        $fclose(fd);
        span--;
        return 1'b1;
      end
    end
    $fclose(fd);
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // REQUEST TIMING
  // ---------------------------------------------------------------------------
  // With the queue full the lanes take one request per HK_LANE_WORK cycles,
  // and the next covariance starts no later than the WLAST of the record
  // before. So the four reciprocals of record n fall within the spectrum
  // and write cycles before its WLAST, and the next factorization ends
  // within the covariance, averaging and Cholesky cycles after it.
  function automatic longint unsigned lane_period();
    return longint'(cov_issue_cycles() + (HK_COV_CYCLES - HK_COV_ISSUE) + HK_FB_CYCLES +
                    chol_cycles() + sub_issue_cycles());
  endfunction

  function automatic longint unsigned spectrum_lead();
    return longint'(HK_SPEC_CYCLES + HK_WRITE_CYCLES);
  endfunction

  function automatic longint unsigned factor_tail();
    return longint'(HK_COV_CYCLES + HK_FB_CYCLES + chol_cycles());
  endfunction

  // One request alone gives the cycles from the setup cycle of its push to
  // its WLAST. The queue is then filled from a push whose record, that
  // latency and whole lane periods later, has its WLAST SolveLead and the
  // spectrum cycles after the first solve starts.
  longint unsigned alone_latency = 0;
  longint unsigned solve_start_predicted = 0;
  longint unsigned target_wlast = 0;
  longint unsigned planned_push_cycle = 0;
  longint unsigned first_push_cycle = 0;
  int unsigned target_index = 0;  // of the queue-filling requests

  task automatic time_requests(input int unsigned group[$]);
    longint unsigned span;
    longint unsigned earliest;
    longint unsigned periods;
    int unsigned records_before;
    env.check(first_window_span(span), $sformatf(
              "iqc_share_in.txt: first window of %0d samples without a pause, %0d replay cycles",
              WindowSamples,
              span + 1
              ));
    records_before = env.seen_all.size();
    env.push_catalog(group[0], RowBase);
    env.wait_records(env.seen.size() + 1, 20_000);
    alone_latency = env.seen_all[records_before].wlast_cycle - push_setup_cycle;
    while (first_sample_cycle == 0) @(posedge env.clk);
    solve_start_predicted = first_sample_cycle + span + SolveStartDelay;
    target_wlast = solve_start_predicted + SolveLead + spectrum_lead();
    earliest = env.cycle + 16 + alone_latency;
    env.check(target_wlast > earliest, $sformatf(
              "first solve predicted in cycle %0d, after the requests can start", solve_start_predicted
              ));
    periods = (target_wlast - earliest) / lane_period();
    planned_push_cycle = target_wlast - alone_latency - periods * lane_period();
    target_index = int'(periods);
    $display(
        "NOTE cycle %0d: request alone %0d cycles from push to WLAST, first solve to start in cycle %0d, record %0d of the queue to end in cycle %0d, first push in cycle %0d, a solve of %0d cycles or more covers the next factorization",
        env.cycle, alone_latency, solve_start_predicted, target_index, target_wlast,
        planned_push_cycle, target_wlast + factor_tail() - solve_start_predicted);

    // the push is decided five cycles after the REQ_ADDR write is called
    while (env.cycle + 5 < planned_push_cycle) @(posedge env.clk);
  endtask

  // Keep the queue full until the stream ends.
  task automatic keep_queue_full(input int unsigned group[$], output int unsigned pushed,
                                 output int unsigned full_reads);
    logic [31:0] status;
    pushed = 0;
    full_reads = 0;
    while (!stream_done) begin
      env.reg_read(REG_STATUS, status);
      if (status[7:0] < QUEUE_DEPTH) begin
        env.push_catalog(group[pushed%group.size()], RowBase + 32'((pushed % 512) * 256));
        if (pushed == 0) first_push_cycle = push_setup_cycle;
        pushed++;
      end else begin
        full_reads++;
        if (env.u_dut.u_sfu.solve_busy_o) full_in_solve = 1'b1;
        env.cycles(32);
      end
    end
  endtask

  task automatic main();
    int unsigned group[$];
    int unsigned first;
    int unsigned count;
    int unsigned pushed;
    int unsigned full_reads;

    env.record_verbose = 1'b0;
    env.start_catalog(64);
    env.fresh_block(9);
    env.shared_cal_group_checked(group, 4);
    env.select_cal(env.catalog[group[0]].cal);
    env.monitor_consume = 1'b1;
    watching = 1'b1;
    fork
      begin
        env.run_stream("iqc_share", 0, 1'b0);
        stream_done = 1'b1;
      end
      begin
        time_requests(group);
        first = env.seen_all.size();
        keep_queue_full(group, pushed, full_reads);
      end
    join
    env.wait_all("requests beside the solver", 200_000);
    watching = 1'b0;
    env.monitor_consume = 1'b0;
    count = env.seen_all.size() - first;

    // records, then latency and period with the queue full from the start
    env.check(pushed > 100 && count == pushed && env.records_mismatched == 0, $sformatf(
              "%0d requests pushed beside the stream, %0d records, %0d equal to the model, %0d different",
              pushed,
              count,
              env.records_matched,
              env.records_mismatched
              ));
    env.check_ring_wr("after the requests beside the solver");
    env.report_latency("sfu_share", first, count, 0);
    env.report_period("sfu_share_full_queue", first + 2, count - 2);

    // the first solve where the stream and the request timing put it
    env.check(window_end_cycle + SolveStartDelay == solve_start_predicted, $sformatf(
              "first window's last sample on the ADC ports in cycle %0d, predicted %0d",
              window_end_cycle,
              solve_start_predicted - SolveStartDelay
              ));
    if (count > target_index) begin
      $display(
          "NOTE first push decided in cycle %0d, planned %0d; record %0d of the queue: WLAST in cycle %0d, aimed at %0d; first solve started in cycle %0d",
          first_push_cycle, planned_push_cycle, target_index,
          env.seen_all[first+target_index].wlast_cycle, target_wlast, solve_first_cycle[0]);
    end

    // the solves shared the unit with a full queue and kept their bound
    $display(
        "MEASURED sfu_share solves=%0d longest=%0d bound=%0d chol_issues=%0d,%0d spec_issues=%0d,%0d full_queue_reads=%0d",
        solves_seen, solve_longest, SolveBound, solve_chol[0], solve_chol[1], solve_spec[0],
        solve_spec[1], full_reads);
    env.check(solves_seen == Solves && solve_longest <= SolveBound, $sformatf(
              "%0d solves, the longest %0d cycles, bound %0d",
              solves_seen,
              solve_longest,
              SolveBound
              ));
    env.check(solve_chol[0] >= FactorIssues && solve_spec[0] >= SpectrumIssues, $sformatf(
              "first solve overlaps %0d Cholesky and %0d spectrum issues, at least %0d and %0d (one whole factorization and one spectrum)",
              solve_chol[0],
              solve_spec[0],
              FactorIssues,
              SpectrumIssues
              ));
    env.check(solve_chol[0] + solve_spec[0] != 0 && solve_chol[1] + solve_spec[1] != 0 &&
                  solves_full == Solves, $sformatf(
              "%0d and %0d request issues to the unit in the two solves, %0d of %0d solves with the queue read full",
              solve_chol[0] + solve_spec[0],
              solve_chol[1] + solve_spec[1],
              solves_full,
              Solves
              ));
    env.finish();
  endtask
endmodule
