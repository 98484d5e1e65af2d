module tb_top_arith;
  import hk_tb_pkg::*;

  // The arithmetic corner requests of dv/tests/cases/top_arith.txt at the
  // proof size, first with the AXI channels always ready and then with
  // random gaps on every channel, each record against the model bit for bit
  // and, in the first run, in the same number of cycles.
  task automatic main();
    env.start_test(64);
    env.run_script("host_arith", 1'b1);
    env.check_ring_wr("end of the first run");

    // each request ran alone into an idle block, so every one, flagged or
    // not, takes the same number of cycles (specification, Phase lengths),
    // and the host had emptied the ring before it
    env.report_latency("arith", 0, env.seen_all.size(), 0);
    foreach (env.seen_all[n]) begin
      env.check(env.seen_all[n].latency == env.seen_all[0].latency, $sformatf(
                "record %0d (flags %02h) took %0d cycles from RLAST to WLAST, record 0 took %0d",
                n,
                record_flags(
                    env.seen_all[n].bits
                ),
                env.seen_all[n].latency,
                env.seen_all[0].latency
                ));
    end

    env.rerun_script_with_backpressure("host_arith", 5);
    env.finish();
  endtask
endmodule
