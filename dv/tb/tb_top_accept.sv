module tb_top_accept;
  import hk_pkg::*;

  // The 500 precision trials with a full queue, a 64-cycle memory and four
  // reads outstanding: records bit-exact, peaks against the float64
  // reference, latency of every request and the request period.
  task automatic main();
    int unsigned total;
    int unsigned ring_records;
    int unsigned held_limit;
    env.u_mem.max_reads = HK_MAX_READS;
    env.start_test(64);
    env.run_script("host_accept", 1'b1);
    total = env.seen_all.size();
    // The monitor counts record n as held only when n + 2 - RING_RD reaches
    // the ring size, and the script never writes RING_RD. So only the
    // records from ring size - 2 on may be left out, none while the ring
    // holds every trial.
    ring_records = 1 << env.ring_log_now;
    held_limit = (total + 2 > ring_records) ? total + 2 - ring_records : 0;
    env.report_latency("accept", 0, total, held_limit);
    // the queue is full from the first pushes on, so the spacing settles
    // after the first two records
    env.report_period("full_queue", 2, total - 2);
    env.check_precision("host_accept");
    env.finish();
  endtask
endmodule
