// Line skew tests of both builds

localparam logic [11:0] REG_LINE_SKEW = 12'h098;

// Both lines carry every datagram of 1 to 4 messages, one every 150 to 300 cycles, with the same
// framing at full rate. Line A runs 1 cycle behind line B, then the lines run 2, -2, 3, -3, 5, -5,
// 9, -9, 20 and -40 cycles apart (line A's arrival less line B's), about 4,000 cycles each, and
// last side by side. LINE_SKEW read at the end of each phase must give that phase's skew, with
// LATE_B set while line B is the later line or the lines are side by side.
task test_line_skew_phases();
  int skews[$] = '{1, 2, -2, 3, -3, 5, -5, 9, -9, 20, -40, 0};
  start();
  line_a.duty_percent = 100;
  line_b.duty_percent = 100;
  go_live();
  wait_lines_idle();
  wait_cycles(300);
  foreach (skews[phase]) begin
    int skew = skews[phase];
    u64_t delay_a = skew > 0 ? u64_t'(skew) : 0;
    u64_t delay_b = skew < 0 ? u64_t'(-skew) : 0;
    gfh_frame frames_a[$], frames_b[$];
    int offsets_wrong = 0;
    logic [31:0] value;
    int expected_cycles;
    bit expected_late_b;

    // Send the phase's datagrams on both lines
    for (int i = 0; i < 18; i++) begin
      gfh_datagram dgram = publisher.datagram(rng.range(1, 4));
      gfh_frame frame_a = model_a.frame(dgram, cycle + delay_a);
      gfh_frame frame_b = model_b.frame(dgram, cycle + delay_b);
      line_a.schedule(frame_a);
      line_b.schedule(frame_b);
      frames_a.push_back(frame_a);
      frames_b.push_back(frame_b);
      wait_cycles(rng.range(150, 300));
    end
    wait_lines_idle();
    wait_cycles(100);

    // Check that every message arrived the phase's skew apart
    foreach (frames_a[k])
      foreach (frames_a[k].dgram.messages[m])
        if (int'(frames_a[k].message_stamp_cycle(m)) - int'(frames_b[k].message_stamp_cycle(m))
            != skew)
          offsets_wrong++;
    check(offsets_wrong == 0, $sformatf(
          "every message of the phase arrived %0d cycles apart (%0d did not)", skew,
          offsets_wrong));

    // Read the skew
    read(REG_LINE_SKEW, value);
    expected_cycles = skew < 0 ? -skew : skew;
    expected_late_b = skew <= 0;
    $display("[%0d] lines %0d cycles apart: LINE_SKEW %0d cycles, LATE_B %0d, VALID %0d", cycle,
             skew, value[15:0], value[16], value[31]);
    check(value[31] && value[15:0] == 16'(expected_cycles) && value[16] == expected_late_b,
          $sformatf("LINE_SKEW gives %0d cycles with LATE_B %0d (read %0d, LATE_B %0d, VALID %0d)",
                    expected_cycles, expected_late_b, value[15:0], value[16], value[31]));
  end
  $display("LINE_SKEW followed %0d phases", skews.size());
  expect_complete(100_000);
endtask
