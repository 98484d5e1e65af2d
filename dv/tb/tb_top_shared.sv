module tb_top_shared;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  hk_tb_env env ();

  localparam logic [31:0] RowBase = 32'h3000_0000;

  // The corrector and the request path share the register block and the
  // special-function unit, where the solver takes only the cycles that the
  // Cholesky and spectrum units leave (specification, Special-function
  // unit). The reject stream runs while every distinct request of the
  // directed script is pushed again and again, one after the other. The
  // stream's beats and register checkpoints, placed by the model on the
  // solver's stated bound, and every record must match the model.
  bit stream_done = 1'b0;

  task automatic requests_until_done(output int unsigned count);
    int unsigned chosen[$];
    int cal_now;
    count = 0;
    env.distinct_catalog(chosen);
    env.check(chosen.size() != 0, $sformatf("%0d distinct requests to repeat", chosen.size()));
    if (chosen.size() == 0) return;
    cal_now = -2;
    env.monitor_consume = 1'b1;
    while (!stream_done) begin
      int unsigned k;
      k = chosen[count%chosen.size()];
      if (env.catalog[k].cal != cal_now) begin
        env.select_cal(env.catalog[k].cal);
        cal_now = env.catalog[k].cal;
      end
      env.push_catalog(k, RowBase + 32'((count % 64) * 256));
      env.wait_records(env.accepted_rows.size(), 20_000);
      count++;
    end
    env.monitor_consume = 1'b0;
  endtask

  initial begin
    int unsigned requests;
    env.u_mem.read_latency = 64;
    env.record_verbose = 1'b0;
    fork
      env.record_monitor();
    join_none
    env.reset_block(4);
    env.request_epoch();
    env.run_script("host_directed", 1'b0);
    env.records_matched = 0;
    env.records_mismatched = 0;
    env.fresh_block(9);

    // the corrector streams do not depend on the size, so only the
    // production folder has them
    if (!$value$plusargs("stream_vectors=%s", env.vector_dir)) begin
      env.check(1'b0, "+stream_vectors names no folder");
    end
    fork
      begin
        env.run_stream("iqc_reject", 0, 1'b0);
        stream_done = 1'b1;
      end
      requests_until_done(requests);
    join
    env.check(requests > 100 && env.records_mismatched == 0 && env.expect_queue.size() == 0,
              $sformatf(
              "%0d requests during the stream, %0d records equal to the model, %0d different",
              requests,
              env.records_matched,
              env.records_mismatched
              ));
    env.finish();
  end
endmodule
