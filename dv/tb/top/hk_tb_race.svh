// -----------------------------------------------------------------------------
// RACE WINDOWS
// -----------------------------------------------------------------------------
// The two windows of iqc_race_samples.txt and the two sets that the model
// solves from them (iqc_race_sets.txt), each channel's reasons and its
// coefficients as the solver gives them.
localparam int unsigned RaceSets = 2;
localparam int unsigned RaceWindowSamples = (1 << HK_WLOG_MIN) * HK_CHANNELS;
localparam int unsigned RaceSamples = RaceSets * RaceWindowSamples;

logic        [ 3:0] race_channel[RaceSamples];
logic        [15:0] race_i      [RaceSamples];
logic        [15:0] race_q      [RaceSamples];
int unsigned        race_reason [   RaceSets] [HK_CHANNELS];
logic        [31:0] race_ciq    [   RaceSets] [HK_CHANNELS];
logic        [31:0] race_cqq    [   RaceSets] [HK_CHANNELS];
logic        [31:0] race_dc     [   RaceSets] [HK_CHANNELS];

// An empty folder takes the one that +vectors names.
function automatic int open_race(input string folder, input string name);
  int fd;
  if (folder == "") return open_vector(name);
  fd = $fopen({folder, "/", name}, "r");
  if (fd == 0) check(1'b0, $sformatf("cannot open vector file %s/%s", folder, name));
  return fd;
endfunction

function automatic bit load_race_samples(input string folder = "");
  int fd;
  string line;
  int unsigned count;
  int unsigned unparsed;
  fd = open_race(folder, "iqc_race_samples.txt");
  if (fd == 0) return 1'b0;
  count = 0;
  unparsed = 0;
  while ($fgets(
      line, fd
  ) != 0) begin
    int unsigned channel, value_i, value_q;
    if ($sscanf(line, "%h %h %h", channel, value_i, value_q) != 3) begin
      unparsed++;
      check(1'b0, $sformatf("iqc_race_samples.txt: unparsed line %s", line));
    end else begin
      if (count < RaceSamples) begin
        race_channel[count] = channel[3:0];
        race_i[count] = value_i[15:0];
        race_q[count] = value_q[15:0];
      end
      count++;
    end
  end
  $fclose(fd);
  check(count == RaceSamples && unparsed == 0, $sformatf(
        "race vectors: %0d samples of %0d, %0d unparsed lines", count, RaceSamples, unparsed));
  return count == RaceSamples && unparsed == 0;
endfunction

function automatic bit load_race_sets(input string folder = "");
  int fd;
  string line;
  int unsigned sets;
  int unsigned unparsed;
  bit seen[RaceSets][HK_CHANNELS];
  fd = open_race(folder, "iqc_race_sets.txt");
  if (fd == 0) return 1'b0;
  sets = 0;
  unparsed = 0;
  seen = '{default: 1'b0};
  while ($fgets(
      line, fd
  ) != 0) begin
    int unsigned number, channel, reason, ciq, cqq, dc_i, dc_q;
    if ($sscanf(
            line, "%d %d %d %h %h %h %h", number, channel, reason, ciq, cqq, dc_i, dc_q
        ) != 7 || number >= RaceSets || channel >= HK_CHANNELS || reason > 15 ||
            seen[number][channel]) begin
      unparsed++;
      check(1'b0, $sformatf("iqc_race_sets.txt: unparsed or repeated line %s", line));
    end else begin
      seen[number][channel] = 1'b1;
      sets++;
      race_reason[number][channel] = reason;
      race_ciq[number][channel] = {{14{ciq[17]}}, ciq[17:0]};
      race_cqq[number][channel] = {{14{cqq[17]}}, cqq[17:0]};
      race_dc[number][channel] = {dc_q[15:0], dc_i[15:0]};
    end
  end
  $fclose(fd);
  check(sets == RaceSets * HK_CHANNELS && unparsed == 0, $sformatf(
        "race sets: %0d channel sets of %0d, %0d unparsed lines",
        sets,
        RaceSets * HK_CHANNELS,
        unparsed
        ));
  return sets == RaceSets * HK_CHANNELS && unparsed == 0;
endfunction

// IQC_REJECT0 (register 0) or IQC_REJECT1 after a set
function automatic logic [31:0] race_reject_word(input int unsigned number,
                                                 input int unsigned register);
  logic [31:0] word;
  word = '0;
  for (int unsigned k = 0; k < 8; k++) word[4*k+:4] = 4'(race_reason[number][8*register+k]);
  return word;
endfunction

// Coefficients that a set swaps in, the identity where it rejected the channel
function automatic logic [31:0] race_set_ciq(input int unsigned number, input int unsigned channel);
  return (race_reason[number][channel] == 0) ? race_ciq[number][channel] : 32'h0;
endfunction

function automatic logic [31:0] race_set_cqq(input int unsigned number, input int unsigned channel);
  return (race_reason[number][channel] == 0) ? race_cqq[number][channel] : IQC_CQQ_RESET;
endfunction

function automatic logic [31:0] race_set_dc(input int unsigned number, input int unsigned channel);
  return (race_reason[number][channel] == 0) ? race_dc[number][channel] : 32'h0;
endfunction

// Race samples first to first + count - 1, each with its uncorrected beat
task automatic push_race_samples(input int unsigned first, input int unsigned count);
  for (int unsigned k = first; k < first + count; k++) begin
    u_adc.push_sample(race_channel[k], race_i[k], race_q[k], 1'b0, {race_q[k], race_i[k]});
  end
endtask

// One race sample replayed, with the source queue kept short
task automatic replay_race_sample(input int unsigned k, input logic chirp);
  u_adc.push_replay(1'b1, race_channel[k], race_i[k], race_q[k], chirp, 1'b1, k);
  while (u_adc.pending() >= 64) @(posedge clk);
endtask

// -----------------------------------------------------------------------------
// SAMPLE AND INTERRUPT MARKS
// -----------------------------------------------------------------------------
// Samples on the ADC ports since the last clear, the cycle of each race
// window's last sample, and the last rising edge of irq_o.
longint unsigned race_samples_seen = 0;
longint unsigned race_window_end       [RaceSets];
longint unsigned irq_rise_cycle = 0;
logic            irq_before = 1'b0;

initial foreach (race_window_end[w]) race_window_end[w] = 0;

always @(posedge clk) begin
  if (adc_valid && !in_reset) begin
    race_samples_seen++;
    if (race_samples_seen % RaceWindowSamples == 0 && race_samples_seen <= RaceSamples) begin
      race_window_end[race_samples_seen/RaceWindowSamples-1] = cycle;
    end
  end
  if (irq && !irq_before) irq_rise_cycle = cycle;
  irq_before = irq;
end

function automatic void clear_race_marks();
  race_samples_seen = 0;
  foreach (race_window_end[w]) race_window_end[w] = 0;
  irq_rise_cycle = 0;
endfunction
