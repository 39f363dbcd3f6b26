// Retract tests of both builds

// The output is held off behind two datagrams of 120 beats in all on both lines, so line B's
// next frame finds too little room to cut through. That frame carries one message of 342 bytes
// and fails, either on its FCS or, with cut set, by a framing fault that ends it 288 bytes into
// the message. Line A carries the datagram whole 300 cycles later. The message is stored in hold
// and leaves from hold as a speculative record once the output is let go. Each round lets the
// output go a few cycles later, so in some rounds the frame fails while the record is still
// leaving. Every retract must move next back within the bound of the claim-once checker, and the
// RETRACT must follow the whole record.
task test_retract_hold_record(bit cut);
  int stored_rounds = 0;
  start();
  line_a.duty_percent = 100;
  line_b.duty_percent = 100;
  go_live();
  for (int round = 0; round < 10; round++) begin
    gfh_datagram dgram;
    gfh_frame frame_b;
    int cut_record = -1, retract = -1, first_record;
    u64_t let_go;
    wait_lines_idle();
    wait_cycles(400);
    first_record = records.size();

    // Fill the output with 120 beats while it is held off
    out.hold_off = 1'b1;
    for (int filler = 0; filler < 2; filler++)
      send_both(publisher.datagram_of('{240, 240, 240, 240}), cycle);

    // Line B's failing frame, line A's copy later
    dgram = publisher.datagram_of('{342});
    frame_b = model_b.frame(dgram, cycle, !cut);
    if (cut) begin
      frame_b.cut(frame_b.payload_offset + dgram.message_offset[0] + 288);
      frame_b.framing_error = 1'b1;
    end
    send_line(SRC_LINE_B, frame_b);
    send_line(SRC_LINE_A, model_a.frame(dgram, cycle + 300));

    // Let the output go some cycles into line B's frame
    while (frame_b.first_cycle == 0) wait_cycles(1);
    wait_cycles(16 + 4 * round);
    let_go = cycle;
    out.hold_off = 1'b0;
    wait_lines_idle();
    wait_cycles(500);

    // Find line B's record and the RETRACT after it
    for (int i = first_record; i < records.size(); i++) begin
      if (records[i].user.kind == REC_MESSAGE && records[i].user.seq == dgram.seq &&
          records[i].user.source == SRC_LINE_B && cut_record < 0)
        cut_record = i;
      if (records[i].user.kind == REC_RETRACT && records[i].user.seq == dgram.seq && retract < 0)
        retract = i;
    end
    if (cut_record >= 0) begin
      $display("[%0d] round %0d, line B's frame %0d to %0d, output let go at %0d: %s in %0d beats",
               cycle, round, frame_b.first_cycle, frame_b.last_cycle, let_go,
               records[cut_record].describe(), records[cut_record].beats());
      check(records[cut_record].user.flags.speculative && records[cut_record].user.flags.aborted
              == cut, $sformatf("round %0d: line B's record is speculative, aborted %0d", round,
                                cut));
      check(retract == cut_record + 1, $sformatf(
            "round %0d: the RETRACT of %0d follows line B's record", round, dgram.seq));
      if (records[cut_record].user.flags.stored) stored_rounds++;
    end else begin
      $display("[%0d] round %0d, line B's frame %0d to %0d, output let go at %0d: %s", cycle,
               round, frame_b.first_cycle, frame_b.last_cycle, let_go,
               "line B's message never left");
      check(retract < 0, $sformatf("round %0d: no RETRACT without a record", round));
    end
  end
  feed(5, 4, 200);
  expect_complete(200_000);
  check(stored_rounds >= 3, $sformatf(
        "line B's record left from hold in 3 or more rounds (%0d)", stored_rounds));
  check(refmodel.losses == 0, "no LOSS");
endtask
