// Gate-level test of the synthesized hk_spec at production size, started from unknown state.
`timescale 1ps / 1ps
module tb_gates_spec;

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  // Icarus cannot read hk_pkg, so the sizes and packed layouts the bench
  // needs are repeated from it here.
  localparam int unsigned LANES = 8;
  localparam int unsigned ANGLES = 128;
  localparam int unsigned CHAINS = ANGLES / LANES;
  localparam int unsigned PEAKS = 4;
  localparam int unsigned STEER_DEPTH = 256;
  localparam int unsigned STEER_WORDS = LANES * STEER_DEPTH;
  localparam int unsigned SFU_LATENCY = 14;
  localparam int unsigned SPEC_CYCLES = ANGLES / 2 + SFU_LATENCY + 12;

  localparam int unsigned TAB_W = 47;  // tab_req_t
  localparam int unsigned CTX_W = 112;  // chol_ctx_t
  localparam int unsigned SFU_REQ_W = 34;  // sfu_req_t
  localparam int unsigned RESULT_W = 256;  // result_t
  localparam logic TAB_STEER = 1'b1;
  localparam logic TAB_CAL = 1'b0;

  localparam int unsigned HALF_PERIOD = 1250;  // 400 MHz in picoseconds
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned MAX_CASES = 64;
  localparam int unsigned RESET_CASE = 5;  // interrupted by a reset, then run again
  localparam int unsigned HOST_READS = 512;
  localparam int unsigned WATCHDOG = 200_000;

  `include "tb_gates_unit.svh"

  // ---------------------------------------------------------------------------
  // PORTS
  // ---------------------------------------------------------------------------
  logic [    TAB_W-1:0] tab = '0;
  wire  [         31:0] tab_rdata;
  logic                 steer_rd_en = 1'b0;
  logic                 steer_rd_sel = 1'b0;
  logic [          7:0] steer_rd_addr = '0;
  wire  [         31:0] steer_rdata         [LANES];
  wire  [ LANES*32-1:0] steer_rdata_bus;
  logic                 den_valid = 1'b0;
  logic [ LANES*32-1:0] den = '0;
  logic [          3:0] den_chain = '0;
  logic                 den_last = 1'b0;
  logic [    CTX_W-1:0] den_ctx = '0;
  wire  [SFU_REQ_W-1:0] sfu_req;
  wire                  sfu_res_valid;
  wire  [         31:0] sfu_res;
  wire                  res_valid;
  wire  [ RESULT_W-1:0] res;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_steer
    assign steer_rdata[lane] = steer_rdata_bus[32*lane+:32];
  end

  // ---------------------------------------------------------------------------
  // NETLIST
  // ---------------------------------------------------------------------------
  hk_spec u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tab_i          (tab),
      .tab_rdata_o    (tab_rdata),
      .steer_rd_en_i  (steer_rd_en),
      .steer_rd_sel_i (steer_rd_sel),
      .steer_rd_addr_i(steer_rd_addr),
      .steer_rdata_o  (steer_rdata_bus),
      .den_valid_i    (den_valid),
      .den_i          (den),
      .den_chain_i    (den_chain),
      .den_last_i     (den_last),
      .den_ctx_i      (den_ctx),
      .sfu_req_o      (sfu_req),
      .sfu_res_valid_i(sfu_res_valid),
      .sfu_res_i      (sfu_res),
      .res_valid_o    (res_valid),
      .res_o          (res)
  );

  // ---------------------------------------------------------------------------
  // CONTROL OUTPUTS
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    if (powered) begin
      if (control_sample(
              ^{res_valid, sfu_req[SFU_REQ_W-1]} === 1'bx,
              res_valid !== 1'b0 || sfu_req[SFU_REQ_W-1] !== 1'b0
          )) begin
        $display("ERROR cycle %0d: res_valid_o %b, sfu_req_o.valid %b", cycle, res_valid,
                 sfu_req[SFU_REQ_W-1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CASES
  // ---------------------------------------------------------------------------
  // Denominators and reciprocals of case c at c * ANGLES + angle, and its
  // record from the model's peak rule.
  int unsigned        case_count = 0;
  string              case_name      [       MAX_CASES];
  int                 case_exp       [       MAX_CASES];
  logic        [ 7:0] case_flags     [       MAX_CASES];
  logic        [15:0] case_tag       [       MAX_CASES];
  logic        [15:0] case_cell      [       MAX_CASES];
  int                 case_order     [       MAX_CASES];
  logic        [31:0] case_d         [MAX_CASES*ANGLES];
  logic        [31:0] case_recip     [MAX_CASES*ANGLES];
  int unsigned        case_peaks     [       MAX_CASES];
  logic        [ 7:0] case_flags_out [       MAX_CASES];
  logic        [15:0] case_angle     [ MAX_CASES*PEAKS];
  logic        [31:0] case_power     [ MAX_CASES*PEAKS];

  task automatic load_cases(input string path);
    int fd;
    int got;
    int index;
    int exponent;
    int order;
    logic [31:0] word0;
    logic [31:0] word1;
    logic [31:0] word2;
    logic [31:0] word3;
    string name;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check(1'b0, $sformatf("cannot open vector file %s", path));
      return;
    end
    got = $fscanf(fd, "%d\n", case_count);
    if (got != 1 || case_count == 0 || case_count > MAX_CASES) begin
      check(1'b0, $sformatf("bad case count in %s", path));
      case_count = 0;
      $fclose(fd);
      return;
    end
    for (int unsigned c = 0; c < case_count; c++) begin
      got =
          $fscanf(fd, "%d %d %h %h %h %d %s\n", index, exponent, word0, word1, word2, order, name);
      if (got != 7 || index != int'(c)) begin
        check(1'b0, $sformatf("bad header of case %0d in %s", c, path));
        case_count = c;
        break;
      end
      case_exp[c]   = exponent;
      case_flags[c] = word0[7:0];
      case_tag[c]   = word1[15:0];
      case_cell[c]  = word2[15:0];
      case_order[c] = order;
      case_name[c]  = name;
      for (int unsigned a = 0; a < ANGLES; a++) begin
        got = $fscanf(fd, "%h %h\n", word0, word1);
        check(got == 2, $sformatf("denominator %0d of case %0d", a, c));
        case_d[c*ANGLES+a] = word0;
        case_recip[c*ANGLES+a] = word1;
      end
      got = $fscanf(fd, "%h %h", word0, word1);
      check(got == 2, $sformatf("record of case %0d", c));
      case_peaks[c] = word0;
      case_flags_out[c] = word1[7:0];
      for (int unsigned i = 0; i < PEAKS; i++) begin
        got = $fscanf(fd, "%h %h", word2, word3);
        check(got == 2, $sformatf("peak %0d of case %0d", i, c));
        case_angle[c*PEAKS+i] = word2[15:0];
        case_power[c*PEAKS+i] = word3;
      end
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // SPECIAL-FUNCTION STAND-IN
  // ---------------------------------------------------------------------------
  // The reciprocal of every denominator comes with the case. The request is
  // read at the falling edge and its result leaves SFU_LATENCY rising edges
  // later, as from the unit's pipeline.
  logic            [SFU_LATENCY-1:0] sfu_valid_pipe = '0;
  logic            [           31:0] sfu_value_pipe                                   [SFU_LATENCY];
  logic                              sfu_valid_s;
  logic            [           32:0] sfu_op_x_s;
  int                                current_case = 0;
  longint unsigned                   last_cycle = 0;  // cycle of the last denominator
  int unsigned                       sfu_issues = 0;
  longint                            sfu_offset = -1;

  always @(negedge clk) begin
    sfu_valid_s <= sfu_req[SFU_REQ_W-1];
    sfu_op_x_s  <= sfu_req[32:0];
  end

  function automatic logic [31:0] recip_lookup(input logic [31:0] x);
    for (int unsigned a = 0; a < ANGLES; a++) begin
      if (case_d[current_case*ANGLES+a] === x) return case_recip[current_case*ANGLES+a];
    end
    check(1'b0, $sformatf(
          "reciprocal of %08h, which is no denominator of case %s", x, case_name[current_case]));
    return 'x;
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      sfu_valid_pipe <= '0;
    end else begin
      sfu_valid_pipe <= {sfu_valid_pipe[SFU_LATENCY-2:0], sfu_valid_s === 1'b1};
      for (int unsigned i = 1; i < SFU_LATENCY; i++) sfu_value_pipe[i] <= sfu_value_pipe[i-1];
      sfu_value_pipe[0] <= 'x;
      if (sfu_valid_s !== 1'b0) begin
        check(sfu_valid_s === 1'b1 && sfu_op_x_s[32] === 1'b0, $sformatf(
              "special-function request valid %b op %b, expected a reciprocal",
              sfu_valid_s,
              sfu_op_x_s[32]
              ));
        sfu_value_pipe[0] <= recip_lookup(sfu_op_x_s[31:0]);
        // the n-th reciprocal of a record issues at one fixed offset plus n
        if (sfu_offset < 0) begin
          sfu_offset = longint'(cycle - last_cycle) - sfu_issues;
        end else begin
          check(longint'(cycle - last_cycle) - sfu_issues == sfu_offset, $sformatf(
                "reciprocal %0d issued %0d cycles after the last denominator, offset %0d",
                sfu_issues,
                cycle - last_cycle,
                sfu_offset
                ));
        end
        sfu_issues++;
      end
    end
  end

  assign sfu_res_valid = sfu_valid_pipe[SFU_LATENCY-1];
  assign sfu_res = sfu_value_pipe[SFU_LATENCY-1];

  // ---------------------------------------------------------------------------
  // RECORD CHECK
  // ---------------------------------------------------------------------------
  bit              expect_record = 1'b0;
  longint unsigned expect_cycle = 0;
  int unsigned     records = 0;
  int unsigned     records_matched = 0;
  int unsigned     records_different = 0;

  function automatic string record_text(input logic [RESULT_W-1:0] bits);
    string text;
    text = $sformatf(
        "tag %h cell %h flags %h count %h exp %h",
        bits[15:0],
        bits[31:16],
        bits[39:32],
        bits[47:40],
        bits[63:48]
    );
    for (int unsigned i = 0; i < PEAKS; i++) begin
      text = {text, $sformatf(" %h:%h", bits[64+16*i+:16], bits[128+32*i+:32])};
    end
    return text;
  endfunction

  always @(negedge clk) begin
    if (rst_n === 1'b1 && res_valid !== 1'b0) begin
      logic [RESULT_W-1:0] want;
      records++;
      if (!expect_record || res_valid !== 1'b1) begin
        check(1'b0, $sformatf("res_valid_o %b without a case", res_valid));
      end else begin
        int c;
        c = current_case;
        expect_record = 1'b0;
        check(cycle == expect_cycle, $sformatf(
              "record %0d cycles after the last denominator, expected %0d",
              cycle - last_cycle,
              SPEC_CYCLES
              ));
        check(sfu_issues == case_peaks[c], $sformatf(
              "case %s: %0d reciprocals for %0d peaks", case_name[c], sfu_issues, case_peaks[c]));
        want = '0;
        want[15:0] = case_tag[c];
        want[31:16] = case_cell[c];
        want[39:32] = case_flags_out[c];
        want[47:40] = 8'(case_peaks[c]);
        want[63:48] = 16'(case_exp[c]);
        for (int unsigned i = 0; i < PEAKS; i++) begin
          want[64+16*i+:16]  = case_angle[c*PEAKS+i];
          want[128+32*i+:32] = case_power[c*PEAKS+i];
        end
        if (res === want) begin
          records_matched++;
          checks++;
        end else begin
          records_different++;
          check(1'b0, $sformatf(
                "case %s: record %s, model %s", case_name[c], record_text(res), record_text(want)));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STEERING TABLE
  // ---------------------------------------------------------------------------
  // Word w sits in bank w / STEER_DEPTH at address w % STEER_DEPTH. The
  // words written are the bench's own pseudo-random data.
  logic        [31:0] table_model     [STEER_WORDS];
  int unsigned        host_reads = 0;
  int unsigned        steer_reads = 0;

  function automatic logic [TAB_W-1:0] tab_request(
      input logic write, input logic sel, input int unsigned word, input logic [31:0] data);
    return {1'b1, write, sel, 12'(word), data};
  endfunction

  task automatic idle_table();
    tab <= '0;
    steer_rd_en <= 1'b0;
    steer_rd_sel <= 1'b0;
    steer_rd_addr <= '0;
  endtask

  task automatic table_write(input int unsigned word, input logic [31:0] data);
    @(posedge clk);
    tab <= tab_request(1'b1, TAB_STEER, word, data);
    table_model[word] = data;
    @(posedge clk);
    idle_table();
  endtask

  // The word comes two edges after the access and holds until the next read.
  task automatic table_read(input int unsigned word);
    @(posedge clk);
    tab <= tab_request(1'b0, TAB_STEER, word, 32'h0);
    @(posedge clk);
    idle_table();
    @(posedge clk);
    @(negedge clk);
    host_reads++;
    check(tab_rdata === table_model[word], $sformatf(
          "table word %0d reads %h, written %h", word, tab_rdata, table_model[word]));
  endtask

  // Every bank at one address, with the data in the next cycle.
  task automatic steer_read(input int unsigned address);
    @(posedge clk);
    steer_rd_en   <= 1'b1;
    steer_rd_sel  <= 1'b1;
    steer_rd_addr <= 8'(address);
    @(posedge clk);
    idle_table();
    @(negedge clk);
    steer_reads++;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      check(steer_rdata[lane] === table_model[lane*STEER_DEPTH+address], $sformatf(
            "steering read bank %0d address %0d gives %h, written %h",
            lane,
            address,
            steer_rdata[lane],
            table_model[lane*STEER_DEPTH+address]
            ));
    end
  endtask

  task automatic table_test();
    logic [31:0] held;
    // every word, banks in turn, with gaps
    for (int unsigned k = 0; k < STEER_WORDS; k++) begin
      int unsigned word;
      word = (k % LANES) * STEER_DEPTH + k / LANES;
      table_write(word, $urandom());
      if ($urandom_range(0, 3) == 0) @(posedge clk);
    end

    // a calibration access must not reach the steering table
    @(posedge clk);
    tab <= tab_request(1'b1, TAB_CAL, 0, ~table_model[0]);
    @(posedge clk);
    tab <= tab_request(1'b0, TAB_CAL, 1, 32'h0);
    @(posedge clk);
    idle_table();

    // every address of every bank through the steering port
    for (int unsigned address = 0; address < STEER_DEPTH; address++) steer_read(address);

    // host reads, the read data held between them
    for (int unsigned k = 0; k < HOST_READS; k++) begin
      table_read((k == 0) ? 0 : (k == 1) ? STEER_WORDS - 1 : $urandom_range(0, STEER_WORDS - 1));
      held = tab_rdata;
      repeat ($urandom_range(
          0, 3
      )) begin
        @(negedge clk);
        check(tab_rdata === held, "table read data not held");
      end
    end

    // writes and reads of one bank back to back
    for (int unsigned k = 0; k < 64; k++) begin
      int unsigned word;
      word = $urandom_range(0, STEER_WORDS - 1);
      table_write(word, $urandom());
      if (k % 2) table_read(word);
      else steer_read(word % STEER_DEPTH);
    end
  endtask

  // ---------------------------------------------------------------------------
  // DENOMINATORS
  // ---------------------------------------------------------------------------
  // Chains in ascending or shuffled order, a random context around the
  // fields the record takes.
  task automatic present_case(input int unsigned c);
    int unsigned order[CHAINS];
    int unsigned pick;
    int unsigned swap;
    logic [CTX_W-1:0] den_context;
    for (int unsigned i = 0; i < CHAINS; i++) order[i] = i;
    if (case_order[c] != 0) begin
      for (int unsigned i = CHAINS - 1; i > 0; i--) begin
        pick = $urandom_range(0, i);
        swap = order[i];
        order[i] = order[pick];
        order[pick] = swap;
      end
    end
    for (int unsigned i = 0; i < CHAINS; i++) begin
      @(posedge clk);
      if (i == 0) begin
        current_case = c;
        sfu_issues   = 0;
      end
      den_context = {$urandom(), $urandom(), $urandom(), $urandom()};
      den_context[79:64] = case_tag[c];
      den_context[95:80] = case_cell[c];
      den_context[55:48] = case_flags[c];
      den_context[47:32] = 16'(case_exp[c]);
      den_valid <= 1'b1;
      den_chain <= 4'(order[i]);
      den_last  <= (i == CHAINS - 1);
      den_ctx   <= den_context;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        den[32*lane+:32] <= case_d[c*ANGLES+lane*CHAINS+order[i]];
      end
      if (i == CHAINS - 1) begin
        last_cycle = cycle + 1;
        expect_cycle = last_cycle + SPEC_CYCLES;
        expect_record = 1'b1;
      end
    end
    @(posedge clk);
    den_valid <= 1'b0;
    den_last <= 1'b0;
    den <= '0;
    den_chain <= '0;
  endtask

  // Steering reads go on while the search runs, as substitution reads the
  // table for the next request.
  task automatic wait_record();
    while (expect_record && cycle <= expect_cycle + 2)
      steer_read($urandom_range(0, STEER_DEPTH - 1));
    check(!expect_record, $sformatf("case %s: no record", case_name[current_case]));
    expect_record = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // TEST
  // ---------------------------------------------------------------------------
  // From unknown state: reset, a table write in the first cycle out of
  // reset, the table test, then every case with a reset in the middle of one.
  initial begin
    string path;
    int unsigned runs;
    int unsigned table_reads;
    if (!$value$plusargs("spec_vectors=%s", path)) path = "build/vectors/spec/spec_prod.txt";
    load_cases(path);

    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    table_test();
    $display("GATES table: %0d words written, %0d steering reads of %0d banks, %0d host reads",
             STEER_WORDS, steer_reads, LANES, host_reads);

    runs = 0;
    table_reads = steer_reads;
    for (int unsigned c = 0; c < case_count; c++) begin
      repeat ($urandom_range(0, 4)) @(posedge clk);
      present_case(c);
      runs++;
      if (c == RESET_CASE) begin
        // reset in mid-search, then a table read and the same case at once
        repeat ($urandom_range(1, SPEC_CYCLES - 4)) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        expect_record = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        fork
          table_read($urandom_range(0, STEER_WORDS - 1));
          present_case(c);
        join
        runs++;
      end
      wait_record();
    end
    repeat (SFU_LATENCY + 4) @(posedge clk);
    check(case_count != 0 && records_matched == case_count && records == case_count, $sformatf(
          "%0d cases, %0d records, %0d equal", case_count, records, records_matched));
    $display(
        "GATES cases: %0d cases in %0d runs, one cut by a reset, %0d records, %0d equal to the model, %0d different, %0d steering reads beside them",
        case_count, runs, records, records_matched, records_different, steer_reads - table_reads);
    finish();
  end

endmodule
