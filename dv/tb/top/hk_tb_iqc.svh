string work_dir = "build";

initial begin
  string dir;
  if ($value$plusargs("work_dir=%s", dir)) work_dir = dir;
end

typedef struct {
  int unsigned index;
  logic [11:0] offset;
  logic [3:0]  select;
  logic [31:0] value;
  logic [31:0] mask;
} reg_check_t;

// -----------------------------------------------------------------------------
// STREAM REPLAY
// -----------------------------------------------------------------------------
task automatic wait_source_empty();
  while (u_adc.pending() != 0) @(posedge clk);
  @(posedge clk);
endtask

task automatic write_iqc_ctrl(input logic [31:0] word, input logic expect_error, input string what);
  logic error;
  int unsigned waits;
  u_apb.write(REG_IQC_CTRL, word, error, waits);
  check(error == expect_error, $sformatf(
        "%s: IQC_CTRL write %h PSLVERR %0d, model %0d", what, word, error, expect_error));
endtask

task automatic check_iqc_registers(input string name, input reg_check_t checks_of[$],
                                   input int unsigned index);
  int unsigned compared;
  int unsigned wrong;
  compared = 0;
  wrong = 0;
  foreach (checks_of[k]) begin
    logic [31:0] data;
    logic error;
    if (checks_of[k].index != index) continue;
    if (checks_of[k].offset inside {REG_IQC_CIQ, REG_IQC_CQQ, REG_IQC_DC}) begin
      reg_write(REG_IQC_COEF_SEL, 32'(checks_of[k].select));
    end
    reg_read_status(checks_of[k].offset, data, error);
    compared++;
    if (error || (data & checks_of[k].mask) != (checks_of[k].value & checks_of[k].mask)) begin
      wrong++;
      check(1'b0, $sformatf(
            "%s checkpoint %0d: %03h (select %0d) read %h PSLVERR %0d, model %h mask %h",
            name,
            index,
            checks_of[k].offset,
            checks_of[k].select,
            data,
            error,
            checks_of[k].value,
            checks_of[k].mask
            ));
    end
  end
  check(compared != 0 && wrong == 0, $sformatf(
        "%s checkpoint %0d at cycle %0d: %0d registers compared with the model, %0d different",
        name,
        index,
        cycle,
        compared,
        wrong
        ));
endtask

// -----------------------------------------------------------------------------
// TIMED CONTROL WRITES
// -----------------------------------------------------------------------------
// Replay cycle on the ADC ports in the setup cycle of the last IQC_CTRL
// write, all ones when no replayed cycle was there.
logic [63:0] ctrl_setup_replay = '1;
int unsigned timed_writes_started = 0;
int unsigned timed_writes_done = 0;
string timed_labels[$];

always @(posedge clk) begin
  if (write_setup(REG_IQC_CTRL)) ctrl_setup_replay <= replay_valid ? replay_cycle : '1;
end

// An IQC_CTRL write whose setup cycle is the cycle in which replay cycle
// index is on the ADC ports. The transfer starts at the falling edge after
// the one that shows the cycle before, so the bus must be free by then.
task automatic timed_ctrl_write(input longint unsigned index, input logic [31:0] word,
                                input logic expect_error, input longint unsigned slot);
  string what;
  forever begin
    @(negedge clk);
    if (replay_valid && replay_cycle + 1 >= index) break;
  end
  what = timed_labels[slot];
  check(replay_cycle + 1 == index && !u_apb.busy, $sformatf(
        "%s: bus free with replay cycle %0d on the ports, one before the write", what, index - 1));
  write_iqc_ctrl(word, expect_error, what);
  check(ctrl_setup_replay == 64'(index), $sformatf(
        "%s: IQC_CTRL write decided with replay cycle %0d on the ADC ports, the model's %0d",
        what,
        ctrl_setup_replay,
        index
        ));
  timed_writes_done++;
endtask

// Replay NAME_in.txt and compare with NAME_out.txt and NAME_regs.txt. With a
// dump file the accepted beats are also written there.
task automatic run_stream(input string name, input int dump_fd, input bit dump_from_marker);
  int fd;
  int regs_fd;
  string text;
  reg_check_t checks_of[$];
  longint unsigned replay_index;
  int unsigned pauses;
  int line_number;
  longint unsigned failures_before;

  regs_fd = open_vector({name, "_regs.txt"});
  if (regs_fd != 0) begin
    while ($fgets(
        text, regs_fd
    ) != 0) begin
      reg_check_t  entry;
      int unsigned select;
      if ($sscanf(
              text, "%d %h %d %h %h", entry.index, entry.offset, select, entry.value, entry.mask
          ) == 5) begin
        entry.select = select[3:0];
        checks_of.push_back(entry);
      end else begin
        check(1'b0, $sformatf("%s_regs.txt: unparsed line %s", name, text));
      end
    end
    $fclose(regs_fd);
  end
  fd = open_vector({name, "_in.txt"});
  u_sink.expect_fd = open_vector({name, "_out.txt"});
  if (fd == 0 || u_sink.expect_fd == 0 || regs_fd == 0) begin
    check(1'b0, $sformatf("vector files of stream %s missing", name));
    return;
  end
  u_sink.expect_label = name;
  u_sink.expect_compared = 0;
  u_sink.expect_mismatches = 0;
  u_sink.expect_unmatched = 0;
  u_sink.dump_fd = dump_fd;
  u_sink.dump_from_marker = dump_from_marker;
  failures_before = u_sink.failures;
  replay_ready_select = 1'b1;
  replay_index = 0;
  pauses = 0;
  line_number = 0;
  $display("NOTE cycle %0d: replaying %s", cycle, vector_path({name, "_in.txt"}));

  while ($fgets(
      text, fd
  ) != 0) begin
    string op;
    line_number++;
    if (text.len() == 0 || text.getc(0) == "#") continue;
    if (text.getc(0) == "D") begin
      int unsigned valid, channel, value_i, value_q, chirp, ready;
      if ($sscanf(
              text, "D %d %h %h %h %d %d", valid, channel, value_i, value_q, chirp, ready
          ) != 6) begin
        check(1'b0, $sformatf("%s line %0d: unparsed line %s", name, line_number, text));
        continue;
      end
      u_adc.push_replay(valid[0], channel[3:0], value_i[15:0], value_q[15:0], chirp[0], ready[0],
                        replay_index);
      replay_index++;
      while (u_adc.pending() >= 64) @(posedge clk);
      continue;
    end

    // a timed write does not pause the replay
    if (text.getc(0) == "A") begin
      logic [31:0] word;
      int unsigned error;
      if ($sscanf(text, "A %h %d", word, error) != 2 || replay_index == 0) begin
        check(1'b0, $sformatf("%s line %0d: unparsed or first line %s", name, line_number, text));
        continue;
      end
      // The label is taken from a queue once the write is due, because a
      // forked call showed the label of a later fork in Verilator 5.052.
      timed_labels.push_back($sformatf("%s line %0d", name, line_number));
      timed_writes_started++;
      fork
        automatic longint unsigned at = replay_index;
        automatic logic [31:0] at_word = word;
        automatic logic at_error = error[0];
        automatic longint unsigned at_slot = longint'(timed_writes_started - 1);
        timed_ctrl_write(at, at_word, at_error, at_slot);
      join_none
      continue;
    end

    // every other line pauses the replay with the pipeline empty
    wait_source_empty();
    pauses++;
    if (text.getc(0) == "C") begin
      logic [31:0] word;
      int unsigned error;
      if ($sscanf(text, "C %h %d", word, error) != 2) begin
        check(1'b0, $sformatf("%s line %0d: unparsed line %s", name, line_number, text));
        continue;
      end
      write_iqc_ctrl(word, error[0], $sformatf("%s line %0d", name, line_number));
    end else if (text.getc(0) == "R" && text.getc(1) != "S") begin
      int unsigned index;
      if ($sscanf(text, "R %d", index) != 1) begin
        check(1'b0, $sformatf("%s line %0d: unparsed line %s", name, line_number, text));
        continue;
      end
      check_iqc_registers(name, checks_of, index);
    end else if (text.substr(0, 2) == "RST") begin
      reset_block(4);
    end else begin
      check(1'b0, $sformatf("%s line %0d: unparsed line %s", name, line_number, text));
    end
  end
  $fclose(fd);
  wait_source_empty();
  cycles(16);

  // every expected beat must have been seen
  if ($fgets(text, u_sink.expect_fd) != 0) begin
    check(1'b0, $sformatf("%s: expected beats left over after the replay, next %s", name, text));
  end
  $fclose(u_sink.expect_fd);
  u_sink.expect_fd = 0;
  u_sink.dump_fd = 0;
  replay_ready_select = 1'b0;
  check(
      u_sink.expect_compared != 0 && u_sink.expect_mismatches == 0 && u_sink.expect_unmatched == 0,
      $sformatf(
      "%s: %0d cycles and %0d pauses replayed, %0d beats compared with the model (cycle, tdata, tuser), %0d different, %0d unexpected",
      name,
      replay_index,
      pauses,
      u_sink.expect_compared,
      u_sink.expect_mismatches,
      u_sink.expect_unmatched
      ));
  check(u_sink.failures == failures_before, $sformatf(
        "%s: stream port prediction and handshake, %0d new failures",
        name,
        u_sink.failures - failures_before
        ));
  if (timed_writes_started != 0) begin
    check(timed_writes_done == timed_writes_started, $sformatf(
          "%s: %0d of %0d timed IQC_CTRL writes made", name, timed_writes_done, timed_writes_started
          ));
  end
endtask

// -----------------------------------------------------------------------------
// IMAGE REJECTION
// -----------------------------------------------------------------------------
// Replay a stream, keep the beats from its first chirp marker on, and let
// the NumPy script measure every channel.
task automatic measure_image_rejection(input string name, input int unsigned length,
                                       input real target_db);
  string dump_path;
  string result_path;
  int dump_fd;
  int result_fd;
  int status;
  int unsigned channels_seen;
  string text;
  dump_path   = {work_dir, "/", name, "_rtl_stream.txt"};
  result_path = {work_dir, "/", name, "_image_rejection.txt"};
  void'($system({"mkdir -p ", work_dir, " && rm -f ", result_path}));
  dump_fd = $fopen(dump_path, "w");
  if (dump_fd == 0) begin
    check(1'b0, $sformatf("cannot write %s", dump_path));
    return;
  end
  run_stream(name, dump_fd, 1'b1);
  $fclose(dump_fd);
  status = $system(
      $sformatf(
          "python3 dv/tb/iqc_image_rejection.py %s %s --length %0d", dump_path, result_path, length
      )
  );
  check(status == 0, $sformatf("image rejection script on %s exited with %0d", dump_path, status));
  result_fd = $fopen(result_path, "r");
  if (result_fd == 0) begin
    check(1'b0, $sformatf("no image rejection result in %s", result_path));
    return;
  end
  channels_seen = 0;
  while ($fgets(
      text, result_fd
  ) != 0) begin
    int unsigned channel;
    int unsigned tones;
    real db;
    if ($sscanf(text, "%d %d %f", channel, tones, db) != 3) begin
      check(1'b0, $sformatf("unparsed image rejection line %s", text));
      continue;
    end
    channels_seen++;
    $display("MEASURED image_rejection ch=%0d dB=%0.2f tones=%0d", channel, db, tones);
    check(db >= target_db, $sformatf(
          "image rejection of channel %0d: %0.2f dB over %0d tones on %0d samples, target %0.1f dB",
          channel,
          db,
          tones,
          length,
          target_db
          ));
  end
  $fclose(result_fd);
  check(channels_seen == HK_CHANNELS, $sformatf(
        "image rejection measured on %0d of %0d channels", channels_seen, HK_CHANNELS));
endtask

// -----------------------------------------------------------------------------
// CORRECTION FORMULA
// -----------------------------------------------------------------------------
// The beat that the specification's correction gives for a sample with the
// given active coefficients (Ingest and correction). The differences are
// exact 17-bit values, and yQ takes dI before any saturation.
function automatic logic [31:0] corrected_beat(input logic [31:0] c_iq, input logic [31:0] c_qq,
                                               input logic [31:0] dc, input logic [15:0] x_i,
                                               input logic [15:0] x_q);
  longint difference_i;
  longint difference_q;
  longint sum;
  longint y_i;
  longint y_q;
  difference_i = longint'($signed(x_i)) - longint'($signed(dc[15:0]));
  difference_q = longint'($signed(x_q)) - longint'($signed(dc[31:16]));
  sum = longint'($signed(c_iq)) * difference_i + longint'($signed(c_qq)) * difference_q + 8192;
  y_q = sum >>> 14;
  y_i = (difference_i > 32767) ? 32767 : (difference_i < -32768) ? -32768 : difference_i;
  y_q = (y_q > 32767) ? 32767 : (y_q < -32768) ? -32768 : y_q;
  return {y_q[15:0], y_i[15:0]};
endfunction
