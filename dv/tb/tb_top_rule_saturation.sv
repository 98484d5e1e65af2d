module tb_top_rule_saturation;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  localparam logic [31:0] CorrectOnly = 32'h0000_0e01;  // correct, WLOG 14
  localparam int unsigned RandomPatterns = 16;

  logic [31:0] model_ciq[HK_CHANNELS];
  logic [31:0] model_cqq[HK_CHANNELS];
  logic [31:0] model_dc[HK_CHANNELS];
  logic [31:0] random_state = 32'h6c07_a4e1;

  // ---------------------------------------------------------------------------
  // MODEL FILES
  // ---------------------------------------------------------------------------
  // Active coefficients at the last checkpoint of iqc_seq_regs.txt, which
  // is the state at the end of the stream.
  function automatic bit load_coefficients();
    int fd;
    string line;
    int unsigned last;
    int unsigned found;
    bit seen[3][HK_CHANNELS];
    fd = env.open_vector("iqc_seq_regs.txt");
    if (fd == 0) return 1'b0;
    last = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      int unsigned index, offset, select, value, mask;
      if ($sscanf(line, "%d %h %d %h %h", index, offset, select, value, mask) == 5) begin
        if (index > last) last = index;
      end
    end
    $fclose(fd);
    fd = env.open_vector("iqc_seq_regs.txt");
    found = 0;
    seen = '{default: 1'b0};
    while ($fgets(
        line, fd
    ) != 0) begin
      int unsigned index, offset, select, value, mask;
      if ($sscanf(line, "%d %h %d %h %h", index, offset, select, value, mask) != 5) continue;
      if (index != last || select >= HK_CHANNELS) continue;
      case (12'(offset))
        REG_IQC_CIQ: begin
          model_ciq[select] = value;
          seen[0][select]   = 1'b1;
        end
        REG_IQC_CQQ: begin
          model_cqq[select] = value;
          seen[1][select]   = 1'b1;
        end
        REG_IQC_DC: begin
          model_dc[select] = value;
          seen[2][select]  = 1'b1;
        end
        default: ;
      endcase
    end
    $fclose(fd);
    foreach (seen[kind, channel]) if (seen[kind][channel]) found++;
    env.check(found == 3 * HK_CHANNELS, $sformatf(
              "iqc_seq_regs.txt checkpoint %0d: %0d of %0d coefficient words",
              last,
              found,
              3 * HK_CHANNELS
              ));
    return found == 3 * HK_CHANNELS;
  endfunction

  // Channel after the last sample of iqc_seq_in.txt, which the ingest expects.
  function automatic int unsigned next_channel();
    int fd;
    string line;
    int unsigned channel;
    channel = 0;
    fd = env.open_vector("iqc_seq_in.txt");
    if (fd == 0) return 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      int unsigned valid, value_channel, value_i, value_q, chirp, ready;
      if (line.getc(0) != "D") continue;
      if ($sscanf(
              line, "D %d %h %h %h %d %d", valid, value_channel, value_i, value_q, chirp, ready
          ) == 6 && valid == 1) begin
        channel = (value_channel + 1) % HK_CHANNELS;
      end
    end
    $fclose(fd);
    return channel;
  endfunction

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  // The iqc_seq stream leaves the model's coefficients active, with DC
  // offsets of both signs up to 335 and c_qq up to 2.3. Full-scale samples
  // then take dI = xI - dc_i and dQ past the 16-bit range. The specification
  // (Ingest and correction) keeps dI and dQ exact on 17 bits, saturates yI
  // and yQ to 16 bits and forms yQ from the unsaturated dI. Every channel
  // gets every pattern, and the bench counts from the model's coefficients
  // alone that each rail and the unsaturated dI in yQ are reached.
  task automatic main();
    logic [15:0] pattern_i[$];
    logic [15:0] pattern_q[$];
    int unsigned channel;
    int unsigned high_i, low_i, high_q, low_q, exact_i;
    int unsigned samples;
    logic [31:0] errors_before;
    logic [31:0] discards_before;
    longint unsigned checked_before;

    env.reset_block(4);
    env.run_stream("iqc_seq", 0, 1'b0);
    if (!load_coefficients()) env.finish();
    channel = next_channel();
    env.reg_read(REG_IQC_SEQ_ERRORS, errors_before);
    env.reg_read(REG_IQC_DISCARDS, discards_before);
    env.reg_write(REG_IQC_CTRL, CorrectOnly);

    // both rails in every combination, then random full-range values
    pattern_i = '{
        16'h7fff,
        16'h8000,
        16'h7fff,
        16'h8000,
        16'h7fff,
        16'h8000,
        16'h0000,
        16'h0000,
        16'h8000,
        16'h7fff,
        16'h7530,
        16'h8ad0,
        16'h8001,
        16'h7ffe
    };
    pattern_q = '{
        16'h7fff,
        16'h8000,
        16'h8000,
        16'h7fff,
        16'h0000,
        16'h0000,
        16'h7fff,
        16'h8000,
        16'hfc18,
        16'h03e8,
        16'h8ad0,
        16'h7530,
        16'h7ffe,
        16'h8001
    };
    for (int unsigned k = 0; k < RandomPatterns; k++) begin
      random_state = xorshift32(random_state);
      pattern_i.push_back(random_state[15:0]);
      pattern_q.push_back(random_state[31:16]);
    end

    high_i = 0;
    low_i = 0;
    high_q = 0;
    low_q = 0;
    exact_i = 0;
    samples = 0;
    checked_before = env.u_sink.data_checked;
    foreach (pattern_i[p]) begin
      for (int unsigned step = 0; step < HK_CHANNELS; step++) begin
        longint difference_i;
        longint difference_q;
        longint sum;
        logic [31:0] expected;
        longint clipped_i;
        longint other;
        difference_i = longint'($signed(pattern_i[p])) - longint'($signed(model_dc[channel][15:0]));
        difference_q = longint'($signed(pattern_q[p])) -
            longint'($signed(model_dc[channel][31:16]));
        sum = longint'($signed(model_ciq[channel])) * difference_i +
            longint'($signed(model_cqq[channel])) * difference_q + 8192;
        if (difference_i > 32767) high_i++;
        if (difference_i < -32768) low_i++;
        if ((sum >>> 14) > 32767) high_q++;
        if ((sum >>> 14) < -32768) low_q++;
        expected = env.corrected_beat(model_ciq[channel], model_cqq[channel], model_dc[channel],
                                      pattern_i[p], pattern_q[p]);
        // the yQ that a dI saturated before the product would give
        clipped_i = (difference_i > 32767) ? 32767 : (difference_i < -32768) ? -32768 : difference_i;
        other = (longint'($signed(model_ciq[channel])) * clipped_i +
                 longint'($signed(model_cqq[channel])) * difference_q + 8192) >>> 14;
        other = (other > 32767) ? 32767 : (other < -32768) ? -32768 : other;
        if (16'(other) != expected[31:16]) exact_i++;
        env.u_adc.push_sample(4'(channel), pattern_i[p], pattern_q[p], 1'b0, expected);
        samples++;
        channel = (channel + 1) % HK_CHANNELS;
      end
    end
    env.wait_source_empty();
    env.cycles(16);

    env.note($sformatf(
             "%0d samples: dI above and below 16 bits %0d and %0d, yQ before saturation above and below %0d and %0d, yQ changed by a saturated dI %0d",
             samples,
             high_i,
             low_i,
             high_q,
             low_q,
             exact_i
             ));
    env.check(high_i != 0 && low_i != 0 && high_q != 0 && low_q != 0 && exact_i != 0, $sformatf(
              "patterns reach both rails of yI (%0d, %0d) and yQ (%0d, %0d) and a yQ that a saturated dI would change (%0d)",
              high_i,
              low_i,
              high_q,
              low_q,
              exact_i
              ));
    env.check(env.u_sink.data_checked - checked_before == longint'(samples), $sformatf(
              "%0d beats compared with the correction formula, %0d samples sent",
              env.u_sink.data_checked - checked_before,
              samples
              ));
    env.reg_expect(REG_IQC_SEQ_ERRORS, errors_before, 32'hffff_ffff,
                   "no sequence error, the samples continue the stream's channel order");
    env.reg_expect(REG_IQC_DISCARDS, discards_before, 32'hffff_ffff, "no discard");
    env.finish();
  endtask
endmodule
