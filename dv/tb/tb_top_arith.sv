module tb_top_arith;
  hk_tb_env env ();

  // The arithmetic corner requests of dv/tests/cases/top_arith.txt at the
  // proof size, first with the AXI channels always ready and then with
  // random gaps on every channel, each record against the model bit for bit.
  initial begin
    env.u_mem.read_latency = 64;
    fork
      env.record_monitor();
    join_none
    env.reset_block(4);
    env.request_epoch();
    env.run_script("host_arith", 1'b1);
    env.check_ring_wr("end of the first run");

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
  end
endmodule
