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
  // bounds.
  localparam logic [31:0] RowBase = 32'h3000_0000;
  localparam int unsigned SolveBound = 8192;  // specification, Solver
  localparam int unsigned Solves = 2;

  bit stream_done = 1'b0;
  bit watching = 1'b0;

  // solver runs as the ports of the special-function unit show them
  int unsigned solves_seen = 0;
  longint unsigned solve_cycles = 0;
  longint unsigned solve_longest = 0;
  longint unsigned solve_request_cycles = 0;  // a request unit issued during a solve
  longint unsigned run_request_cycles = 0;
  int unsigned solves_shared = 0;  // solves with request issues in them
  int unsigned solves_full = 0;  // solves with the queue read full in them
  bit full_in_solve = 1'b0;

  always @(posedge env.clk) begin
    if (watching && !env.in_reset) begin
      if (env.u_dut.u_sfu.solve_busy_o) begin
        solve_cycles++;
        if (env.u_dut.u_sfu.chol_req_i.valid || env.u_dut.u_sfu.spec_req_i.valid) begin
          run_request_cycles++;
        end
      end else if (solve_cycles != 0) begin
        solves_seen++;
        if (solve_cycles > solve_longest) solve_longest = solve_cycles;
        if (run_request_cycles != 0) solves_shared++;
        if (full_in_solve) solves_full++;
        solve_request_cycles += run_request_cycles;
        $display("NOTE cycle %0d: solve of %0d cycles, %0d of them with a request unit issuing",
                 env.cycle, solve_cycles, run_request_cycles);
        solve_cycles = 0;
        run_request_cycles = 0;
        full_in_solve = 1'b0;
      end
    end
  end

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
    first = env.seen_all.size();
    watching = 1'b1;
    fork
      begin
        env.run_stream("iqc_share", 0, 1'b0);
        stream_done = 1'b1;
      end
      keep_queue_full(group, pushed, full_reads);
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

    // the solves shared the unit with a full queue and kept their bound
    $display(
        "MEASURED sfu_share solves=%0d longest=%0d bound=%0d request_issue_cycles=%0d full_queue_reads=%0d",
        solves_seen, solve_longest, SolveBound, solve_request_cycles, full_reads);
    env.check(solves_seen == Solves && solve_longest <= SolveBound, $sformatf(
              "%0d solves, the longest %0d cycles, bound %0d",
              solves_seen,
              solve_longest,
              SolveBound
              ));
    env.check(solves_shared == Solves && solves_full == Solves, $sformatf(
              "%0d of %0d solves with request issues to the unit, %0d with the queue read full",
              solves_shared,
              Solves,
              solves_full
              ));
    env.finish();
  endtask
endmodule
