module tb_top_queue_race;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam logic [31:0] RowBase = 32'h3000_0000;
  localparam logic [31:0] ProbeAddr = RowBase + 32'h1000;
  localparam logic [31:0] SecondAddr = RowBase + 32'h1100;
  localparam logic [31:0] ProbeWord = 32'h3c00_0077;
  localparam int unsigned RowAlign = 64;  // bytes, interface, Requests
  localparam int Before = 12;  // first probe this many cycles before the pop
  localparam int After = 6;  // last probe this many cycles after it
  localparam int Far = 1000;  // probe offset of a reference trial
  localparam longint unsigned PopLimit = 20_000;  // cycles to wait for the pop of a trial

  // Probe kinds. A full queue is probed with an aligned address, a
  // misaligned one and QUEUE_EN cleared, and a queue one below full with
  // two pushes four cycles apart, the first of which fills it.
  localparam int KindFull = 0;
  localparam int KindMisaligned = 1;
  localparam int KindDisabled = 2;
  localparam int KindBelowFull = 3;
  localparam int Kinds = 4;

  int unsigned group[$];
  string kind_names[Kinds] = '{
      "full",
      "full, misaligned",
      "full, queue disabled",
      "one below full"
  };

  // ---------------------------------------------------------------------------
  // OWN QUEUE MODEL
  // ---------------------------------------------------------------------------
  // Kept from the ports alone while the test runs. The count grows by every
  // push the block accepts and falls in the cycle before the first ARVALID
  // of each row (interface, Requests). A transfer is decided against the
  // state at the start of its setup cycle, so an event of cycle E counts
  // for setup cycles from E+1 (interface, Registers). Each push is checked
  // against the rules on that state: PSLVERR, no wait state, PUSH_ERR with
  // every cause, the PUSH_ERR interrupt bit and the tag, and every STATUS,
  // REQ_TAG, PUSH_ERR and IRQ_STATUS read against the same state.
  bit active = 1'b0;
  int queued;
  int in_flight;
  bit queue_enabled;
  bit staged;
  logic [31:0] staged_addr;
  logic [15:0] tag;
  logic [3:0] causes;  // PUSH_ERR as the model has it
  logic [3:0] causes_known;  // bits of it that the rules fix
  bit irq_push_err;
  int unsigned bursts;  // AR bursts started since reset
  bit ar_held;

  // state at the setup edge of the transfer in progress
  bit setup_valid = 1'b0;
  longint unsigned setup_cycle;
  logic setup_write;
  logic [11:0] setup_addr;
  logic [31:0] setup_data;
  logic [3:0] setup_strobes;
  int setup_queued;
  int setup_in_flight;
  bit setup_enabled;
  bit setup_staged;
  logic [31:0] setup_staged_addr;
  logic [15:0] setup_tag;
  logic [3:0] setup_causes;
  logic [3:0] setup_causes_known;
  bit setup_irq;

  typedef struct {
    longint unsigned setup;
    int              queued;
    bit              accepted;
  } push_event_t;

  push_event_t     pushes                  [$];  // every push checked, in order
  longint unsigned pops                    [$];  // every pop cycle, in order
  longint unsigned ring_rd_setup = 0;
  int unsigned     model_failures = 0;
  int unsigned     model_checks = 0;
  int unsigned     unchecked_transfers = 0;

  function automatic void model_check(input bit ok, input string what);
    model_checks++;
    if (ok) begin
      env.checks++;
    end else begin
      model_failures++;
      env.check(1'b0, what);
    end
  endfunction

  function automatic void model_reset();
    queued = 0;
    in_flight = 0;
    queue_enabled = 1'b0;
    staged = 1'b0;
    staged_addr = '0;
    tag = '0;
    causes = '0;
    causes_known = '1;
    irq_push_err = 1'b0;
    bursts = 0;
    ar_held = 1'b0;
  endfunction

  initial model_reset();

  // A push decided against the state of its setup cycle
  function automatic void decide_push(input logic error, input longint unsigned done_cycle);
    bit full;
    bit misaligned;
    bit accept;
    logic [3:0] refused_causes;
    full = setup_queued >= int'(QUEUE_DEPTH);
    misaligned = setup_staged && setup_staged_addr % RowAlign != 0;
    accept = setup_enabled && setup_staged && !misaligned && !full;
    refused_causes = '0;
    refused_causes[PUSH_ERR_FULL] = full;
    refused_causes[PUSH_ERR_MISALIGNED] = misaligned;
    refused_causes[PUSH_ERR_NO_ADDR] = !setup_staged;
    refused_causes[PUSH_ERR_DISABLED] = !setup_enabled;
    model_check(error == !accept && done_cycle == setup_cycle + 1, $sformatf(
                "push set up in cycle %0d with %0d queued, QUEUE_EN %0d, address %h staged %0d: PSLVERR %0d after %0d wait states, expected %0d without wait states",
                setup_cycle,
                setup_queued,
                setup_enabled,
                setup_staged_addr,
                setup_staged,
                error,
                done_cycle - setup_cycle - 1,
                !accept
                ));
    pushes.push_back('{setup: setup_cycle, queued: setup_queued, accepted: !error});

    // The block's own decision moves the model on, so one wrong decision
    // fails once and the pushes after it are still judged on their own.
    if (!error) begin
      queued++;
      staged = 1'b0;
      tag++;
      model_check(queued <= int'(QUEUE_DEPTH), $sformatf(
                  "%0d requests queued after the push of cycle %0d", queued, setup_cycle));
    end else begin
      causes = refused_causes;
      // whether a missing address is also misaligned is not specified
      causes_known = '1;
      causes_known[PUSH_ERR_MISALIGNED] = setup_staged;
      irq_push_err = 1'b1;
    end
  endfunction

  function automatic void decide_transfer(input logic [31:0] rdata, input logic error,
                                          input longint unsigned done_cycle);
    logic [11:0] word;
    word = setup_addr & 12'hffc;
    if (setup_write && setup_strobes != 4'hf) begin
      unchecked_transfers++;
      return;
    end
    if (setup_write) begin
      if (word == REG_REQ_PUSH) decide_push(error, done_cycle);
      else if (!error && word == REG_CTRL) queue_enabled = setup_data[CTRL_QUEUE_EN];
      else if (!error && word == REG_REQ_ADDR) begin
        staged = 1'b1;
        staged_addr = setup_data;
      end else if (!error && word == REG_IRQ_STATUS && setup_data[IRQ_PUSH_ERR]) begin
        irq_push_err = 1'b0;
      end
      return;
    end
    case (word)
      REG_STATUS:
      model_check(!error && rdata == {15'h0, setup_staged, 8'(setup_in_flight), 8'(setup_queued)},
                  $sformatf(
                  "STATUS set up in cycle %0d read %h, the model has %0d queued, %0d in flight, staged %0d",
                  setup_cycle,
                  rdata,
                  setup_queued,
                  setup_in_flight,
                  setup_staged
                  ));
      REG_REQ_TAG:
      model_check(!error && rdata == {16'h0, setup_tag}, $sformatf(
                  "REQ_TAG set up in cycle %0d read %h, the model has %0d accepted pushes",
                  setup_cycle,
                  rdata,
                  setup_tag
                  ));
      REG_PUSH_ERR:
      model_check(
          !error && rdata[31:4] == '0 &&
                      (rdata[3:0] & setup_causes_known) == (setup_causes & setup_causes_known),
          $sformatf(
          "PUSH_ERR set up in cycle %0d read %h, the model has %b under %b",
          setup_cycle,
          rdata,
          setup_causes,
          setup_causes_known
          ));
      REG_IRQ_STATUS:
      model_check(!error && rdata[IRQ_PUSH_ERR] == setup_irq, $sformatf(
                  "IRQ_STATUS set up in cycle %0d read %h, the model has PUSH_ERR %0d",
                  setup_cycle,
                  rdata,
                  setup_irq
                  ));
      default: ;
    endcase
  endfunction

  always @(posedge env.clk) begin
    if (!active) begin
      setup_valid = 1'b0;
    end else if (env.in_reset) begin
      model_reset();
      if (setup_valid) unchecked_transfers++;
      setup_valid = 1'b0;
    end else begin
      // pop in the cycle before the first ARVALID of a row
      if (env.arvalid && !ar_held && bursts % HK_ROW_BURSTS == 0) begin
        model_check(queued > 0, $sformatf(
                    "row read starts in cycle %0d with no request queued", env.cycle));
        queued--;
        in_flight++;
        pops.push_back(env.cycle - 1);
      end
      if (env.arvalid && !ar_held) bursts++;
      ar_held = env.arvalid && !env.arready;

      // setup edge, the state as the transfer sees it
      if (env.psel && !env.penable) begin
        if (setup_valid) unchecked_transfers++;
        setup_valid = 1'b1;
        setup_cycle = env.cycle;
        setup_write = env.pwrite;
        setup_addr = env.paddr;
        setup_data = env.pwdata;
        setup_strobes = env.pstrb;
        setup_queued = queued;
        setup_in_flight = in_flight;
        setup_enabled = queue_enabled;
        setup_staged = staged;
        setup_staged_addr = staged_addr;
        setup_tag = tag;
        setup_causes = causes;
        setup_causes_known = causes_known;
        setup_irq = irq_push_err;
        if ((env.paddr & 12'hffc) == REG_RING_RD && env.pwrite) ring_rd_setup = env.cycle;
      end else if (env.psel && env.penable && env.pready && setup_valid) begin
        decide_transfer(env.prdata, env.pslverr, env.cycle);
        setup_valid = 1'b0;
      end

      // a write response counts from the next cycle
      if (env.bvalid && env.bready) begin
        model_check(in_flight > 0, $sformatf(
                    "write response in cycle %0d with no request in flight", env.cycle));
        in_flight--;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TRIALS
  // ---------------------------------------------------------------------------
  // Pushes checked in the trials, counted by kind, by the queue level that
  // the push would see without the pop, and by its setup cycle less the pop
  // cycle.
  int unsigned hits[int];

  function automatic int hit_key(input int kind, input int level, input int offset);
    return (kind * 64 + level) * 1024 + offset + 512;
  endfunction

  function automatic int unsigned hit_count(input int kind, input int level, input int offset);
    return hits.exists(hit_key(kind, level, offset)) ? hits[hit_key(kind, level, offset)] : 0;
  endfunction

  // One trial from reset. With a one-record ring and RING_RD held, request
  // 0 is written, 1 holds its record, 2 the other credit and 3 waits for a
  // credit with its row fetched, and requests 4 to 7 fill the queue (4 to 6
  // leave it one below full) (specification, Queue and fetch and Lane
  // ownership). RING_RD = 1 then lets request 1 write its record, request 3
  // start its lane work and, once that work is nearly done, request 4 leave
  // the queue. The probe pushes start at the given offset from the setup
  // cycle of the RING_RD write, and the trials are cycle for cycle the same
  // up to them. Returns the pop cycle of request 4 less that setup cycle.
  task automatic trial(input int kind, input int offset, output int pop_offset);
    logic [31:0] data;
    logic error;
    int unsigned waits;
    int unsigned first_push;
    int unsigned first_pop;
    longint unsigned start;
    longint unsigned pop_cycle;
    env.fresh_block(0);
    env.select_cal(env.catalog[group[0]].cal);
    for (int unsigned j = 0; j < 4; j++) begin
      env.push_catalog(group[j%group.size()], RowBase + 32'(j * 256));
    end
    env.wait_records(1, 20_000);
    env.cycles(2000);
    for (int unsigned j = 4; j < ((kind == KindBelowFull) ? 7 : 8); j++) begin
      env.push_catalog(group[j%group.size()], RowBase + 32'(j * 256));
    end
    env.reg_read(REG_STATUS, data);
    env.place_row(ProbeAddr, env.catalog[group[0]].row, 32'hff);
    env.place_row(SecondAddr, env.catalog[group[0]].row, 32'hff);
    env.reg_write(REG_REQ_ADDR, (kind == KindMisaligned) ? ProbeAddr + 32'h20 : ProbeAddr);
    if (kind == KindDisabled) env.reg_write(REG_CTRL, 32'h0);
    first_push = pushes.size();
    first_pop  = pops.size();
    env.write_ring_rd(1);
    while (env.cycle + 1 < ring_rd_setup + longint'(offset)) @(posedge env.clk);

    // probes, then the registers that show their outcome
    env.u_apb.write(REG_REQ_PUSH, ProbeWord, error, waits);
    if (kind == KindBelowFull) begin
      env.u_apb.write(REG_REQ_ADDR, SecondAddr, error, waits);
      env.u_apb.write(REG_REQ_PUSH, ProbeWord + 1, error, waits);
    end
    env.u_apb.read(REG_STATUS, data, error, waits);
    env.u_apb.read(REG_REQ_TAG, data, error, waits);
    env.u_apb.read(REG_PUSH_ERR, data, error, waits);
    env.u_apb.read(REG_IRQ_STATUS, data, error, waits);
    env.u_apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_PUSH_ERR), error, waits);
    env.u_apb.read(REG_IRQ_STATUS, data, error, waits);

    // the pop of request 4 and the probes seen from it
    start = env.cycle;
    while (pops.size() == first_pop && env.cycle - start < PopLimit) @(posedge env.clk);
    pop_offset = -Far;
    if (pops.size() == first_pop) begin
      env.check(1'b0, $sformatf("%s, offset %0d: request 4 not popped", kind_names[kind], offset));
    end else begin
      string outcomes;
      pop_cycle  = pops[first_pop];
      pop_offset = int'(pop_cycle - ring_rd_setup);
      outcomes   = "";
      for (int unsigned k = first_push; k < pushes.size(); k++) begin
        int level;
        int distance;
        if (pushes[k].setup < ring_rd_setup) continue;
        distance = int'(pushes[k].setup - pop_cycle);
        level = pushes[k].queued + ((pushes[k].setup > pop_cycle) ? 1 : 0);
        hits[hit_key(kind, level, distance)]++;
        outcomes = {
          outcomes,
          $sformatf(
              ", push at %0d with %0d queued %s",
              distance,
              pushes[k].queued,
              pushes[k].accepted ? "accepted" : "refused"
          )
        };
      end
      env.note($sformatf(
               "%s, pop %0d cycles after RING_RD%s", kind_names[kind], pop_offset, outcomes));
    end
    void'(env.drop_expected());
  endtask

  task automatic main();
    int pop_offset;
    int reference;
    env.start_catalog(16);
    env.shared_cal_group_checked(group, 3);
    active = 1'b1;

    for (int kind = 0; kind < Kinds; kind++) begin
      trial(kind, Far, reference);
      env.note($sformatf(
               "%s: request 4 leaves the queue %0d cycles after the RING_RD setup",
               kind_names[kind],
               reference
               ));
      for (int offset = reference - Before; offset <= reference + After; offset++) begin
        trial(kind, offset, pop_offset);
      end
    end

    // the pop cycle and its neighbours reached at the levels that matter
    for (int kind = 0; kind < Kinds; kind++) begin
      int level;
      level = (kind == KindBelowFull) ? int'(QUEUE_DEPTH) - 1 : int'(QUEUE_DEPTH);
      env.check(hit_count(kind, level, -1) != 0 && hit_count(kind, level, 0) != 0 && hit_count(
                kind, level, 1) != 0, $sformatf(
                "%s: pushes with %0d queued set up one cycle before, in and one after the pop: %0d, %0d, %0d",
                kind_names[kind],
                level,
                hit_count(
                    kind, level, -1
                ),
                hit_count(
                    kind, level, 0
                ),
                hit_count(
                    kind, level, 1
                )
                ));
    end
    env.check(hit_count(KindBelowFull, QUEUE_DEPTH, -1) != 0 && hit_count(
              KindBelowFull, QUEUE_DEPTH, 0) != 0 && hit_count(KindBelowFull, QUEUE_DEPTH, 1) != 0,
              $sformatf(
              "one below full: second pushes, the queue filled by the first, set up one cycle before, in and one after the pop: %0d, %0d, %0d",
              hit_count(
                  KindBelowFull, QUEUE_DEPTH, -1
              ),
              hit_count(
                  KindBelowFull, QUEUE_DEPTH, 0
              ),
              hit_count(
                  KindBelowFull, QUEUE_DEPTH, 1
              )
              ));
    env.check(model_failures == 0 && unchecked_transfers == 0, $sformatf(
              "queue model: %0d pushes and %0d pops, %0d checks, %0d failures, %0d transfers not judged",
              pushes.size(),
              pops.size(),
              model_checks,
              model_failures,
              unchecked_transfers
              ));
    env.finish();
  endtask
endmodule
