module tb_top_rule_row_wrap;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam int unsigned DrainLimit = 300_000;  // cycles for one record

  int unsigned group[$];  // unflagged catalog requests that share one calibration

  // Row addresses wrap modulo 2^32 (interface, AXI4 manager). A row is read
  // as consecutive bursts from its address (specification, Queue and
  // fetch), so a row at 0xffffffc0 continues at address 0 and one at
  // 0xffffff80 has its last burst there. A row that ends exactly at the top
  // and one that starts at address 0 are read as well. The rows overlap in
  // memory, so each request runs alone with its own row in place. The
  // record must be the model's, and every read burst must be at the row
  // address plus 64 bytes per burst, modulo 2^32.
  task automatic main();
    logic [31:0] rows[4];
    int unsigned wrapped;
    int unsigned wrong;
    rows = '{32'hffff_ffc0, 32'hffff_ff80, 32'hffff_ff40, 32'h0000_0000};
    env.u_mem.max_reads = HK_MAX_READS;
    env.start_catalog(64);
    env.shared_cal_group_checked(group, 4);
    env.fresh_block(9);
    env.select_cal(env.catalog[group[0]].cal);
    env.monitor_consume = 1'b1;
    foreach (rows[n]) begin
      env.u_mem.clear_memory();
      env.push_catalog(group[n], rows[n]);
      env.wait_records(n + 1, DrainLimit);
    end
    env.monitor_consume = 1'b0;
    env.check(env.expect_queue.size() == 0 && env.seen.size() == 4, $sformatf(
              "%0d records of 4 rows at the top and bottom of the address space, %0d still expected",
              env.seen.size(),
              env.expect_queue.size()
              ));

    wrapped = 0;
    wrong   = 0;
    foreach (rows[n]) begin
      for (int unsigned burst = 0; burst < HK_ROW_BURSTS; burst++) begin
        int unsigned index;
        logic [31:0] expected;
        index = env.ar_base + n * HK_ROW_BURSTS + burst;
        expected = rows[n] + 32'(burst * HK_BURST_BYTES);
        if (expected < rows[n]) wrapped++;
        if (index >= env.u_mem.ar_log.size() || env.u_mem.ar_log[index].addr != expected) begin
          wrong++;
          env.note($sformatf(
                   "row at %h: burst %0d read at %h, expected %h",
                   rows[n],
                   burst,
                   index < env.u_mem.ar_log.size() ? env.u_mem.ar_log[index].addr : 32'hx,
                   expected
                   ));
        end
      end
    end
    env.check(
        wrong == 0 && wrapped == 3 && env.u_mem.ar_log.size() == env.ar_base + 4 * HK_ROW_BURSTS,
        $sformatf(
        "%0d read bursts, %0d past the top of the address space, %0d at the wrong address",
        env.u_mem.ar_log.size() - env.ar_base,
        wrapped,
        wrong
        ));
    env.finish();
  endtask
endmodule
