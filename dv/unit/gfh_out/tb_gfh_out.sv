// Output unit testbench

module tb_gfh_out;
  import gfh_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned MaxMessageBytes = 400;
  localparam int unsigned DrainLimit = 5_000;
  localparam logic [MSG_KEEP_WIDTH-1:0] RangeKeep = MSG_KEEP_WIDTH'(16'h00ff);
  localparam logic [MSG_KEEP_WIDTH-1:0] SessionKeep = MSG_KEEP_WIDTH'(16'h03ff);

  // Beat as the output should carry it
  typedef struct {
    int unsigned               index;
    logic [MSG_WIDTH-1:0]      data;
    logic [MSG_KEEP_WIDTH-1:0] keep;
    logic                      last;
    out_user_t                 user;
  } expected_t;

  // Traffic settings of one phase
  typedef struct {
    string       name;
    int unsigned cycles;
    int unsigned send_percent;
    int unsigned ready_percent;
    int unsigned stall_percent;
    int unsigned stall_length;
  } phase_t;

  logic                               clk;
  logic                               rst_n;
  logic                               in_valid;
  out_item_t                          in_item;
  logic                               pop;
  logic      [     MSG_WIDTH-1:0]     tdata;
  logic      [MSG_KEEP_WIDTH-1:0]     tkeep;
  logic                               tvalid;
  logic                               tlast;
  logic      [OUT_USER_WIDTH-1:0]     tuser;
  logic                               tready;

  gfh_out u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_valid_i  (in_valid),
      .in_i        (in_item),
      .pop_o       (pop),
      .out_tdata_o (tdata),
      .out_tkeep_o (tkeep),
      .out_tvalid_o(tvalid),
      .out_tlast_o (tlast),
      .out_tuser_o (tuser),
      .out_tready_i(tready)
  );

  // Results and random source
  longint unsigned cycle = 0;
  int unsigned     passed = 0;
  int unsigned     failed = 0;
  int unsigned     rng_state = 32'h2468_ace1;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned below(int unsigned bound);
    return (bound == 0) ? 0 : rnd() % bound;
  endfunction

  function automatic logic [63:0] rnd64();
    return {rnd(), rnd()};
  endfunction

  function automatic logic [MSG_WIDTH-1:0] rnd_data();
    return {rnd(), rnd(), rnd(), rnd()};
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 50) $display("[%0d] gfh_out: FAIL %s", cycle, what);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("gfh_out: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "gfh_out: watchdog expired");
    end
  end

  // Bytes that carry meaning
  function automatic logic [MSG_WIDTH-1:0] keep_mask(logic [MSG_KEEP_WIDTH-1:0] keep);
    logic [MSG_WIDTH-1:0] mask;
    for (int lane = 0; lane < MSG_KEEP_WIDTH; lane++) mask[8*lane+:8] = {8{keep[lane]}};
    return mask;
  endfunction

  // Output beat of an item, from the record table
  function automatic expected_t expect_of(out_item_t item);
    expected_t beat;
    beat.data              = 'x;
    beat.user              = '0;
    beat.user.seq          = item.desc.seq;
    beat.user.ingress_time = item.desc.ingress_time;
    beat.user.source       = item.desc.source;
    beat.user.kind         = item.kind;
    beat.user.epoch        = item.desc.epoch;
    beat.last              = 1'b1;
    case (item.kind)
      REC_MESSAGE: begin
        beat.data       = item.data;
        beat.keep       = item.keep;
        beat.last       = item.last;
        beat.user.flags = item.desc.flags;
      end
      REC_COMMIT, REC_RETRACT, REC_LOSS: begin
        beat.data[63:0]  = 64'(item.range_last);
        beat.keep        = RangeKeep;
        beat.user.commit = item.kind == REC_COMMIT;
      end
      default: begin
        for (int lane = 0; lane < 10; lane++) begin
          beat.data[8*lane+:8] = item.data[79-8*lane-:8];
        end
        beat.keep = SessionKeep;
      end
    endcase
    return beat;
  endfunction

  // Record generator, one beat per entry
  out_item_t pending[$];
  int unsigned records[6];

  function automatic msg_desc_t random_desc();
    msg_desc_t desc;
    desc              = '0;
    desc.seq          = seq_t'(rnd64());
    desc.ingress_time = time_t'(rnd64());
    desc.source       = source_e'(below(3));
    desc.len          = msg_len_t'(rnd());
    desc.frame        = frame_id_t'(rnd());
    desc.epoch        = epoch_t'(rnd());
    desc.cls          = class_e'(rnd());
    desc.flags        = msg_flags_t'(rnd());
    return desc;
  endfunction

  function automatic void add_record();
    out_item_t item;
    record_e   kind;
    int unsigned choice;
    choice = below(100);
    if (choice < 70) kind = REC_MESSAGE;
    else if (choice < 78) kind = REC_COMMIT;
    else if (choice < 86) kind = REC_RETRACT;
    else if (choice < 92) kind = REC_LOSS;
    else if (choice < 96) kind = REC_SESSION;
    else kind = REC_END_OF_SESSION;
    records[kind]++;

    // Fill the fields the output ignores with noise
    item            = '0;
    item.kind       = kind;
    item.desc       = random_desc();
    item.range_last = seq_t'(rnd64());
    item.data       = rnd_data();
    item.keep       = MSG_KEEP_WIDTH'(rnd());
    item.last       = rnd() % 2;
    if (kind == REC_LOSS) begin
      item.desc.ingress_time = '0;
      item.desc.source       = SRC_LINE_A;
    end

    if (kind != REC_MESSAGE) begin
      pending.push_back(item);
    end else begin
      int unsigned length;
      int unsigned beats;
      bit          aborted;
      length = (below(4) == 0) ? 16 * (1 + below(MaxMessageBytes / 16)) : 1 + below(MaxMessageBytes);
      beats = (length + 15) / 16;
      aborted = below(10) == 0;
      item.desc.len = msg_len_t'(length);
      item.desc.flags.aborted = 1'b0;
      if (aborted) item.desc.flags.speculative = 1'b1;
      for (int index = 0; index < beats; index++) begin
        item.data = rnd_data();
        item.last = index == beats - 1;
        if (!item.last) begin
          item.keep = '1;
        end else begin
          item.keep = (length % 16 == 0) ? '1 : MSG_KEEP_WIDTH'((1 << (length % 16)) - 1);
          item.desc.flags.aborted = aborted;
        end
        pending.push_back(item);
      end
    end
  endfunction

  // Stimulus and scoreboard
  phase_t      phase;
  expected_t   expected       [$];
  int unsigned credit = OUT_CAPACITY;
  int unsigned sent = 0;
  int unsigned beats_checked = 0;
  int unsigned cut_through = 0;
  int unsigned due_index;
  bit          due = 1'b0;
  int unsigned stall_left = 0;
  int unsigned lowest_credit = OUT_CAPACITY;
  bit          sending = 1'b1;
  out_item_t   driven;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_item  <= out_item_t'({rnd_data(), rnd_data(), rnd_data()});
      tready   <= 1'b0;
      expected.delete();
      pending.delete();
      credit = OUT_CAPACITY;
      due = 1'b0;
    end else begin
      bit          leaving;
      bit          send;
      out_item_t   item;

      // Check a beat that should have cut through
      if (due) begin
        check(tvalid && expected.size() > 0 && expected[0].index == due_index, $sformatf(
              "beat %0d cut through to the output a cycle after it arrived", due_index));
        cut_through++;
        due = 1'b0;
      end

      // Compare the presented beat while it waits and when it leaves
      leaving = tvalid && tready;
      check(pop == leaving, "pop_o marks exactly the beats that leave");
      if (tvalid) begin
        if (expected.size() == 0) begin
          check(1'b0, "beat presented with none expected");
        end else begin
          expected_t want;
          want = expected[0];
          check((tdata & keep_mask(want.keep)) == (want.data & keep_mask(want.keep)), $sformatf(
                "tdata of beat %0d: %h, expected %h under keep %h", want.index, tdata, want.data,
                want.keep));
          check(tkeep == want.keep, $sformatf(
                "tkeep of beat %0d: %h, expected %h", want.index, tkeep, want.keep));
          check(tlast == want.last, $sformatf("tlast of beat %0d", want.index));
          check(tuser == want.user, $sformatf(
                "tuser of beat %0d: %h, expected %h", want.index, tuser, want.user));
          if (leaving) begin
            void'(expected.pop_front());
            beats_checked++;
          end
        end
      end

      // Take the beat sent in this cycle. With nothing left inside after this cycle's pop, it
      // should be presented in the next cycle.
      if (in_valid) begin
        expected_t want;
        check(credit > 0, "beat sent without credit");
        want = expect_of(in_item);
        want.index = sent;
        if (expected.size() == 0) begin
          due = 1'b1;
          due_index = sent;
        end
        expected.push_back(want);
        sent++;
      end

      // Count the credit as the merge does
      credit = credit + 32'(pop) - 32'(in_valid);
      if (credit < lowest_credit) lowest_credit = credit;

      // Send the next beat while credit lasts
      if (pending.size() < 2) add_record();
      send = sending && credit > 0 && below(100) < phase.send_percent;
      if (send) begin
        item = pending.pop_front();
        in_item <= item;
      end else begin
        in_item <= out_item_t'({rnd_data(), rnd_data(), rnd_data()});
      end
      in_valid <= send;

      // Stall the output in runs
      if (stall_left > 0) begin
        stall_left--;
        tready <= 1'b0;
      end else if (below(1000) < phase.stall_percent) begin
        stall_left = 1 + below(phase.stall_length);
        tready <= 1'b0;
      end else begin
        tready <= below(100) < phase.ready_percent;
      end
    end
  end

  task automatic run_phase(phase_t settings);
    int unsigned start_beats;
    int unsigned start_cut;
    start_beats = beats_checked;
    start_cut = cut_through;
    lowest_credit = credit;
    $display("[%0d] gfh_out: phase %s", cycle, settings.name);
    phase = settings;
    sending = 1'b1;
    repeat (settings.cycles) @(posedge clk);
    $display("[%0d] gfh_out: phase %s checked %0d beats, %0d cut through, lowest credit %0d",
             cycle, settings.name, beats_checked - start_beats, cut_through - start_cut,
             lowest_credit);
  endtask

  // Stop sending and let every beat leave
  task automatic drain();
    int unsigned waited = 0;
    sending = 1'b0;
    phase.ready_percent = 100;
    phase.stall_percent = 0;
    while ((expected.size() > 0 || in_valid) && waited < DrainLimit) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    check(expected.size() == 0, $sformatf("%0d beats never left", expected.size()));
    check(credit == OUT_CAPACITY, $sformatf("credit back to %0d after the drain", credit));
    check(!tvalid, "output idle after the drain");
  endtask

  initial begin
    phase = '{name: "reset", cycles: 0, send_percent: 0, ready_percent: 100, stall_percent: 0,
              stall_length: 1};
    in_valid = 1'b0;
    tready = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_phase('{name: "sparse, output ready", cycles: 20_000, send_percent: 20,
                ready_percent: 100, stall_percent: 0, stall_length: 1});
    run_phase('{name: "full rate, output ready", cycles: 20_000, send_percent: 100,
                ready_percent: 100, stall_percent: 0, stall_length: 1});
    run_phase('{name: "short stalls", cycles: 40_000, send_percent: 70, ready_percent: 85,
                stall_percent: 20, stall_length: 6});
    run_phase('{name: "half ready", cycles: 40_000, send_percent: 60, ready_percent: 50,
                stall_percent: 0, stall_length: 1});
    run_phase('{name: "long stalls to full", cycles: 60_000, send_percent: 90,
                ready_percent: 95, stall_percent: 4, stall_length: 400});
    run_phase('{name: "slow output", cycles: 40_000, send_percent: 100, ready_percent: 15,
                stall_percent: 0, stall_length: 1});
    run_phase('{name: "bursts", cycles: 40_000, send_percent: 35, ready_percent: 70,
                stall_percent: 30, stall_length: 30});
    drain();

    // Restart after a reset with beats inside
    $display("[%0d] gfh_out: reset with beats inside", cycle);
    run_phase('{name: "fill before reset", cycles: 300, send_percent: 100, ready_percent: 0,
                stall_percent: 0, stall_length: 1});
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    check(!tvalid, "output idle in reset");
    rst_n <= 1'b1;
    @(posedge clk);
    run_phase('{name: "after reset", cycles: 20_000, send_percent: 80, ready_percent: 70,
                stall_percent: 10, stall_length: 50});
    drain();

    $display("gfh_out: %0d beats checked, %0d cut through, records %0d message %0d commit",
             beats_checked, cut_through, records[REC_MESSAGE], records[REC_COMMIT]);
    $display("gfh_out: records %0d retract %0d loss %0d session %0d end of session",
             records[REC_RETRACT], records[REC_LOSS], records[REC_SESSION],
             records[REC_END_OF_SESSION]);
    check(beats_checked > 100_000, "enough beats checked");
    check(cut_through > 1_000, "enough beats cut through");
    $display("gfh_out: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
