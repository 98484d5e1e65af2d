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

    env.u_mem.clear_memory();
    env.u_mem.set_seed(5);
    env.u_mem.set_backpressure(40);
    env.records_matched = 0;
    env.records_mismatched = 0;
    env.script_lines = 0;
    env.reset_block(4);
    env.request_epoch();
    env.run_script("host_arith", 1'b1);
    env.check_ring_wr("end of the run under backpressure");
    env.finish();
  endtask
endmodule
