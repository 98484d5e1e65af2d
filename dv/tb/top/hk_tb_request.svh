// -----------------------------------------------------------------------------
// VECTOR FILES
// -----------------------------------------------------------------------------
string vector_dir = "build/vectors/model";
bit vector_dir_read = 1'b0;  // +vectors taken, later changes of vector_dir kept

// A program may open a file at time zero, before or after this block runs,
// so whichever comes first takes +vectors.
initial begin
  string dir;
  if (!vector_dir_read && $value$plusargs("vectors=%s", dir)) vector_dir = dir;
  vector_dir_read = 1'b1;
end

function automatic string vector_path(input string name);
  string dir;
  if (!vector_dir_read && $value$plusargs("vectors=%s", dir)) vector_dir = dir;
  vector_dir_read = 1'b1;
  return {vector_dir, "/", name};
endfunction

function automatic int open_vector(input string name);
  int fd;
  fd = $fopen(vector_path(name), "r");
  if (fd == 0) begin
    $display("ERROR cannot open vector file %s", vector_path(name));
  end
  return fd;
endfunction

// One 32-bit word per line.
function automatic bit read_words(input string name, output logic [31:0] words[$]);
  int fd;
  string line;
  bit ok;
  words.delete();
  fd = open_vector(name);
  if (fd == 0) return 1'b0;
  ok = 1'b1;
  while ($fgets(
      line, fd
  ) != 0) begin
    logic [31:0] word;
    if ($sscanf(line, "%h", word) == 1) begin
      words.push_back(word);
    end else begin
      check(1'b0, $sformatf("%s line %0d: unparsed line %s", name, words.size() + 1, line));
      ok = 1'b0;
    end
  end
  $fclose(fd);
  return ok;
endfunction

// -----------------------------------------------------------------------------
// EXPECTED RECORDS AND REQUEST CATALOG
// -----------------------------------------------------------------------------
typedef struct {
  int unsigned  index;  // n of the record file, counted from reset
  logic [31:0]  addr;
  record_bits_t bits;
  string        name;
} expected_t;

// A request as the model ran it, so the bench can push it again in its own
// sequences. Only the tag field of the record changes with the push order.
typedef struct {
  string        name;
  int           row;
  int unsigned  error_beat;
  int           cal;         // calibration table index, -1 for the reset identity
  logic [15:0]  lambda;
  logic [15:0]  cell_idx;
  record_bits_t bits;
} catalog_t;

logic [31:0] row_words[$];
logic [31:0] cal_words[$];
logic [31:0] steer_words[$];
expected_t expect_queue[$];
catalog_t catalog[$];

// -----------------------------------------------------------------------------
// STATE SINCE THE LAST RESET
// -----------------------------------------------------------------------------
typedef struct {
  record_bits_t    bits;
  logic [31:0]     addr;
  longint unsigned rlast_cycle;
  longint unsigned wlast_cycle;
  longint unsigned latency;
  bit              ring_clear;   // the ring could not have delayed this record
  bit              push_clear;   // the same with RING_RD as it was at the push
  logic [1:0]      resp;
} seen_t;

logic [31:0] accepted_rows[$];  // row address of every accepted push, tag order
int unsigned accepted_ring_rd[$];  // RING_RD at each accepted push
seen_t seen[$];  // records since reset, in write order
seen_t seen_all[$];  // records of the whole test
int unsigned ar_base = 0;
int unsigned read_base = 0;
int unsigned write_base = 0;
int unsigned tag_next = 0;
int unsigned ring_log_now = 0;
logic [31:0] ring_base_now = '0;
int unsigned ring_rd_now = 0;
int unsigned monitor_busy = 0;
bit record_verbose = 1'b1;  // print every record comparison
bit monitor_consume = 1'b0;  // monitor advances RING_RD itself
int unsigned records_matched = 0;
int unsigned records_mismatched = 0;
int unsigned records_unchecked = 0;  // written before a reset and never checked

// RING_RD as the host wrote it, with the cycle each value took effect.
longint unsigned ring_rd_cycles[$];
int unsigned ring_rd_values[$];

function automatic void note_ring_rd(input int unsigned value);
  ring_rd_now = value;
  ring_rd_cycles.push_back(cycle);
  ring_rd_values.push_back(value);
endfunction

function automatic int unsigned ring_rd_at(input longint unsigned when);
  int unsigned value;
  value = 0;
  foreach (ring_rd_cycles[k]) begin
    if (ring_rd_cycles[k] <= when) value = ring_rd_values[k];
  end
  return value;
endfunction

task automatic write_ring_rd(input int unsigned value);
  reg_write(REG_RING_RD, 32'(value));
  note_ring_rd(value);
endtask

// A reset returns the bookkeeping to the block's reset state. The port
// model logs are append-only, so later indices count from here.
function automatic void request_epoch();
  records_unchecked += u_mem.write_log.size() - write_base - seen.size();
  tag_next = 0;
  accepted_rows.delete();
  accepted_ring_rd.delete();
  seen.delete();
  ar_base = u_mem.ar_log.size();
  read_base = u_mem.read_log.size();
  write_base = u_mem.write_log.size();
  ring_log_now = 0;
  ring_base_now = '0;
  ring_rd_now = 0;
  ring_rd_cycles.delete();
  ring_rd_values.delete();
  ring_rd_cycles.push_back(cycle);
  ring_rd_values.push_back(0);
endfunction

// At the end of a test every written record is checked and none is
// expected any more.
function automatic void check_records_closed();
  int unsigned unchecked;
  unchecked = records_unchecked + u_mem.write_log.size() - write_base - seen.size();
  check(unchecked == 0 && expect_queue.size() == 0, $sformatf(
        "records at the end: %0d written and not checked, %0d expected and not written",
        unchecked,
        expect_queue.size()
        ));
endfunction

// Expected records that a reset in mid-traffic abandons.
function automatic int unsigned drop_expected();
  int unsigned count;
  count = expect_queue.size();
  expect_queue.delete();
  return count;
endfunction

// -----------------------------------------------------------------------------
// MEMORY AND TABLES
// -----------------------------------------------------------------------------
// Element i of a row at addr + 4i. The error beat answers SLVERR.
function automatic void place_row(input logic [31:0] addr, input int row,
                                  input int unsigned error_beat);
  for (int unsigned beat = 0; beat < HK_ROW_BEATS; beat++) begin
    logic [HK_AXI_DATA_W-1:0] data;
    logic [31:0] beat_addr;
    for (int unsigned k = 0; k < HK_ELEMS_PER_BEAT; k++) begin
      data[32*k+:32] = row_words[row*HK_ROW_LEN+beat*HK_ELEMS_PER_BEAT+k];
    end
    beat_addr = addr + 32'(beat * (HK_AXI_DATA_W / 8));
    u_mem.write_beat(beat_addr, data);
    if (beat == error_beat) u_mem.read_resp[beat_addr>>4] = RESP_SLVERR;
    else if (u_mem.read_resp.exists(beat_addr >> 4)) u_mem.read_resp.delete(beat_addr >> 4);
  end
endfunction

task automatic load_table(input logic table_sel, input int unsigned index);
  int unsigned length;
  length = table_sel ? HK_STEER_WORDS : HK_ROW_LEN;
  reg_write(REG_TAB_ADDR, {15'h0, table_sel, 16'h0});
  for (int unsigned k = 0; k < length; k++) begin
    if (table_sel) reg_write(REG_TAB_DATA, steer_words[index*length+k]);
    else reg_write(REG_TAB_DATA, cal_words[index*length+k]);
  end
endtask

// Calibration back to the reset identity, for the bench's own sequences.
task automatic load_identity_cal();
  reg_write(REG_TAB_ADDR, 32'h0);
  for (int unsigned k = 0; k < HK_ROW_LEN; k++) reg_write(REG_TAB_DATA, 32'h0000_3c00);
endtask

// Calibration word k of the model's table cal, -1 for the reset identity
function automatic logic [31:0] model_cal_word(input int cal, input int unsigned k);
  return (cal < 0) ? 32'h0000_3c00 : cal_words[cal*HK_ROW_LEN+k];
endfunction

// -----------------------------------------------------------------------------
// RECORD MONITOR
// -----------------------------------------------------------------------------
// Runs for the whole test. Each write response is matched with the next
// expected record: address, all 256 bits, tag order, the row reads of its
// request and the cycles from the RLAST of its row to its WLAST.
task automatic record_monitor();
  forever begin
    @(posedge clk);
    while (!in_reset && u_mem.write_log.size() > write_base + seen.size()) begin
      monitor_busy++;
      check_record(seen.size(), u_mem.write_log[write_base+seen.size()]);
      if (monitor_consume) write_ring_rd(seen.size());
      monitor_busy--;
    end
  end
endtask

function automatic void check_record(input int unsigned n, input write_event_t entry);
  seen_t record;
  int unsigned read_index;
  bit ok;
  record.bits = {entry.data[1], entry.data[0]};
  record.addr = entry.addr;
  record.wlast_cycle = entry.wlast_cycle;
  record.resp = entry.resp;
  record.rlast_cycle = 0;
  record.latency = 0;
  record.ring_clear = 1'b0;
  record.push_clear = 1'b0;

  // the row of this request ends with the RLAST of its last burst
  read_index = read_base + n * HK_ROW_BURSTS + HK_ROW_BURSTS - 1;
  if (read_index < u_mem.read_log.size()) begin
    record.rlast_cycle = u_mem.read_log[read_index].last_cycle;
    record.latency = entry.wlast_cycle - record.rlast_cycle;
    // Two result credits: the ring can hold this record back directly or
    // through either of the two before it, so it counts as clear only with
    // room for all three.
    record.ring_clear = int'(n) + 2 - int'(ring_rd_at(record.rlast_cycle)) < (1 << ring_log_now);
    if (n < accepted_ring_rd.size()) begin
      record.push_clear = int'(n) + 2 - int'(accepted_ring_rd[n]) < (1 << ring_log_now);
    end
  end else begin
    check(1'b0, $sformatf("record %0d written before its row was read", n));
  end

  check(entry.beats == HK_RECORD_BEATS, $sformatf(
        "record %0d has %0d write beats, expected %0d", n, entry.beats, HK_RECORD_BEATS));

  if (expect_queue.size() == 0) begin
    check(1'b0, $sformatf(
          "record %0d at %h not expected: %s", n, entry.addr, record_text(record.bits)));
  end else begin
    expected_t wanted;
    string verdict;
    string text;
    wanted = expect_queue.pop_front();
    ok = record.bits == wanted.bits && entry.addr == wanted.addr && wanted.index == n;
    if (ok) begin
      records_matched++;
      verdict = "equal";
    end else begin
      records_mismatched++;
      verdict = "DIFFERENT";
    end
    if (record_verbose || !ok) begin
      text = $sformatf(
          "record %0d (%s) at %h, model %0d at %h: %s",
          n,
          wanted.name,
          entry.addr,
          wanted.index,
          wanted.addr,
          verdict
      );
      text = {text, "\n    rtl   ", record_text(record.bits)};
      text = {text, "\n    model ", record_text(wanted.bits)};
      check(ok, text);
    end else begin
      checks++;
    end
  end

  // tag order and the row reads of the request with this tag
  check(record_tag(record.bits) == 16'(n), $sformatf(
        "record %0d since reset carries tag %0d, tag order gives %0d",
        n,
        record_tag(
            record.bits
        ),
        16'(n)
        ));
  if (n < accepted_rows.size()) begin
    for (int unsigned burst = 0; burst < HK_ROW_BURSTS; burst++) begin
      int unsigned index;
      index = ar_base + n * HK_ROW_BURSTS + burst;
      if (index >= u_mem.ar_log.size()) begin
        check(1'b0, $sformatf("record %0d: read burst %0d was never issued", n, burst));
      end else if (u_mem.ar_log[index].addr != accepted_rows[n] + 32'(burst * HK_BURST_BYTES)) begin
        check(1'b0, $sformatf(
              "record %0d: read burst %0d at %h, its row is at %h",
              n,
              burst,
              u_mem.ar_log[index].addr,
              accepted_rows[n]
              ));
      end else begin
        checks++;
      end
    end
  end else begin
    check(1'b0, $sformatf("record %0d written with %0d pushes accepted", n, accepted_rows.size()));
  end

  seen.push_back(record);
  seen_all.push_back(record);
endfunction

// Wait until the given number of records since reset have their write
// response and the monitor has checked them.
task automatic wait_records(input int unsigned count, input longint unsigned limit_cycles);
  longint unsigned start;
  start = cycle;
  while (seen.size() < count || monitor_busy != 0 ||
         u_mem.write_log.size() > write_base + seen.size()) begin
    @(posedge clk);
    if (cycle - start > limit_cycles) begin
      check(1'b0, $sformatf("%0d of %0d records after %0d cycles", seen.size(), count, limit_cycles
            ));
      return;
    end
  end
endtask

// The same for every push accepted since reset, with no record left expected.
task automatic wait_all(input string what, input longint unsigned limit_cycles);
  wait_records(accepted_rows.size(), limit_cycles);
  check(expect_queue.size() == 0, $sformatf(
        "%s: %0d records still expected", what, expect_queue.size()));
endtask

// Poll STATUS until the queue level satisfies the condition.
task automatic wait_queue(input bit below_depth, input int unsigned level,
                          input longint unsigned limit_cycles);
  longint unsigned start;
  logic [31:0] status;
  start = cycle;
  forever begin
    reg_read(REG_STATUS, status);
    if (below_depth ? status[7:0] < QUEUE_DEPTH : status[7:0] == level) break;
    if (cycle - start > limit_cycles) begin
      if (below_depth) begin
        check(1'b0, $sformatf(
              "queue level %0d, waited %0d cycles for it to fall below %0d",
              status[7:0],
              limit_cycles,
              QUEUE_DEPTH
              ));
      end else begin
        check(1'b0, $sformatf(
              "queue level %0d, waited %0d cycles for it to reach %0d",
              status[7:0],
              limit_cycles,
              level
              ));
      end
      return;
    end
  end
endtask

// -----------------------------------------------------------------------------
// HOST SCRIPT
// -----------------------------------------------------------------------------
bit script_gaps = 1'b0;  // random idle cycles between script lines
logic [31:0] gap_state = 32'h1b87_3593;
longint unsigned script_wait_limit = 400_000;
int unsigned script_lines = 0;

function automatic int unsigned script_gap();
  gap_state = xorshift32(gap_state);
  return (gap_state % 4 == 0) ? gap_state[15:8] % 200 : 0;
endfunction

function automatic bit load_script_files(input string name);
  int fd;
  string line;
  bit ok;
  ok = read_words({name, "_rows.hex"}, row_words);
  ok &= read_words({name, "_cal.hex"}, cal_words);
  ok &= read_words({name, "_steer.hex"}, steer_words);
  expect_queue.delete();
  fd = open_vector({name, "_records.txt"});
  if (fd == 0) return 1'b0;
  while ($fgets(
      line, fd
  ) != 0) begin
    expected_t wanted;
    int unsigned index;
    logic [31:0] addr;
    record_bits_t bits;
    if ($sscanf(line, "%d %h %h", index, addr, bits) == 3) begin
      wanted.index = index;
      wanted.addr  = addr;
      wanted.bits  = bits;
      wanted.name  = $sformatf("%s record line %0d", name, expect_queue.size());
      expect_queue.push_back(wanted);
    end else if (line.getc(0) != "#") begin
      check(1'b0, $sformatf("%s_records.txt: unparsed line %s", name, line));
      ok = 1'b0;
    end
  end
  $fclose(fd);
  check(ok && expect_queue.size() != 0, $sformatf(
        "%s: %0d row words, %0d calibration words, %0d steering words, %0d records loaded",
        name,
        row_words.size(),
        cal_words.size(),
        steer_words.size(),
        expect_queue.size()
        ));
  return ok && expect_queue.size() != 0;
endfunction

// Replay a host script. The catalog collects every accepted push with the
// row, tables and record it had, in record order. Without execute the
// script is only read to fill the catalog.
task automatic run_script(input string name, input bit execute);
  int fd;
  string line;
  int line_number;
  int cal_now;
  logic [31:0] staged_addr;
  int unsigned expected_total;
  int unsigned placed_row[logic [31:0]];
  int unsigned placed_beat[logic [31:0]];
  record_bits_t catalog_bits[$];

  if (!load_script_files(name)) begin
    check(1'b0, $sformatf("vector files of script %s missing", name));
    return;
  end
  foreach (expect_queue[k]) catalog_bits.push_back(expect_queue[k].bits);
  expected_total = expect_queue.size();
  fd = open_vector({name, ".txt"});
  if (fd == 0) begin
    check(1'b0, $sformatf("script %s missing", name));
    return;
  end
  if (execute) $display("NOTE cycle %0d: replaying %s", cycle, vector_path({name, ".txt"}));
  cal_now = -1;
  staged_addr = '0;
  line_number = 0;
  while ($fgets(
      line, fd
  ) != 0) begin
    string op;
    int fields;
    logic [31:0] a, b, c, d;
    line_number++;
    if (line.len() == 0 || line.getc(0) == "#" || line.getc(0) == "\n") begin
      if (execute && line.len() > 2 && line.getc(0) == "#") begin
        $write("NOTE script: %s", line.substr(2, line.len() - 1));
      end
      continue;
    end
    // The simulator's $sscanf gives -1 when a line ends before its format,
    // so each line is read with the format of its operation. Row and table
    // numbers are decimal, everything else hexadecimal.
    void'($sscanf(line, "%s", op));
    a = '0;
    b = '0;
    c = '0;
    d = '0;
    case (op)
      "W": fields = $sscanf(line, "%s %h %h %h", op, a, b, c);
      "M": fields = $sscanf(line, "%s %h %d %h", op, a, b, c);
      "R": fields = $sscanf(line, "%s %h %h %h %h", op, a, b, c, d);
      "T": fields = $sscanf(line, "%s %h %d", op, a, b);
      "WAITQ", "WAITREC", "BERR": fields = 2;
      default: fields = 1;
    endcase
    if (!execute) begin
      if (op == "T" && !a[0]) cal_now = int'(b);
      if (op == "M") begin
        placed_row[a]  = b;
        placed_beat[a] = c;
      end
      if (op == "RST") cal_now = -1;
      if (op == "W" && a[11:0] == REG_REQ_ADDR && c[0] == 1'b0) staged_addr = b;
      if (op == "W" && a[11:0] == REG_REQ_PUSH && c[0] == 1'b0) begin
        catalog_t entry;
        entry.name = $sformatf("%s push %0d", name, catalog.size());
        entry.row = placed_row.exists(staged_addr) ? int'(placed_row[staged_addr]) : -1;
        entry.error_beat = placed_beat.exists(staged_addr) ? placed_beat[staged_addr] : 32'hff;
        entry.cal = cal_now;
        entry.lambda = b[31:16];
        entry.cell_idx = b[15:0];
        entry.bits = (catalog_bits.size() != 0) ? catalog_bits.pop_front() : '0;
        catalog.push_back(entry);
      end
      continue;
    end
    script_lines++;
    if (script_gaps) cycles(script_gap());
    if (op == "W" && fields >= 4) begin
      logic error;
      int unsigned waits;
      u_apb.write(a[11:0], b, error, waits);
      check(error == c[0], $sformatf(
            "%s line %0d: write %h to %03h PSLVERR %0d, model %0d",
            name,
            line_number,
            b,
            a[11:0],
            error,
            c[0]
            ));
      if (!error) begin
        wait_checks++;
        if (waits != expected_waits(a[11:0])) begin
          check(1'b0, $sformatf(
                "%s line %0d: write to %03h took %0d wait states, expected %0d",
                name,
                line_number,
                a[11:0],
                waits,
                expected_waits(
                    a[11:0]
                )
                ));
        end
        case (a[11:0])
          REG_REQ_ADDR: staged_addr = b;
          REG_REQ_PUSH: begin
            catalog_t entry;
            accepted_rows.push_back(staged_addr);
            accepted_ring_rd.push_back(ring_rd_now);
            tag_next++;
            entry.name = $sformatf("%s push %0d", name, catalog.size());
            entry.row = placed_row.exists(staged_addr) ? int'(placed_row[staged_addr]) : -1;
            entry.error_beat = placed_beat.exists(staged_addr) ? placed_beat[staged_addr] : 32'hff;
            entry.cal = cal_now;
            entry.lambda = b[31:16];
            entry.cell_idx = b[15:0];
            entry.bits = (catalog_bits.size() != 0) ? catalog_bits.pop_front() : '0;
            catalog.push_back(entry);
          end
          REG_RING_LOG: ring_log_now = b[3:0];
          REG_RING_BASE: ring_base_now = {b[31:5], 5'h0};
          REG_RING_RD: note_ring_rd(b[15:0]);
          default: ;
        endcase
      end
    end else if (op == "R" && fields >= 5) begin
      logic [31:0] data;
      logic error;
      reg_read_status(a[11:0], data, error);
      check(error == d[0] && (data & c) == (b & c), $sformatf(
            "%s line %0d: read %03h gave %h PSLVERR %0d, model %h under mask %h PSLVERR %0d",
            name,
            line_number,
            a[11:0],
            data,
            error,
            b,
            c,
            d[0]
            ));
    end else if (op == "T" && fields >= 3) begin
      load_table(a[0], b);
      if (!a[0]) cal_now = int'(b);
    end else if (op == "M" && fields >= 4) begin
      place_row(a, int'(b), c);
      placed_row[a]  = b;
      placed_beat[a] = c;
    end else if (op == "SPACE") begin
      wait_queue(1'b1, 0, script_wait_limit);
    end else if (op == "WAITQ" && fields >= 2) begin
      int unsigned level;
      void'($sscanf(line, "%s %d", op, level));
      wait_queue(1'b0, level, script_wait_limit);
    end else if (op == "WAITREC" && fields >= 2) begin
      int unsigned count;
      void'($sscanf(line, "%s %d", op, count));
      wait_records(count, script_wait_limit);
    end else if (op == "BERR" && fields >= 2) begin
      int unsigned index;
      void'($sscanf(line, "%s %d", op, index));
      u_mem.write_resp[index] = RESP_SLVERR;
    end else if (op == "RST") begin
      check(expect_queue.size() == 0 || expect_queue[0].index == 0, $sformatf(
            "%s line %0d: reset with records of this epoch still expected", name, line_number));
      reset_block(4);
      request_epoch();
      u_mem.clear_errors();
      cal_now = -1;
      staged_addr = '0;
    end else begin
      check(1'b0, $sformatf("%s line %0d: unparsed line %s", name, line_number, line));
    end
  end
  $fclose(fd);
  if (!execute) begin
    check(catalog.size() == expected_total, $sformatf(
          "%s read for the catalog: %0d accepted pushes, %0d records",
          name,
          catalog.size(),
          expected_total
          ));
    expect_queue.delete();
    return;
  end
  wait_records(seen.size() + expect_queue.size(), script_wait_limit);
  check(expect_queue.size() == 0 && records_mismatched == 0, $sformatf(
        "%s: %0d lines replayed, %0d records expected, %0d equal, %0d different, %0d missing",
        name,
        script_lines,
        expected_total,
        records_matched,
        records_mismatched,
        expect_queue.size()
        ));
endtask

// -----------------------------------------------------------------------------
// PUSH FROM THE CATALOG
// -----------------------------------------------------------------------------
// Push catalog entry k again at a free row address. Its expected record is
// the model's with the tag field of this push.
task automatic push_catalog(input int unsigned k, input logic [31:0] row_addr);
  if (catalog[k].row >= 0) place_row(row_addr, catalog[k].row, catalog[k].error_beat);
  reg_write(REG_REQ_ADDR, row_addr);
  push_catalog_staged(k, row_addr);
endtask

// The same with row_addr already staged in REQ_ADDR and the row in place.
task automatic push_catalog_staged(input int unsigned k, input logic [31:0] row_addr);
  logic error;
  int unsigned waits;
  expected_t wanted;
  u_apb.write(REG_REQ_PUSH, {catalog[k].lambda, catalog[k].cell_idx}, error, waits);
  check(!error, $sformatf("push of %s (tag %0d) accepted", catalog[k].name, tag_next));
  if (error) return;
  wanted.index = accepted_rows.size();
  wanted.addr = ring_base_now + 32'(HK_RECORD_BYTES * (accepted_rows.size() % (1 << ring_log_now)));
  wanted.bits = catalog[k].bits;
  wanted.bits[15:0] = 16'(tag_next);
  wanted.name = catalog[k].name;
  expect_queue.push_back(wanted);
  accepted_rows.push_back(row_addr);
  accepted_ring_rd.push_back(ring_rd_now);
  tag_next++;
endtask

task automatic setup_ring(input logic [31:0] base, input int unsigned log_size);
  reg_write(REG_RING_BASE, base);
  reg_write(REG_RING_LOG, 32'(log_size));
  ring_base_now = base;
  ring_log_now  = log_size;
endtask

// -----------------------------------------------------------------------------
// LATENCY AND PERIOD
// -----------------------------------------------------------------------------
// The package's targets and sizes against the bench's own figures
initial begin
  check(
      HK_LATENCY_TARGET == LATENCY_TARGET && HK_PERIOD_TARGET == PERIOD_TARGET &&
            HK_MAX_READS == MAX_READS && HK_QUEUE_DEPTH == QUEUE_DEPTH &&
            HK_RESULT_SLOTS == RESULT_CREDITS,
      $sformatf(
      "package targets: latency %0d, period %0d, reads %0d, queue %0d, credits %0d; required %0d, %0d, %0d, %0d, %0d",
      HK_LATENCY_TARGET,
      HK_PERIOD_TARGET,
      HK_MAX_READS,
      HK_QUEUE_DEPTH,
      HK_RESULT_SLOTS,
      LATENCY_TARGET,
      PERIOD_TARGET,
      MAX_READS,
      QUEUE_DEPTH,
      RESULT_CREDITS
      ));
  check(
      HK_FETCH_LEAD == FETCH_LEAD && HK_LANE_STAGES == LANE_STAGES &&
            HK_COV_ISSUE == cov_issue_cycles() && HK_SUB_ISSUE == sub_issue_cycles() &&
            HK_CHOL_CYCLES == chol_cycles() && HK_COV_CYCLES >= HK_COV_ISSUE + LANE_STAGES &&
            HK_SUB_CYCLES >= HK_SUB_ISSUE + LANE_STAGES,
      $sformatf(
      "package phases: fetch lead %0d, covariance issue %0d, substitution issue %0d, Cholesky %0d; specification %0d, %0d, %0d, %0d",
      HK_FETCH_LEAD,
      HK_COV_ISSUE,
      HK_SUB_ISSUE,
      HK_CHOL_CYCLES,
      FETCH_LEAD,
      cov_issue_cycles(),
      sub_issue_cycles(),
      chol_cycles()
      ));
  check(HK_LATENCY_BOUND == latency_bound() && latency_bound() <= LATENCY_TARGET, $sformatf(
        "HK_LATENCY_BOUND %0d, the specification's formula gives %0d, target %0d",
        HK_LATENCY_BOUND,
        latency_bound(),
        LATENCY_TARGET
        ));
`ifdef HK_PROOF_SIZE
  // verification document, Latency bound
  check(latency_bound() == 582, $sformatf(
        "latency bound %0d at proof size, documented 582", latency_bound()));
`endif
end

// Records first .. first+count-1 of the whole test whose push found fewer
// than three free ring places. RING_RD only grows within a reset epoch, so
// every record that the ring could have delayed is among them.
function automatic int unsigned ring_held_at_push(input int unsigned first,
                                                  input int unsigned count);
  int unsigned held;
  held = 0;
  for (int unsigned n = first; n < first + count && n < seen_all.size(); n++) begin
    if (!seen_all[n].push_clear) held++;
  end
  return held;
endfunction

// Latency of records first .. first+count-1 of the whole test that the ring
// could not have delayed. At most max_skipped of them may be left out.
function automatic void report_latency(input string label, input int unsigned first,
                                       input int unsigned count, input int unsigned max_skipped);
  longint unsigned worst;
  longint unsigned best;
  int unsigned worst_index;
  int unsigned measured;
  int unsigned skipped;
  worst = 0;
  best = '1;
  worst_index = 0;
  measured = 0;
  skipped = 0;
  for (int unsigned n = first; n < first + count && n < seen_all.size(); n++) begin
    if (!seen_all[n].ring_clear || seen_all[n].rlast_cycle == 0) begin
      skipped++;
      continue;
    end
    measured++;
    if (record_verbose) begin
      $display("LATENCY %s record %0d tag %0d: RLAST cycle %0d, WLAST cycle %0d, %0d cycles",
               label, n, record_tag(seen_all[n].bits), seen_all[n].rlast_cycle,
               seen_all[n].wlast_cycle, seen_all[n].latency);
    end
    if (seen_all[n].latency > worst) begin
      worst = seen_all[n].latency;
      worst_index = n;
    end
    if (seen_all[n].latency < best) best = seen_all[n].latency;
  end
  $display(
      "MEASURED latency_%s max=%0d min=%0d requests=%0d excluded_ring=%0d excluded_limit=%0d bound=%0d target=%0d",
      label, worst, measured ? best : 0, measured, skipped, max_skipped, latency_bound(),
      LATENCY_TARGET);
  check(measured != 0 && skipped <= max_skipped, $sformatf(
        "latency %s: %0d requests measured, %0d held by the ring, at most %0d may be",
        label,
        measured,
        skipped,
        max_skipped
        ));
  check(worst <= LATENCY_TARGET, $sformatf(
        "latency %s: worst %0d cycles (record %0d) within the target of %0d",
        label,
        worst,
        worst_index,
        LATENCY_TARGET
        ));
  check(worst <= latency_bound(), $sformatf(
        "latency %s: worst %0d cycles within the latency bound %0d", label, worst, latency_bound()
        ));
endfunction

// Spacing of consecutive WLASTs of records first .. first+count-1.
function automatic void report_period(input string label, input int unsigned first,
                                      input int unsigned count);
  longint unsigned worst;
  longint unsigned total;
  int unsigned gaps;
  worst = 0;
  total = 0;
  gaps  = 0;
  for (int unsigned n = first + 1; n < first + count && n < seen_all.size(); n++) begin
    longint unsigned gap;
    gap = seen_all[n].wlast_cycle - seen_all[n-1].wlast_cycle;
    total += gap;
    gaps++;
    if (gap > worst) worst = gap;
  end
  $display("MEASURED period_%s mean=%0.1f max=%0d spacings=%0d target=%0d", label,
           gaps ? real'(total) / gaps : 0.0, worst, gaps, PERIOD_TARGET);
  check(gaps != 0, $sformatf("period %s: %0d WLAST spacings measured", label, gaps));
  check(u_mem.read_latency == PERIOD_READ_LATENCY && u_mem.max_reads == MAX_READS, $sformatf(
        "period %s: memory of %0d cycles with %0d reads outstanding, the target's are %0d and %0d",
        label,
        u_mem.read_latency,
        u_mem.max_reads,
        PERIOD_READ_LATENCY,
        MAX_READS
        ));
  check(gaps != 0 && real'(total) / gaps <= real'(PERIOD_TARGET), $sformatf(
        "period %s: mean WLAST spacing %0.1f within the target of %0d",
        label,
        gaps ? real'(total) / gaps : 0.0,
        PERIOD_TARGET
        ));
  check(worst <= PERIOD_TARGET, $sformatf(
        "period %s: largest WLAST spacing %0d within the target of %0d", label, worst, PERIOD_TARGET
        ));
endfunction

// RING_WR against the write responses seen, once traffic has stopped.
task automatic check_ring_wr(input string what);
  logic [31:0] value;
  reg_read(REG_RING_WR, value);
  check(value[15:0] == 16'(seen.size()), $sformatf(
        "%s: RING_WR %0d, write responses since reset %0d", what, value[15:0], seen.size()));
endtask

// The host script again from a reset, with the memory cleared and 40% backpressure
// from the given seed, and RING_WR checked at its end.
task automatic rerun_script_with_backpressure(input string name, input int unsigned seed);
  u_mem.clear_memory();
  u_mem.set_seed(seed);
  u_mem.set_backpressure(40);
  records_matched = 0;
  records_mismatched = 0;
  script_lines = 0;
  reset_block(4);
  request_epoch();
  run_script(name, 1'b1);
  check_ring_wr("end of the run under backpressure");
endtask

// -----------------------------------------------------------------------------
// CATALOG PASSES
// -----------------------------------------------------------------------------
localparam logic [31:0] PassRowBase = 32'h2000_0000;
localparam logic [31:0] PassRingBase = 32'h9000_0000;
int unsigned pass_row_count = 0;

function automatic logic [31:0] pass_row_addr();
  pass_row_count++;
  return PassRowBase + 32'(pass_row_count * 256);
endfunction

// Row addresses of a test's own pushes, apart from those of the passes.
localparam logic [31:0] TestRowBase = 32'h3000_0000;
int unsigned test_row_count = 0;

function automatic logic [31:0] next_row_addr();
  test_row_count++;
  return TestRowBase + 32'(test_row_count * 256);
endfunction

// Distinct requests of the catalog: row, error beat, tables and lambda.
function automatic void distinct_catalog(output int unsigned chosen[$]);
  chosen.delete();
  foreach (catalog[k]) begin
    bit known;
    known = 1'b0;
    foreach (chosen[j]) begin
      if (catalog[chosen[j]].row == catalog[k].row &&
          catalog[chosen[j]].error_beat == catalog[k].error_beat &&
          catalog[chosen[j]].cal == catalog[k].cal &&
          catalog[chosen[j]].lambda == catalog[k].lambda)
        known = 1'b1;
    end
    if (!known && catalog[k].row >= 0) chosen.push_back(k);
  end
endfunction

// Unflagged catalog requests with a row and no error beat, all with the
// calibration of the first one found.
function automatic void shared_cal_group(output int unsigned group[$]);
  group.delete();
  foreach (catalog[k]) begin
    if (catalog[k].row >= 0 && catalog[k].error_beat == 32'hff && record_flags(
            catalog[k].bits
        ) == 8'h00 && (group.size() == 0 || catalog[k].cal == catalog[group[0]].cal)) begin
      group.push_back(k);
    end
  end
endfunction

task automatic shared_cal_group_checked(output int unsigned group[$], input int unsigned least);
  shared_cal_group(group);
  require_entry(group.size() >= least, $sformatf(
                "%0d unflagged requests that share one calibration, %0d needed", group.size(), least
                ));
endtask

// A catalog entry that a test needs. Without it the test ends failed rather
// than run with another entry.
task automatic require_entry(input bit found, input string what);
  check(found, $sformatf("catalog has %s", what));
  if (!found) finish();
endtask

function automatic bit unflagged_entry(input int unsigned k);
  return k < catalog.size() && catalog[k].row >= 0 && catalog[k].error_beat == 32'hff &&
      record_flags(catalog[k].bits) == 8'h00;
endfunction

// First catalog request whose only flag is read_error, or -1.
function automatic int read_error_entry();
  int found;
  found = -1;
  foreach (catalog[k]) begin
    if (found < 0 && catalog[k].row >= 0 && catalog[k].error_beat != 32'hff && record_flags(
            catalog[k].bits
        ) == 8'(1 << FLAG_READ_ERROR)) begin
      found = k;
    end
  end
  check(found >= 0, "catalog has a request whose only flag is read_error");
  return found;
endfunction

// Pushes from the group until the queue is full, or eight past its depth,
// behind a ring that takes no record.
task automatic fill_queue(input int unsigned group[$], output int unsigned pushed);
  logic [31:0] status;
  pushed = 0;
  forever begin
    reg_read(REG_STATUS, status);
    if (status[7:0] == QUEUE_DEPTH || pushed >= QUEUE_DEPTH + 8) break;
    push_catalog(group[pushed%group.size()], next_row_addr());
    pushed++;
    cycles(2_000);
  end
  check(status[7:0] == QUEUE_DEPTH, $sformatf(
        "queue full behind a full ring: %0d queued after %0d pushes", status[7:0], pushed));
endtask

// Reset, steering table 0, a ring of 2^9 records that the host empties as
// records arrive, and the queue enabled.
task automatic fresh_block(input int unsigned ring_log_size);
  reset_block(4);
  request_epoch();
  u_mem.clear_errors();
  load_table(1'b1, 0);
  setup_ring(PassRingBase, ring_log_size);
  reg_write(REG_IRQ_ENABLE, 32'h0000_000f);
  reg_write(REG_CTRL, 32'h1);
endtask

task automatic select_cal(input int cal);
  if (cal >= 0) load_table(1'b0, cal);
  else load_identity_cal();
endtask

// Every distinct catalog request pushed alone into an idle block, then the
// requests of each calibration group back to back. Latency is measured on
// both, and the requests alone must all take the same number of cycles.
task automatic latency_pass(input string label);
  int unsigned chosen[$];
  int cals[$];
  int unsigned alone_first;
  int unsigned alone_count;
  int unsigned burst_first;
  int unsigned burst_count;
  longint unsigned reference_latency;
  int unsigned reference_index;
  distinct_catalog(chosen);
  foreach (chosen[j]) begin
    if (!(catalog[chosen[j]].cal inside {cals})) cals.push_back(catalog[chosen[j]].cal);
  end
  $display("NOTE cycle %0d: latency pass over %0d distinct requests in %0d calibration groups",
           cycle, chosen.size(), cals.size());
  fresh_block(9);
  monitor_consume = 1'b1;

  alone_first = seen_all.size();
  foreach (cals[g]) begin
    select_cal(cals[g]);
    foreach (chosen[j]) begin
      if (catalog[chosen[j]].cal != cals[g]) continue;
      push_catalog(chosen[j], pass_row_addr());
      wait_records(accepted_rows.size(), 200_000);
    end
  end
  alone_count = seen_all.size() - alone_first;

  burst_first = seen_all.size();
  foreach (cals[g]) begin
    int unsigned pushed;
    select_cal(cals[g]);
    pushed = 0;
    foreach (chosen[j]) begin
      if (catalog[chosen[j]].cal != cals[g]) continue;
      if (pushed == QUEUE_DEPTH) break;
      push_catalog(chosen[j], pass_row_addr());
      pushed++;
    end
    wait_records(accepted_rows.size(), 200_000 * pushed);
  end
  burst_count = seen_all.size() - burst_first;
  monitor_consume = 1'b0;

  report_latency({label, "_alone"}, alone_first, alone_count, 0);
  report_latency({label, "_back_to_back"}, burst_first, burst_count, 0);

  // same schedule for every operand class, flags or not
  if (alone_count != 0) begin
    reference_index   = alone_first;
    reference_latency = seen_all[alone_first].latency;
    for (int unsigned n = alone_first; n < alone_first + alone_count; n++) begin
      check(seen_all[n].latency == reference_latency, $sformatf(
            "alone, flags %02h: latency %0d cycles, record %0d (flags %02h) took %0d",
            record_flags(
                seen_all[n].bits
            ),
            seen_all[n].latency,
            reference_index,
            record_flags(
                seen_all[reference_index].bits
            ),
            reference_latency
            ));
    end
  end
endtask

// -----------------------------------------------------------------------------
// START OF A TEST
// -----------------------------------------------------------------------------
// The record monitor running on a memory of the given read latency.
task automatic start_monitor(input int unsigned read_latency);
  u_mem.read_latency = read_latency;
  fork
    record_monitor();
  join_none
endtask

// The same, with the block out of reset and a new epoch of bookkeeping.
task automatic start_test(input int unsigned read_latency);
  start_monitor(read_latency);
  reset_block(4);
  request_epoch();
endtask

// The same at the most reads outstanding, and the catalog of the directed
// host script read without replaying it.
task automatic start_catalog(input int unsigned read_latency);
  u_mem.max_reads = HK_MAX_READS;
  start_test(read_latency);
  run_script("host_directed", 1'b0);
endtask

// -----------------------------------------------------------------------------
// DIRECTED REQUEST TEST
// -----------------------------------------------------------------------------
// The model's directed host script with a 64-cycle memory, then the latency
// pass over every distinct request of that script.
task automatic directed_test();
  u_mem.max_reads = HK_MAX_READS;
  start_test(64);
  run_script("host_directed", 1'b1);
  check_ring_wr("end of the directed script");
  report_latency("directed_script", 0, seen_all.size(), ring_held_at_push(0, seen_all.size()));
  latency_pass("directed");
  check_ring_wr("end of the latency pass");
  finish();
endtask

// -----------------------------------------------------------------------------
// PRECISION
// -----------------------------------------------------------------------------
// Records of the acceptance trials against the float64 Capon reference. A
// line of NAME_reference.txt is "trial angle0 angle1 power0 power1", the
// reference's two strongest peaks, with angle 65535 where it has fewer. A
// trial is a hit when the two strongest peaks of the record have the same
// angles as a set and each power is within 0.5 dB of the reference's power
// at that angle (verification document, Precision study).
localparam real PowerToleranceDb = 0.5;
localparam real HitRateTarget = 0.95;
localparam int unsigned PrecisionTrials = 500;

task automatic check_precision(input string name);
  int fd;
  string text;
  int unsigned trials;
  int unsigned hits;
  real worst_db;
  fd = open_vector({name, "_reference.txt"});
  if (fd == 0) begin
    check(1'b0, $sformatf("float64 reference %s_reference.txt missing, precision not measured", name
          ));
    return;
  end
  trials = 0;
  hits = 0;
  worst_db = 0.0;
  while ($fgets(
      text, fd
  ) != 0) begin
    int unsigned trial;
    int unsigned ref_angle[2];
    real ref_power[2];
    record_bits_t record;
    int unsigned angle[2];
    real power[2];
    real error_db[2];
    bit hit;
    string reason;
    if (text.getc(0) == "#") continue;
    if ($sscanf(
            text, "%d %d %d %f %f", trial, ref_angle[0], ref_angle[1], ref_power[0], ref_power[1]
        ) != 5) begin
      check(1'b0, $sformatf("unparsed reference line %s", text));
      continue;
    end
    if (trial != trials) begin
      check(1'b0, $sformatf("reference line of trial %0d in place %0d", trial, trials));
    end
    trials++;
    if (trial >= seen_all.size()) begin
      check(1'b0, $sformatf("trial %0d has no record", trial));
      continue;
    end
    record = seen_all[trial].bits;
    for (int k = 0; k < 2; k++) begin
      angle[k] = record_angle(record, k);
      power[k] = f32_to_real(record_power(record, k));
    end
    hit = 1'b1;
    reason = "";
    // unused peak slots carry angle 0xffff on both sides, so a side with
    // fewer than two peaks is compared as it is
    if (!((angle[0] == ref_angle[0] && angle[1] == ref_angle[1]) ||
          (angle[0] == ref_angle[1] && angle[1] == ref_angle[0]))) begin
      hit = 1'b0;
      reason = "angles differ";
    end else begin
      for (int k = 0; k < 2; k++) begin
        real reference;
        if (angle[k] == 16'hffff) continue;
        reference = (angle[k] == ref_angle[0]) ? ref_power[0] : ref_power[1];
        if (!(power[k] > 0.0) || !(reference > 0.0)) begin
          hit = 1'b0;
          reason = "power not positive";
        end else begin
          error_db[k] = 10.0 * $log10(power[k] / reference);
          if (error_db[k] < 0.0) error_db[k] = -error_db[k];
          if (error_db[k] > worst_db) worst_db = error_db[k];
          if (error_db[k] > PowerToleranceDb) begin
            hit = 1'b0;
            reason = $sformatf("power error %0.3f dB", error_db[k]);
          end
        end
      end
    end
    if (hit) hits++;
    else begin
      $display(
          "MISS trial %0d: %s; rtl angles %0d %0d powers %g %g; reference %0d %0d powers %g %g",
          trial, reason, angle[0], angle[1], power[0], power[1], ref_angle[0], ref_angle[1],
          ref_power[0], ref_power[1]);
    end
  end
  $fclose(fd);
  $display(
      "MEASURED precision_hit_rate %0.4f hits=%0d trials=%0d worst_power_error_db=%0.4f target=%0.2f",
      trials ? real'(hits) / trials : 0.0, hits, trials, worst_db, HitRateTarget);
  check(trials == PrecisionTrials && real'(hits) >= HitRateTarget * trials, $sformatf(
        "precision: %0d of %0d trials hit (peak angles and powers within %0.1f dB of the float64 reference), target %0.0f%% of %0d",
        hits,
        trials,
        PowerToleranceDb,
        100.0 * HitRateTarget,
        PrecisionTrials
        ));
endtask

// -----------------------------------------------------------------------------
// INTERRUPTS
// -----------------------------------------------------------------------------
// IRQ_STATUS under a mask at a quiet point, then irq_o against the OR of
// the expected status bits under the enables the test wrote. The enabled
// bits must lie under the mask, where the expected status is known.
task automatic check_irq(input logic [IRQ_BITS-1:0] expected, input logic [IRQ_BITS-1:0] enable,
                         input logic [IRQ_BITS-1:0] compare_mask, input string what);
  logic [31:0] status;
  reg_read(REG_IRQ_STATUS, status);
  check((status[IRQ_BITS-1:0] & compare_mask) == (expected & compare_mask), $sformatf(
        "%s: IRQ_STATUS %b, expected %b under mask %b",
        what,
        status[IRQ_BITS-1:0],
        expected,
        compare_mask
        ));
  cycles(3);
  check((enable & ~compare_mask) == '0 && irq == |(expected & enable), $sformatf(
        "%s: irq_o %0d with expected status %b and enable %b under mask %b",
        what,
        irq,
        expected,
        enable,
        compare_mask
        ));
endtask
