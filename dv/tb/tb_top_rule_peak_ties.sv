module tb_top_rule_peak_ties;
  import hk_tb_pkg::*;

  localparam int unsigned Cases = 9;
  localparam logic [15:0] NoAngle = 16'hffff;
  localparam logic [31:0] PlusInfinity = 32'h7f80_0000;

  // PEAKS THE RULE GIVES
  // A peak's neighbours must have a larger denominator, or an equal one at a
  // larger angle, and equal denominators go by angle (specification,
  // Spectrum and peaks). The rows of host_ties are built so that these
  // follow from the case alone, and the bench holds them apart from the
  // model's records. Bit k of equal_power marks slots k and k+1 as a tie.
  logic [3:0][15:0] peak_angles[Cases];
  logic [2:0] equal_power[Cases];

  initial begin
    // zero row and impulse row, every angle equal
    peak_angles[0] = {NoAngle, NoAngle, NoAngle, 16'd0};
    peak_angles[1] = {NoAngle, NoAngle, NoAngle, 16'd0};
    equal_power[0] = 3'b000;
    equal_power[1] = 3'b000;

    // flat minima, a falling plateau, four and two pairs of equal peaks
    peak_angles[2] = {NoAngle, NoAngle, 16'd0, 16'd3};
    peak_angles[3] = {NoAngle, 16'd1, 16'd3, 16'd6};
    peak_angles[4] = {16'd6, 16'd4, 16'd2, 16'd0};
    peak_angles[5] = {16'd5, 16'd1, 16'd7, 16'd3};
    equal_power[2] = 3'b000;
    equal_power[3] = 3'b000;
    equal_power[4] = 3'b111;
    equal_power[5] = 3'b101;

    // zero denominators, a NaN between equals, the conjugate pair
    peak_angles[6] = {NoAngle, 16'd0, 16'd5, 16'd2};
    peak_angles[7] = {NoAngle, 16'd5, 16'd3, 16'd1};
    peak_angles[8] = {NoAngle, NoAngle, 16'd6, 16'd2};
    equal_power[6] = 3'b001;
    equal_power[7] = 3'b001;
    equal_power[8] = 3'b001;
  end

  function automatic int unsigned expected_count(input int unsigned k);
    int unsigned count = 0;
    for (int unsigned slot = 0; slot < 4; slot++) if (peak_angles[k][slot] != NoAngle) count++;
    return count;
  endfunction

  // Angles, count, unused slots and equal powers of one record. The zero
  // row clamps every pivot to the floor 2^-28, so d = 4 * 2^28 at every
  // angle, e = 0 and the power is 2^-30, with pivot_clamp and
  // scale_invalid. A zero denominator has the power +infinity.
  task automatic check_case(input int unsigned k, input record_bits_t bits);
    int unsigned wrong = 0;
    if (record_count(bits) != 8'(expected_count(k))) wrong++;
    for (int unsigned slot = 0; slot < 4; slot++) begin
      if (record_angle(bits, slot) != peak_angles[k][slot]) wrong++;
      if (peak_angles[k][slot] == NoAngle && record_power(bits, slot) != 32'h0) wrong++;
    end
    for (int unsigned slot = 0; slot < 3; slot++) begin
      if (equal_power[k][slot] && record_power(bits, slot) != record_power(bits, slot + 1)) begin
        wrong++;
      end
    end
    if (k == 0) begin
      if (record_power(bits, 0) != 32'h3080_0000 || record_flags(bits) != 8'h14) wrong++;
      if (record_exp(bits) != 16'sd0) wrong++;
    end
    if (k == 6 && (record_power(
            bits, 0
        ) != PlusInfinity || record_power(
            bits, 1
        ) != PlusInfinity)) begin
      wrong++;
    end
    env.check(wrong == 0, $sformatf(
              "case %0d peaks by the tie rule %h %h %h %h, count %0d: %s (%0d fields wrong)",
              k,
              peak_angles[k][0],
              peak_angles[k][1],
              peak_angles[k][2],
              peak_angles[k][3],
              expected_count(
                  k
              ),
              record_text(
                  bits
              ),
              wrong
              ));
  endtask

  // The tie requests of host_ties at the proof size, each alone with its
  // own steering table, every record against the model bit for bit and
  // against the peaks above, first with the AXI channels always ready and
  // then under random gaps.
  task automatic main();
    env.start_test(64);
    env.run_script("host_ties", 1'b1);
    env.check_ring_wr("end of the first run");
    env.check(env.seen_all.size() == Cases && env.records_matched == Cases, $sformatf(
              "%0d records written, %0d equal to the model, %0d cases",
              env.seen_all.size(),
              env.records_matched,
              Cases
              ));
    foreach (env.seen_all[n]) if (n < Cases) check_case(n, env.seen_all[n].bits);

    env.rerun_script_with_backpressure("host_ties", 9);
    env.check(
        env.records_matched == Cases, $sformatf(
        "under backpressure %0d records equal to the model, %0d cases", env.records_matched, Cases
        ));
    foreach (env.seen[n]) if (n < Cases) check_case(n, env.seen[n].bits);
    env.finish();
  endtask
endmodule
