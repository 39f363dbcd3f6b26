// Spill store testbench

module tb_gfh_spill;
  import gfh_pkg::*;

  localparam int unsigned WatchdogCycles = 6_000_000;
  localparam int unsigned QuietCycles = 400;
  localparam int unsigned DrainTimeout = 400_000;
  localparam int unsigned FramePayload = 1452;
  localparam int unsigned DrainMessages = 3000;
  localparam int unsigned DrainBytes = 64;
  localparam int unsigned DrainFrame = 20;
  localparam int unsigned DrainFrom = 100;
  localparam int unsigned DrainTo = 2800;
  localparam real DrainTarget = 90.0;
  localparam int unsigned DiscardTimeout = 200_000;

  // A sequence is known by its epoch, since each session starts again at 1
  typedef logic [EPOCH_WIDTH+SEQ_WIDTH-1:0] msg_key_t;

  // Message as the merge sent it
  class spill_msg;
    seq_t         seq;
    time_t        ingress_time;
    source_e      source;
    frame_id_t    frame;
    epoch_t       epoch;
    msg_len_t     len;
    bit           speculative;
    bit           aborted;
    bit           replayed;
    bit           truncated;
    byte unsigned data         [$];
  endclass

  // Stream settings of one phase
  typedef struct {
    string       name;
    int unsigned frames;
    dram_addr_t  data_base;
    dram_addr_t  data_size;
    dram_addr_t  index_base;
    dram_addr_t  index_size;
    int unsigned read_percent;
    int unsigned publish_mode;
    int unsigned dram_ready;
    int unsigned dram_stall;
    int unsigned spec_percent;
    int unsigned retract_percent;
    int unsigned gap_percent;
    int unsigned error_period;
    bit          hold_reader;
    bit          mid_reset;
  } phase_t;

  logic                               clk;
  logic                               rst_n;
  gfh_cfg_t                           cfg;
  logic                               wr_valid;
  logic                               wr_ready;
  msg_beat_t                          wr_beat;
  logic                               frame_valid;
  frame_event_t                       frame_event;
  logic                               publish;
  logic                               discard;
  logic                               discarding;
  logic                               rd_valid;
  logic                               rd_ready;
  msg_beat_t                          rd_beat;
  logic         [               31:0] count;
  logic                               loss_valid;
  seq_t                               loss_seq;
  epoch_t                             loss_epoch;
  logic                               error_valid;
  logic         [                1:0] resp_error;
  spill_total_t                       discarded;
  seq_t                               error_first;
  seq_t                               error_last;

  logic         [  DRAM_ID_WIDTH-1:0] awid;
  logic         [DRAM_ADDR_WIDTH-1:0] awaddr;
  logic         [ DRAM_LEN_WIDTH-1:0] awlen;
  logic         [                2:0] awsize;
  logic         [                1:0] awburst;
  logic                               awvalid;
  logic                               awready;
  logic         [DRAM_DATA_WIDTH-1:0] wdata;
  logic         [DRAM_STRB_WIDTH-1:0] wstrb;
  logic                               wlast;
  logic                               wvalid;
  logic                               wready;
  logic         [  DRAM_ID_WIDTH-1:0] bid;
  logic         [                1:0] bresp;
  logic                               bvalid;
  logic                               bready;
  logic         [  DRAM_ID_WIDTH-1:0] arid;
  logic         [DRAM_ADDR_WIDTH-1:0] araddr;
  logic         [ DRAM_LEN_WIDTH-1:0] arlen;
  logic         [                2:0] arsize;
  logic         [                1:0] arburst;
  logic                               arvalid;
  logic                               arready;
  logic         [  DRAM_ID_WIDTH-1:0] rid;
  logic         [DRAM_DATA_WIDTH-1:0] rdata;
  logic         [                1:0] rresp;
  logic                               rlast;
  logic                               rvalid;
  logic                               rready;

  gfh_spill u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .spill_wr_valid_i   (wr_valid),
      .spill_wr_ready_o   (wr_ready),
      .spill_wr_i         (wr_beat),
      .spill_frame_valid_i(frame_valid),
      .spill_frame_i      (frame_event),
      .spill_publish_i    (publish),
      .spill_discard_i    (discard),
      .spill_discarding_o (discarding),
      .spill_rd_valid_o   (rd_valid),
      .spill_rd_ready_i   (rd_ready),
      .spill_rd_o         (rd_beat),
      .spill_count_o      (count),
      .spill_loss_valid_o (loss_valid),
      .spill_loss_seq_o   (loss_seq),
      .spill_loss_epoch_o (loss_epoch),
      .dram_error_valid_o (error_valid),
      .dram_error_first_o (error_first),
      .dram_error_last_o  (error_last),
      .dram_resp_error_o  (resp_error),
      .spill_discarded_o  (discarded),
      .dram_awid_o        (awid),
      .dram_awaddr_o      (awaddr),
      .dram_awlen_o       (awlen),
      .dram_awsize_o      (awsize),
      .dram_awburst_o     (awburst),
      .dram_awvalid_o     (awvalid),
      .dram_awready_i     (awready),
      .dram_wdata_o       (wdata),
      .dram_wstrb_o       (wstrb),
      .dram_wlast_o       (wlast),
      .dram_wvalid_o      (wvalid),
      .dram_wready_i      (wready),
      .dram_bid_i         (bid),
      .dram_bresp_i       (bresp),
      .dram_bvalid_i      (bvalid),
      .dram_bready_o      (bready),
      .dram_arid_o        (arid),
      .dram_araddr_o      (araddr),
      .dram_arlen_o       (arlen),
      .dram_arsize_o      (arsize),
      .dram_arburst_o     (arburst),
      .dram_arvalid_o     (arvalid),
      .dram_arready_i     (arready),
      .dram_rid_i         (rid),
      .dram_rdata_i       (rdata),
      .dram_rresp_i       (rresp),
      .dram_rlast_i       (rlast),
      .dram_rvalid_i      (rvalid),
      .dram_rready_o      (rready)
  );

  gfh_dram_model #(
      .READ_LATENCY   (120),
      .READ_INTERLEAVE(1'b1),
      .SEED           (11)
  ) u_dram (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .dram_awid_i   (awid),
      .dram_awaddr_i (awaddr),
      .dram_awlen_i  (awlen),
      .dram_awsize_i (awsize),
      .dram_awburst_i(awburst),
      .dram_awvalid_i(awvalid),
      .dram_awready_o(awready),
      .dram_wdata_i  (wdata),
      .dram_wstrb_i  (wstrb),
      .dram_wlast_i  (wlast),
      .dram_wvalid_i (wvalid),
      .dram_wready_o (wready),
      .dram_bid_o    (bid),
      .dram_bresp_o  (bresp),
      .dram_bvalid_o (bvalid),
      .dram_bready_i (bready),
      .dram_arid_i   (arid),
      .dram_araddr_i (araddr),
      .dram_arlen_i  (arlen),
      .dram_arsize_i (arsize),
      .dram_arburst_i(arburst),
      .dram_arvalid_i(arvalid),
      .dram_arready_o(arready),
      .dram_rid_o    (rid),
      .dram_rdata_o  (rdata),
      .dram_rresp_o  (rresp),
      .dram_rlast_o  (rlast),
      .dram_rvalid_o (rvalid),
      .dram_rready_i (rready)
  );

  // Results
  int unsigned     cycle;
  int unsigned     passed;
  int unsigned     failed;

  // Seeded xorshift source
  longint unsigned rng_state;

  // Expectation, built from what the store accepted
  spill_msg        expected          [        $];
  spill_msg        pending           [        $];
  bit              lost_seq          [msg_key_t];
  seq_t            range_first       [        $];
  seq_t            range_last        [        $];
  logic            open_frame;
  source_e         open_source;
  frame_id_t       open_id;
  bit              loss_run;
  epoch_t          loss_run_epoch;

  // Driver state
  spill_msg        wr_msg;
  seq_t            next_seq;
  time_t           next_time;
  epoch_t          epoch;
  frame_id_t       frame_ids         [        3];
  int unsigned     event_request;
  int unsigned     event_served;
  int unsigned     event_wait;
  int unsigned     event_delay;
  bit              event_counting;
  frame_event_t    event_next;
  int unsigned     read_percent;
  int unsigned     publish_mode;
  bit              in_reset_check;

  // Output reassembly
  bit              out_open;
  msg_desc_t       out_desc;
  byte unsigned    out_bytes         [        $];
  int unsigned     out_beats;

  // Counters per phase
  int unsigned     sent_messages;
  int unsigned     delivered;
  int unsigned     skipped_lost;
  int unsigned     skipped_error;
  int unsigned     loss_reports;
  int unsigned     error_reports;
  int unsigned     resp_errors;
  int unsigned     resp_errors_base;
  int unsigned     discarded_total;

  // Reports and deliveries of the epoch phase
  seq_t            report_seqs       [        $];
  epoch_t          report_epochs     [        $];
  bit              delivered_seq     [msg_key_t];

  // Paths the random phases must reach, counted from the store's internal events
  int unsigned     cover_rollback;
  int unsigned     cover_held;
  int unsigned     cover_same_cycle;
  int unsigned     cover_filler;
  int unsigned     cover_stall;
  int unsigned     cover_stuck;
  int unsigned     cover_rewrite;
  int unsigned     cover_discard;
  int unsigned     cover_resync;
  int unsigned     cover_read_error;
  int unsigned     cover_time_break;
  int unsigned     cover_full_block;
  int unsigned     cover_restart;
  int unsigned     cover_report_wait;

  // Drain measurement
  bit              measure;
  int unsigned     measure_cycles;
  int unsigned     measure_beats;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned below(int unsigned bound);
    return (bound == 0) ? 0 : rnd() % bound;
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("gfh_spill: ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic bit in_range(seq_t seq);
    foreach (range_first[i]) begin
      if ((seq >= range_first[i]) && (seq <= range_last[i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic msg_key_t key_of(epoch_t msg_epoch, seq_t seq);
    return {msg_epoch, seq};
  endfunction

  function automatic int unsigned beats_of(msg_len_t len);
    return (len == 0) ? 1 : (int'(len) + 15) / 16;
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "gfh_spill: watchdog expired after %0d cycles", cycle);
    end
  end

  // Reader ready and the publish level: low, toggling or high
  always @(posedge clk) begin
    rd_ready <= chance(read_percent);
    if (publish_mode == 0) publish <= 1'b0;
    else if (publish_mode == 2) publish <= 1'b1;
    else if (below(400) == 0) publish <= !publish;
  end

  // Frame resolution a few cycles after the frame's last beat
  always @(posedge clk) begin
    frame_valid <= 1'b0;
    if (event_request == event_served) begin
      event_counting = 1'b0;
    end else if (!event_counting) begin
      event_counting = 1'b1;
      event_delay = event_wait;
    end
    if (event_counting) begin
      if (event_delay == 0) begin
        frame_valid <= 1'b1;
        frame_event <= event_next;
        event_served   = event_request;
        event_counting = 1'b0;
      end else begin
        event_delay = event_delay - 1;
      end
    end else if (below(300) == 0) begin
      // Resolutions of frames that went elsewhere, never the open one
      frame_valid <= 1'b1;
      frame_event <= '{source: SRC_REPLAY, frame: frame_id_t'(below(16)), commit: chance(50)};
    end
  end

  // Count the paths the phases reach
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_pack.rollback) cover_rollback++;
      if (wr_valid && u_dut.u_front.beat_held) cover_held++;
      if (u_dut.u_front.skid_push && u_dut.u_front.skid_in.resolve && u_dut.u_front.skid_in.beat)
        cover_same_cycle++;
      if (u_dut.u_pack.filler_q) cover_filler++;
      if (u_dut.u_front.s2_stall) cover_stall++;
      if (u_dut.u_front.s2_consume && u_dut.u_front.is_first && u_dut.u_front.drop &&
          !u_dut.u_front.ring_full)
        cover_stuck++;
      if (u_dut.u_write.load_rewrite) cover_rewrite++;
      if (u_dut.u_unpack.load_job && u_dut.job.discard) cover_discard++;
      if (u_dut.u_entry.error_valid_o && u_dut.u_entry.error_ready_i) cover_resync++;
      if (u_dut.u_unpack.report) cover_read_error++;
      if (u_dut.u_front.s2_consume && u_dut.u_front.store && u_dut.u_front.st_block_open &&
          !u_dut.u_front.fits)
        cover_time_break++;
      if (u_dut.u_front.s2_consume && u_dut.u_front.store &&
          (u_dut.u_front.st_count == SPILL_COUNT_WIDTH'(SPILL_BLOCK_MESSAGES)))
        cover_full_block++;
      if (u_dut.restart_q) cover_restart++;
      if (u_dut.u_front.s2_valid_q && u_dut.u_front.report_wait) cover_report_wait++;
    end
  end

  // Model the input side: what the store accepted, and how frames resolved
  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      pending.delete();
      open_frame <= 1'b0;
    end else begin
      if (frame_valid && open_frame && (frame_event.source == open_source) &&
          (frame_event.frame == open_id)) begin
        if (frame_event.commit) begin
          foreach (pending[i]) expected.push_back(pending[i]);
        end
        pending.delete();
        open_frame <= 1'b0;
      end
      if (wr_valid && wr_ready) begin
        if (wr_beat.first) begin
          sent_messages <= sent_messages + 1;
          if (wr_msg.speculative) begin
            pending.push_back(wr_msg);
            open_frame  <= 1'b1;
            open_source <= wr_msg.source;
            open_id     <= wr_msg.frame;
          end else begin
            expected.push_back(wr_msg);
          end
        end
      end
    end
  end

  // Account for a message that never came out. A loss report starts a run, which covers the
  // messages of its own epoch up to the next one delivered.
  function automatic void skip_message(spill_msg want, string name);
    if (lost_seq.exists(key_of(want.epoch, want.seq))) begin
      loss_run = 1'b1;
      loss_run_epoch = want.epoch;
    end
    if (in_range(want.seq)) begin
      skipped_error++;
    end else if (loss_run && (loss_run_epoch == want.epoch)) begin
      skipped_lost++;
    end else if (loss_run) begin
      check(1'b0, $sformatf(
            "%s: sequence %0d of epoch %0d left out inside a run of epoch %0d",
            name,
            want.seq,
            want.epoch,
            loss_run_epoch
            ));
    end else begin
      check(1'b0, $sformatf(
            "%s: sequence %0d left out without a loss or error report", name, want.seq));
    end
  endfunction

  // Match each delivered message against the expectation
  function automatic void finish_message();
    spill_msg want;
    bit ok;
    delivered_seq[key_of(out_desc.epoch, out_desc.seq)] = 1'b1;
    while ((expected.size() != 0) && (expected[0].seq != out_desc.seq)) begin
      skip_message(expected.pop_front(), "output");
    end
    loss_run = 1'b0;
    if (expected.size() == 0) begin
      check(1'b0, $sformatf("sequence %0d delivered but not expected", out_desc.seq));
      return;
    end
    want = expected.pop_front();
    delivered++;
    ok = (out_desc.ingress_time == want.ingress_time) && (out_desc.source == want.source) &&
        (out_desc.len == want.len) && (out_desc.epoch == want.epoch) &&
        (out_desc.flags.aborted == want.aborted) && (out_desc.flags.replayed == want.replayed) &&
        !out_desc.flags.speculative && out_desc.flags.stored;
    check(ok, $sformatf(
          "sequence %0d descriptor: time %0d/%0d source %0d/%0d len %0d/%0d epoch %0d/%0d flags %b aborted %b replayed %b",
          want.seq,
          out_desc.ingress_time,
          want.ingress_time,
          out_desc.source,
          want.source,
          out_desc.len,
          want.len,
          out_desc.epoch,
          want.epoch,
          out_desc.flags,
          want.aborted,
          want.replayed
          ));
    ok = 1'b1;
    for (int i = 0; i < int'(want.len); i++) begin
      if (out_bytes[i] != want.data[i]) ok = 1'b0;
    end
    check(ok, $sformatf("sequence %0d payload differs", want.seq));
    check(!lost_seq.exists(key_of(want.epoch, want.seq)) && !in_range(want.seq), $sformatf(
          "sequence %0d delivered after being reported lost", want.seq));
  endfunction

  // Watch the output and the reports
  always @(posedge clk) begin
    if (!rst_n) begin
      out_open = 1'b0;
      if (in_reset_check) begin
        check(
            !wr_ready && !rd_valid && !awvalid && !wvalid && !arvalid && !bready && !rready &&
              !loss_valid && !error_valid,
            "a ready or valid output is high in reset");
      end
    end else begin
      if (loss_valid) begin
        lost_seq[key_of(loss_epoch, loss_seq)] = 1'b1;
        report_seqs.push_back(loss_seq);
        report_epochs.push_back(loss_epoch);
        loss_reports++;
      end
      resp_errors += $countones(resp_error);
      discarded_total += int'(discarded);
      if (error_valid) begin
        check(error_first <= error_last, "error range runs backwards");
        range_first.push_back(error_first);
        range_last.push_back(error_last);
        error_reports++;
      end
      if (measure && (delivered >= DrainFrom) && (delivered < DrainTo)) begin
        measure_cycles++;
        if (rd_valid && rd_ready) measure_beats++;
      end
      if (rd_valid && rd_ready) begin
        if (!out_open) begin
          check(rd_beat.first, "message starts without its first flag");
          out_open = 1'b1;
          out_desc = rd_beat.desc;
          out_bytes.delete();
          out_beats = 0;
        end else begin
          check(!rd_beat.first, "first flag inside a message");
        end
        for (int i = 0; i < MSG_KEEP_WIDTH; i++) out_bytes.push_back(rd_beat.data[8*i+:8]);
        out_beats++;
        if (rd_beat.last) begin
          check(
              out_beats == beats_of(out_desc.len), $sformatf(
              "sequence %0d came in %0d beats for %0d bytes", out_desc.seq, out_beats, out_desc.len
              ));
          out_open = 1'b0;
          finish_message();
        end else if (out_beats >= beats_of(out_desc.len)) begin
          check(1'b0, $sformatf("sequence %0d runs past its length", out_desc.seq));
          out_open = 1'b0;
        end
      end
    end
  end

  // Drive one beat from the falling edge until the store takes it; valid stays up after
  task automatic drive(msg_beat_t beat, spill_msg msg);
    @(negedge clk);
    wr_valid = 1'b1;
    wr_beat  = beat;
    wr_msg   = msg;
    @(posedge clk);
    while (!(wr_ready && rst_n)) @(posedge clk);
  endtask

  task automatic release_input();
    @(negedge clk);
    wr_valid = 1'b0;
  endtask

  task automatic reset_store();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset the store with a first beat waiting at its input, then let that beat in
  task automatic reset_with_beat(msg_beat_t beat, spill_msg msg);
    @(negedge clk);
    wr_valid = 1'b1;
    wr_beat = beat;
    wr_msg = msg;
    in_reset_check = 1'b1;
    rst_n = 1'b0;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    in_reset_check = 1'b0;
    lost_seq.delete();
    range_first.delete();
    range_last.delete();
    loss_run = 1'b0;
    event_request = event_served;
    @(posedge clk);
    while (!wr_ready) @(posedge clk);
  endtask

  // Pick a message length; frames of small records hit the frame buffer hardest
  function automatic int unsigned pick_len(int unsigned room);
    int unsigned len;
    int unsigned roll;
    roll = below(100);
    if (roll < 40) len = 64;
    else if (roll < 55) len = 1 + below(32);
    else if (roll < 70) len = 33 + below(170);
    else if (roll < 78) len = 200 + below(1200);
    else if (roll < 84) len = 0;
    else len = 8 + below(9);
    return (len + 2 > room) ? ((room > 2) ? room - 2 : 0) : len;
  endfunction

  // Send one datagram's worth of messages as a frame
  task automatic send_frame(phase_t phase, bit tiny, bit do_reset);
    int unsigned room;
    int unsigned budget;
    bit          spec;
    bit          commit;
    source_e     source;
    frame_id_t   id;
    seq_t        first_seq;
    int unsigned sent;
    int unsigned step;
    int unsigned back;
    bit          scattered;
    spec = chance(phase.spec_percent);
    commit = !chance(phase.retract_percent);
    source = chance(50) ? SRC_LINE_A : SRC_LINE_B;
    id = frame_ids[source];
    frame_ids[source] = frame_ids[source] + 1'b1;

    // Frame time, with an occasional jump past the offset range or a step back
    step = chance(2) ? 70_000 + below(200_000) : 50 + below(3000);
    back = 1 + below(1000);
    if (chance(1) && (next_time > 2000)) next_time = next_time - time_t'(back);
    else next_time = next_time + time_t'(step);
    step = 1 + below(50);
    if (chance(3)) next_seq = next_seq + seq_t'(step);
    if (chance(1)) epoch = epoch + 1'b1;
    first_seq = next_seq;

    scattered = spec && chance(3);
    room = FramePayload;
    budget = tiny ? 726 : (scattered ? 40 : 1 + below(40));
    sent = 0;
    while ((room >= 2) && (sent < budget)) begin
      spill_msg msg;
      int unsigned beats;
      int unsigned send_beats;
      msg = new();
      msg.len = msg_len_t'((tiny || scattered) ? 0 : pick_len(room));
      room = room - int'(msg.len) - 2;
      msg.seq = next_seq;
      next_seq = next_seq + (scattered ? seq_t'(2) : seq_t'(1));
      msg.ingress_time = next_time;
      msg.source = source;
      msg.frame = id;
      msg.epoch = epoch;
      msg.speculative = spec;
      msg.aborted = chance(2);
      msg.replayed = chance(2);
      msg.truncated = spec && !commit && (msg.len > 16) && chance(30);
      for (int i = 0; i < int'(msg.len); i++) msg.data.push_back(byte'(rnd()));
      beats = beats_of(msg.len);
      send_beats = msg.truncated ? 1 + below(beats - 1) : beats;
      for (int b = 0; b < int'(send_beats); b++) begin
        msg_beat_t beat;
        beat = '0;
        beat.first = b == 0;
        beat.last = b == int'(send_beats) - 1;
        for (int i = 0; i < MSG_KEEP_WIDTH; i++) begin
          beat.data[8*i+:8] = (16 * b + i < int'(msg.len)) ? msg.data[16*b+i] : byte'(rnd());
        end
        beat.desc.seq = msg.seq;
        beat.desc.ingress_time = msg.ingress_time;
        beat.desc.source = msg.source;
        beat.desc.len = msg.len;
        beat.desc.frame = msg.frame;
        beat.desc.epoch = msg.epoch;
        beat.desc.cls = chance(80) ? CLS_NEW : CLS_FILL;
        beat.desc.flags.speculative = msg.speculative;
        beat.desc.flags.aborted = msg.aborted;
        beat.desc.flags.replayed = msg.replayed;
        if (b != 0) beat.desc = msg_desc_t'(rnd());
        if (chance(phase.gap_percent)) begin
          release_input();
          repeat (below(4)) @(posedge clk);
        end
        if (do_reset && (sent == 0) && (b == 0)) reset_with_beat(beat, msg);
        else drive(beat, msg);
      end
      sent++;
    end
    release_input();

    // Resolve a speculative frame a few cycles after its last beat
    if (spec) begin
      event_next = '{source: source, frame: id, commit: commit};
      event_wait = below(6);
      event_request = event_request + 1;
      @(posedge clk);
      if (!commit && chance(60)) next_seq = first_seq;
    end
  endtask

  // Let everything out and account for what never came
  task automatic drain(string name);
    int unsigned start;
    int unsigned quiet;
    while (event_request != event_served) @(posedge clk);
    publish_mode = 2;
    read_percent = 100;
    start = cycle;
    quiet = 0;
    while ((quiet < QuietCycles) && (cycle - start < DrainTimeout)) begin
      @(posedge clk);
      quiet = ((count == 0) && !rd_valid) ? quiet + 1 : 0;
    end
    check(quiet >= QuietCycles, $sformatf(
          "%s: store did not empty, %0d messages still counted", name, count));
    check(count == 0, $sformatf("%s: stored count %0d after the drain", name, count));
    while (expected.size() != 0) skip_message(expected.pop_front(), name);
    loss_run = 1'b0;
    check(pending.size() == 0, $sformatf("%s: a frame was never resolved", name));
    check(u_dram.errors == 0, $sformatf(
          "%s: the DRAM model found %0d protocol errors", name, u_dram.errors));
    $display(
        "gfh_spill: %s: %0d messages in, %0d delivered, %0d lost (%0d reports), %0d in error ranges (%0d reports)",
        name, sent_messages, delivered, skipped_lost, loss_reports, skipped_error, error_reports);
  endtask

  task automatic set_rings(phase_t phase);
    cfg.data_ring_base  = phase.data_base;
    cfg.data_ring_size  = phase.data_size;
    cfg.index_ring_base = phase.index_base;
    cfg.index_ring_size = phase.index_size;
  endtask

  task automatic clear_counts();
    sent_messages = 0;
    delivered     = 0;
    skipped_lost  = 0;
    skipped_error = 0;
    loss_reports  = 0;
    error_reports = 0;
    resp_errors   = 0;
    resp_errors_base = u_dram.read_errors_sent + u_dram.write_errors_sent;
    discarded_total = 0;
    lost_seq.delete();
    report_seqs.delete();
    report_epochs.delete();
    delivered_seq.delete();
    range_first.delete();
    range_last.delete();
  endtask

  // One random phase
  task automatic run_phase(phase_t phase, bit restart);
    int unsigned reset_at;
    int          window_end;
    $display("gfh_spill: phase %s", phase.name);
    clear_counts();
    set_rings(phase);
    if (restart) reset_store();
    u_dram.set_backpressure(phase.dram_ready, 100, phase.dram_stall, 20);
    read_percent = phase.hold_reader ? 0 : phase.read_percent;
    publish_mode = phase.publish_mode;
    reset_at = phase.mid_reset ? phase.frames / 2 : phase.frames + 1;
    window_end = 0;
    for (int f = 0; f < int'(phase.frames); f++) begin
      if ((phase.error_period != 0) && (below(phase.error_period) == 0)) begin
        unique case (below(
            5
        ))
          0, 4: u_dram.fail_next_reads(1 + below(3));
          1: u_dram.fail_next_writes(1);
          2: begin
            u_dram.fail_write_range(phase.index_base, phase.index_base + phase.index_size - 1);
            window_end = f + 1;
          end
          default: begin
            u_dram.fail_read_range(phase.index_base, phase.index_base + phase.index_size - 1);
            window_end = f + 1;
          end
        endcase
      end
      if (f == window_end) begin
        u_dram.fail_write_range('1, '0);
        u_dram.fail_read_range('1, '0);
      end
      if (phase.hold_reader && (f == int'(phase.frames) * 3 / 4)) read_percent = phase.read_percent;
      if (f == int'(reset_at)) begin
        clear_counts();
      end
      send_frame(phase, chance(1), f == int'(reset_at));
      if ((f % 500) == 499) begin
        $display("gfh_spill: %s: %0d frames sent, %0d delivered", phase.name, f + 1, delivered);
      end
    end
    drain(phase.name);

    // Every error response is reported, and only messages of error ranges are discarded
    check(resp_errors == u_dram.read_errors_sent + u_dram.write_errors_sent - resp_errors_base,
          $sformatf("%s: %0d error responses reported, the DRAM gave %0d", phase.name, resp_errors,
                    u_dram.read_errors_sent + u_dram.write_errors_sent - resp_errors_base));
    check(discarded_total <= skipped_error, $sformatf(
          "%s: %0d messages discarded, %0d left out in error ranges", phase.name,
          discarded_total, skipped_error));
    $display("gfh_spill: %s: %0d error responses, %0d messages discarded", phase.name,
             resp_errors, discarded_total);
  endtask

  // Leave: a discard drops what is stored, completes only the message the output is taking, and
  // leaves the DRAM quiet and the store empty and usable
  task automatic run_discard();
    phase_t      phase;
    seq_t        taking;
    bit          was_open;
    spill_msg    keep;
    int unsigned start;
    int unsigned losses;
    int unsigned errors;
    $display("gfh_spill: phase discard");
    clear_counts();
    phase.name = "discard";
    phase.frames = 400;
    phase.data_base = 40'h0_0800_0000;
    phase.data_size = 40'h8000;
    phase.index_base = 40'h0_0900_0000;
    phase.index_size = 40'h800;
    phase.read_percent = 30;
    phase.publish_mode = 1;
    phase.dram_ready = 80;
    phase.dram_stall = 0;
    phase.spec_percent = 50;
    phase.retract_percent = 10;
    phase.gap_percent = 20;
    set_rings(phase);
    reset_store();
    u_dram.set_backpressure(80, 100, 0, 0);
    for (int round = 0; round < 3; round++) begin
      read_percent = (round == 1) ? 0 : 30;
      publish_mode = 1;
      for (int f = 0; f < int'(phase.frames); f++) send_frame(phase, 1'b0, 1'b0);
      while (event_request != event_served) @(posedge clk);
      check(count != 0, $sformatf("discard %0d: nothing was stored before the discard", round));

      // Discard while the output may be inside a message or offering one; only that message may
      // still come. The reader is held for the cycle that takes the discard.
      read_percent = 0;
      @(negedge clk);
      @(negedge clk);
      discard  = 1'b1;
      was_open = out_open || rd_valid;
      taking   = out_open ? out_desc.seq : rd_beat.desc.seq;
      keep     = null;
      foreach (expected[i]) if (was_open && (expected[i].seq == taking)) keep = expected[i];
      expected.delete();
      if (keep != null) expected.push_back(keep);
      losses = loss_reports;
      errors = error_reports;
      read_percent = 100;
      @(negedge clk);
      discard = 1'b0;
      start   = cycle;
      while (discarding && (cycle - start < DiscardTimeout)) @(posedge clk);
      check(!discarding, $sformatf("discard %0d: the store never reported empty", round));
      repeat (20) @(posedge clk);
      check(count == 0, $sformatf("discard %0d: %0d messages still counted", round, count));
      check(!out_open && (expected.size() == 0), $sformatf(
            "discard %0d: the message in progress was not completed", round));
      check((u_dram.read_q.size() == 0) && (u_dram.writes_outstanding == 0), $sformatf(
            "discard %0d: DRAM transactions outstanding after the discard", round));
      check((loss_reports == losses) && (error_reports == errors), $sformatf(
            "discard %0d: a loss or error was reported for dropped messages", round));
      $display("gfh_spill: discard %0d: empty after %0d cycles, %0d delivered before it", round,
               cycle - start, delivered);
    end

    // The store works after the last discard
    read_percent = 30;
    for (int f = 0; f < 200; f++) send_frame(phase, 1'b0, 1'b0);
    drain("discard");
  endtask

  // Send one 64-byte message, as part of the frame given or on its own
  task automatic send_message(seq_t seq, epoch_t msg_epoch, bit spec, frame_id_t id,
                              ref spill_msg sent[$]);
    spill_msg  msg;
    msg_beat_t beat;
    msg = new();
    msg.len = msg_len_t'(DrainBytes);
    msg.seq = seq;
    msg.ingress_time = next_time;
    msg.source = SRC_LINE_A;
    msg.frame = id;
    msg.epoch = msg_epoch;
    msg.speculative = spec;
    for (int i = 0; i < int'(DrainBytes); i++) msg.data.push_back(byte'(rnd()));
    for (int b = 0; b < int'(DrainBytes) / MSG_KEEP_WIDTH; b++) begin
      beat = '0;
      beat.first = b == 0;
      beat.last = b == int'(DrainBytes) / MSG_KEEP_WIDTH - 1;
      for (int i = 0; i < MSG_KEEP_WIDTH; i++) beat.data[8*i+:8] = msg.data[16*b+i];
      beat.desc.seq = msg.seq;
      beat.desc.ingress_time = msg.ingress_time;
      beat.desc.source = msg.source;
      beat.desc.len = msg.len;
      beat.desc.frame = msg.frame;
      beat.desc.epoch = msg.epoch;
      beat.desc.flags.speculative = spec;
      drive(beat, msg);
    end
    sent.push_back(msg);
  endtask

  // Session change on a full ring: drops of one epoch, then of the next two with the ring still
  // full, the middle one inside a speculative frame. Each run of drops ends at a stored message
  // and at a change of epoch, and must be reported once with its epoch and first sequence.
  task automatic run_epochs();
    phase_t      phase;
    spill_msg    sent       [$];
    seq_t        want_seqs  [$];
    epoch_t      want_epochs[$];
    bit          in_run;
    epoch_t      run_epoch;
    int unsigned part_first [3];
    frame_id_t   id;
    int unsigned waits;
    $display("gfh_spill: phase epochs");
    clear_counts();
    phase.data_base  = 40'h0_0a00_0000;
    phase.data_size  = 40'h4000;
    phase.index_base = 40'h0_0b00_0000;
    phase.index_size = 40'h800;
    set_rings(phase);
    reset_store();
    u_dram.set_backpressure(100, 100, 0, 0);
    read_percent = 0;
    publish_mode = 2;

    // Fill the ring with the reader stopped, and let it settle
    for (int m = 0; m < 400; m++) begin
      if ((m % 20) == 0) next_time = next_time + 800;
      send_message(next_seq, epoch, 1'b0, '0, sent);
      next_seq = next_seq + 1'b1;
    end
    release_input();
    repeat (3000) @(posedge clk);

    // Drops of this epoch, then a speculative frame of the next, then messages of the one after
    part_first[0] = sent.size();
    for (int m = 0; m < 24; m++) begin
      send_message(next_seq, epoch, 1'b0, '0, sent);
      next_seq = next_seq + 1'b1;
    end
    epoch = epoch + 1'b1;
    next_seq = seq_t'(1);
    id = frame_ids[SRC_LINE_A];
    frame_ids[SRC_LINE_A] = frame_ids[SRC_LINE_A] + 1'b1;
    part_first[1] = sent.size();
    for (int m = 0; m < 16; m++) begin
      send_message(next_seq, epoch, 1'b1, id, sent);
      next_seq = next_seq + 1'b1;
    end
    release_input();

    // Commit the frame while the next epoch's first message waits at the input for it, so that
    // the frame's held report and the new run meet in one cycle
    waits = cover_report_wait;
    event_next = '{source: SRC_LINE_A, frame: id, commit: 1'b1};
    event_wait = 4;
    event_request = event_request + 1;
    epoch = epoch + 1'b1;
    next_seq = seq_t'(1);
    part_first[2] = sent.size();
    for (int m = 0; m < 24; m++) begin
      send_message(next_seq, epoch, 1'b0, '0, sent);
      next_seq = next_seq + 1'b1;
    end
    release_input();
    repeat (200) @(posedge clk);
    drain("epochs");

    // Each part must start while the ring is still full
    foreach (part_first[p]) begin
      check(!delivered_seq.exists(key_of(sent[part_first[p]].epoch, sent[part_first[p]].seq)),
            $sformatf(
            "epochs: the ring had room at sequence %0d of epoch %0d",
            sent[part_first[p]].seq,
            sent[part_first[p]].epoch
            ));
    end

    check(cover_report_wait != waits,
          "epochs: the commit and the next epoch's first drop never met");

    // Runs from what came out: a run ends at a delivered message and at a change of epoch
    in_run = 1'b0;
    run_epoch = '0;
    foreach (sent[i]) begin
      if (delivered_seq.exists(key_of(sent[i].epoch, sent[i].seq))) begin
        in_run = 1'b0;
      end else if (!in_run || (run_epoch != sent[i].epoch)) begin
        in_run = 1'b1;
        run_epoch = sent[i].epoch;
        want_seqs.push_back(sent[i].seq);
        want_epochs.push_back(sent[i].epoch);
      end
    end
    check(report_seqs.size() == want_seqs.size(), $sformatf(
          "epochs: %0d loss reports for %0d runs", report_seqs.size(), want_seqs.size()));
    foreach (want_seqs[r]) begin
      if (r < report_seqs.size()) begin
        check((report_seqs[r] == want_seqs[r]) && (report_epochs[r] == want_epochs[r]), $sformatf(
              "epochs: run %0d reported at sequence %0d of epoch %0d, expected %0d of epoch %0d",
              r,
              report_seqs[r],
              report_epochs[r],
              want_seqs[r],
              want_epochs[r]
              ));
      end
    end
    foreach (report_seqs[r]) begin
      $display("gfh_spill: epochs: run reported at sequence %0d of epoch %0d", report_seqs[r],
               report_epochs[r]);
    end
    $display("gfh_spill: epochs: %0d runs reported, %0d expected", report_seqs.size(),
             want_seqs.size());
  endtask

  // Drain figure: a backlog of 64-byte messages read back with the output always ready
  task automatic run_drain();
    real percent;
    phase_t phase;
    $display("gfh_spill: phase drain");
    clear_counts();
    phase.name = "drain";
    phase.data_base = 40'h10_0000_0000;
    phase.data_size = 40'h10_0000;
    phase.index_base = 40'h20_0000_0000;
    phase.index_size = 40'h1_0000;
    set_rings(phase);
    reset_store();
    u_dram.set_backpressure(100, 100, 0, 0);
    read_percent = 0;
    publish_mode = 0;
    for (int m = 0; m < int'(DrainMessages); m++) begin
      spill_msg  msg;
      msg_beat_t beat;
      msg = new();
      msg.len = msg_len_t'(DrainBytes);
      msg.seq = next_seq;
      next_seq = next_seq + 1'b1;
      if ((m % DrainFrame) == 0) next_time = next_time + 800;
      msg.ingress_time = next_time;
      msg.source = SRC_LINE_A;
      msg.epoch = epoch;
      for (int i = 0; i < int'(DrainBytes); i++) msg.data.push_back(byte'(rnd()));
      for (int b = 0; b < int'(DrainBytes) / MSG_KEEP_WIDTH; b++) begin
        beat = '0;
        beat.first = b == 0;
        beat.last = b == int'(DrainBytes) / MSG_KEEP_WIDTH - 1;
        for (int i = 0; i < MSG_KEEP_WIDTH; i++) beat.data[8*i+:8] = msg.data[16*b+i];
        beat.desc.seq = msg.seq;
        beat.desc.ingress_time = msg.ingress_time;
        beat.desc.source = msg.source;
        beat.desc.len = msg.len;
        beat.desc.epoch = msg.epoch;
        drive(beat, msg);
      end
    end
    release_input();

    // Let the writer publish, then read with the output always ready
    repeat (3000) @(posedge clk);
    measure = 1'b1;
    read_percent = 100;
    while (delivered < DrainTo) @(posedge clk);
    measure = 1'b0;
    percent = 100.0 * real'(measure_beats) / real'(measure_cycles);
    $display("gfh_spill: drain: %0d of %0d output beats carry data (%0.1f%%), target %0.1f%%",
             measure_beats, measure_cycles, percent, DrainTarget);
    check(percent >= DrainTarget, $sformatf(
          "drain rate %0.1f%% is below %0.1f%%", percent, DrainTarget));
    drain("drain");
  endtask

  // Check that a stored count taken while the output is stopped is what later comes out
  task automatic run_count();
    int unsigned held;
    int unsigned earlier;
    phase_t phase;
    $display("gfh_spill: phase count");
    clear_counts();
    phase.name = "count";
    phase.frames = 300;
    phase.data_base = 40'h3_0000_0010;
    phase.data_size = 40'h10_0000;
    phase.index_base = 40'h3_8000_0000;
    phase.index_size = 40'h2000;
    phase.read_percent = 0;
    phase.publish_mode = 0;
    phase.dram_ready = 70;
    phase.dram_stall = 0;
    phase.spec_percent = 60;
    phase.retract_percent = 20;
    phase.gap_percent = 30;
    set_rings(phase);
    reset_store();
    u_dram.set_backpressure(70, 100, 0, 0);
    read_percent = 0;
    publish_mode = 0;
    for (int f = 0; f < int'(phase.frames); f++) send_frame(phase, 1'b0, 1'b0);
    while (event_request != event_served) @(posedge clk);
    repeat (200) @(posedge clk);
    held = count;
    earlier = delivered;
    drain("count");
    check(delivered - earlier == held, $sformatf(
          "stored count %0d but %0d came out", held, delivered - earlier));
  endtask

  initial begin
    phase_t phases[5];
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h2545_f491_4f6c_dd1d ^ longint'(seed);
    cycle = 0;
    passed = 0;
    failed = 0;
    cfg = '0;
    rst_n = 1'b0;
    wr_valid = 1'b0;
    wr_beat = '0;
    frame_valid = 1'b0;
    frame_event = '0;
    publish = 1'b0;
    discard = 1'b0;
    rd_ready = 1'b0;
    read_percent = 0;
    publish_mode = 0;
    in_reset_check = 1'b0;
    event_request = 0;
    event_served = 0;
    event_wait = 0;
    event_delay = 0;
    event_counting = 1'b0;
    measure = 1'b0;
    measure_cycles = 0;
    measure_beats = 0;
    next_seq = seq_t'(1000);
    next_time = time_t'(64'h0000_0100_0000_0000);
    epoch = '0;
    frame_ids = '{default: '0};
    loss_run = 1'b0;
    out_open = 1'b0;
    cover_rollback = 0;
    cover_held = 0;
    cover_same_cycle = 0;
    cover_filler = 0;
    cover_stall = 0;
    cover_stuck = 0;
    cover_rewrite = 0;
    cover_discard = 0;
    cover_resync = 0;
    cover_read_error = 0;
    cover_time_break = 0;
    cover_full_block = 0;
    cover_restart = 0;
    cover_report_wait = 0;

    // Phases: name, frames, rings, reader, publish, DRAM, speculation, gaps, errors
    phases[0] = '{
        "mixed",
        1500,
        40'h1_0000_0000,
        40'h1_0000,
        40'h1_8000_0000,
        40'h1000,
        70,
        1,
        80,
        0,
        60,
        10,
        30,
        0,
        1'b0,
        1'b0
    };
    phases[1] = '{
        "wrap",
        2500,
        40'h0_0000_1230,
        40'h4000,
        40'h0_0010_0060,
        40'h400,
        80,
        1,
        70,
        2,
        50,
        10,
        20,
        0,
        1'b0,
        1'b0
    };
    phases[2] = '{
        "full",
        1500,
        40'h0_0200_0000,
        40'h4000,
        40'h0_0300_0000,
        40'h800,
        60,
        0,
        90,
        0,
        50,
        10,
        10,
        0,
        1'b1,
        1'b0
    };
    phases[3] = '{
        "errors",
        1500,
        40'h0_0400_0100,
        40'h8000,
        40'h0_0500_0000,
        40'h800,
        80,
        1,
        80,
        1,
        50,
        10,
        20,
        40,
        1'b0,
        1'b0
    };
    phases[4] = '{
        "reset",
        800,
        40'h0_0600_0000,
        40'h8000,
        40'h0_0700_0000,
        40'h800,
        80,
        1,
        80,
        0,
        50,
        10,
        20,
        0,
        1'b0,
        1'b1
    };

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // The ring registers change while the store is empty, without a reset
    run_phase(phases[0], 1'b0);
    run_phase(phases[1], 1'b0);
    run_phase(phases[2], 1'b1);
    check(loss_reports != 0, "full: the ring never filled");
    run_phase(phases[3], 1'b1);
    check(error_reports != 0, "errors: no DRAM error was reported");
    run_phase(phases[4], 1'b1);
    run_count();
    run_epochs();
    run_discard();
    run_drain();

    $display(
        "gfh_spill: coverage: %0d rollbacks, %0d held first beats, %0d resolutions beside a beat, %0d filler cycles, %0d stalls for room, %0d drops with only the open frame stored",
        cover_rollback, cover_held, cover_same_cycle, cover_filler, cover_stall, cover_stuck);
    $display(
        "gfh_spill: coverage: %0d index rewrites, %0d discarded blocks, %0d resyncs, %0d read errors, %0d time breaks, %0d full blocks, %0d ring restarts, %0d runs waiting for a held report",
        cover_rewrite, cover_discard, cover_resync, cover_read_error, cover_time_break,
        cover_full_block, cover_restart, cover_report_wait);
    check(cover_rollback != 0, "no retracted frame was rolled back");
    check(cover_held != 0, "no message waited for the open frame to resolve");
    check(cover_same_cycle != 0, "no resolution arrived beside a beat");
    check(cover_filler != 0, "no message ended short of its length");
    check(cover_stall != 0, "the writer never waited for room");
    check(cover_stuck != 0, "the open frame never filled the writer alone");
    check(cover_rewrite != 0, "no index entry was written again");
    check(cover_discard != 0, "no block was discarded after a write error");
    check(cover_resync != 0, "no unreadable index entry was skipped");
    check(cover_read_error != 0, "no data read error cut a block short");
    check(cover_time_break != 0, "no block closed on the time offset");
    check(cover_full_block != 0, "no block reached its message limit");
    check(cover_restart >= 2, "the ring registers were never taken up again without a reset");
    check(cover_report_wait != 0, "no run of a new epoch waited for a held report");
    $display("gfh_spill: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "gfh_spill: %0d checks failed", failed);
    $finish;
  end

endmodule
