// Sequence tracker testbench

`timescale 1ns / 1ps

module tb_gfh_seq;
  import gfh_pkg::*;

  `include "unit/gfh_seq/gfh_seq_model.svh"

  typedef longint unsigned u64;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned SettleCycles = 80;
  // Cycles from taking a relist to its merge into the entry it touches
  localparam int unsigned RelistMergeCycles = 4;
  // A flipped high sequence bit, bit 40 at full size
  localparam longint unsigned Corrupt = longint'(1) << (SEQ_WIDTH > 40 ? 40 : SEQ_WIDTH - 2);

  // ---------------------------------------------------------------------------------------------
  // Clock, reset and the unit

  logic clk = 1'b0;
  logic rst_n;
  always #0.833 clk = !clk;

  logic        [            2:0] query_valid;
  seq_query_t  [            2:0] query;
  seq_result_t [            2:0] result;
  logic                          init_valid;
  seq_t                          init_next;
  seq_t                          init_head;
  seq_t                          next;
  logic                          next_skip;
  seq_t                          head;
  logic                          gaps_empty;
  seq_gap_t    [GAP_ENTRIES-1:0] gaps;
  seq_events_t                   events;
  logic relist_valid;
  logic relist_ready;
  seq_range_t relist;
  longint reset_cycle;
  stamp_t                        gap_wait;
  logic                          [1:0] line_up;
  logic                          relist_immediate;
  logic                          offer_valid;
  logic                          offer_ready;
  seq_range_t                    offer;
  logic                          ask_valid;
  logic                          ask_ready;
  seq_range_t                    ask;
  logic                          answer_valid;
  logic                          answer_ready;
  logic                          answer_part;
  seq_range_t                    answer;
  logic                          answer_end;
  logic                          lost_valid;
  logic                          lost_ready;
  seq_range_t                    lost;
  logic                          loss_valid;
  logic                          loss_ready;
  loss_range_t                   loss;

  gfh_seq dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .query_valid_i(query_valid),
      .query_i      (query),
      .result_o     (result),
      .init_valid_i (init_valid),
      .init_next_i  (init_next),
      .init_head_i  (init_head),
      .next_i       (next),
      .next_skip_i  (next_skip),
      .head_o       (head),
      .gaps_empty_o (gaps_empty),
      .relist_valid_i(relist_valid),
      .relist_ready_o(relist_ready),
      .relist_i (relist),
      .relist_immediate_i(relist_immediate),
      .mark_valid_i  (mark_valid),
      .mark_index_i  (mark_index),
      .mark_taken_o  (mark_taken),
      .mark_range_o  (mark_range),
      .edit_o        (table_edit),
      .moved_down_o  (moved_down),
      .moved_up_o    (moved_up),
      .renewed_o     (renewed),
      .joined_o      (joined),
      .past_o        (past),
      .near_o        (near),
      .stamp_o       (stamp),
      .ask_valid_i   (ask_valid),
      .ask_ready_o   (ask_ready),
      .ask_i         (ask),
      .answer_valid_o(answer_valid),
      .answer_ready_i(answer_ready),
      .answer_part_o (answer_part),
      .answer_o      (answer),
      .answer_end_o  (answer_end),
      .gaps_o (gaps),
      .events_o     (events)
  );

  // Offers and lost ranges sit beside the unit as they do in the arbiter
  logic                   mark_valid;
  gap_index_t             mark_index;
  logic                   mark_taken;
  seq_range_t             mark_range;
  logic                   table_edit;
  logic [GAP_ENTRIES-1:0] moved_down;
  logic [GAP_ENTRIES-1:0] moved_up;
  logic [GAP_ENTRIES-1:0] renewed;
  logic [GAP_ENTRIES-1:0] joined;
  logic [GAP_ENTRIES-1:0] past;
  logic [GAP_ENTRIES-1:0] near;
  stamp_t                 stamp;

  gfh_seq_offer offers_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .gaps_i       (gaps),
      .past_i       (past),
      .near_i       (near),
      .edit_i       (table_edit),
      .moved_down_i (moved_down),
      .moved_up_i   (moved_up),
      .renewed_i    (renewed),
      .joined_i     (joined),
      .init_i       (init_valid),
      .stamp_i      (stamp),
      .gap_wait_i   (gap_wait),
      .hurry_i      (line_up != 2'b11),
      .mark_valid_o (mark_valid),
      .mark_index_o (mark_index),
      .mark_taken_i (mark_taken),
      .mark_range_i (mark_range),
      .offer_valid_o(offer_valid),
      .offer_ready_i(offer_ready),
      .offer_o      (offer)
  );

  gfh_seq_lost losses_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .init_i      (init_valid),
      .next_i      (next),
      .lost_valid_i(lost_valid),
      .lost_ready_o(lost_ready),
      .lost_i      (lost),
      .loss_valid_o(loss_valid),
      .loss_ready_i(loss_ready),
      .loss_o      (loss)
  );

  // ---------------------------------------------------------------------------------------------
  // Results

  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Operation streams, one per port, presented the way the arbiter presents them

  typedef enum int {
    OP_MESSAGE,
    OP_HEARTBEAT,
    OP_RESOLVE
  } kind_e;

  typedef struct {
    u64 seq;
    int count;
    bit good;
    bit heartbeat;
    u64 shift;
    int done_delay;
  } frame_s;

  typedef struct {
    kind_e kind;
    int    frame;
    int    index;
    u64    seq;
    u64    last;
    bit    speculative;
    bit    ok;
    int    stamp;
  } op_s;

  // Per-port state: frames, the entries that have arrived and are not yet answered for good,
  // and the operations presented in this and the previous cycle
  frame_s       frames             [3] [$];
  longint       done_cycle         [3] [$];
  bit           claimed            [3] [$];
  bit           resolve_sent       [3] [$];
  op_s          entries            [3] [$];
  int           in_flight          [3];
  int           gen_frame          [3];
  int           gen_index          [3];
  longint       gen_time           [3];
  longint       start_cycle        [3];
  op_s          now_op             [3];
  bit           now_valid          [3];
  bit           now_entry          [3];
  op_s          prev_op            [3];
  bit           prev_valid         [3];
  bit           prev_entry         [3];
  bit           prev_void          [3];
  u64           replay_seqs        [$];
  int           replay_taken;
  int           skips;
  int           retries            [3];
  int           finals             [3];
  longint       cycle = 0;
  longint       last_unsettled = 0;
  longint       since_reset;

  gfh_seq_model model;

  // Let entries arrive, one message per cycle on each line
  function automatic void arrive(int port);
    while (gen_frame[port] < frames[port].size() && cycle >= gen_time[port]) begin
      int     f = gen_frame[port];
      frame_s frame = frames[port][f];
      op_s    op;
      op.frame = f;
      op.index = gen_index[port];
      op.ok = 0;
      op.speculative = 0;
      op.stamp = int'(since_reset);
      if (frame.heartbeat) begin
        op.kind = OP_HEARTBEAT;
        op.seq  = frame.seq ^ frame.shift;
      end else begin
        op.kind = OP_MESSAGE;
        op.seq  = (frame.seq + u64'(gen_index[port])) ^ frame.shift;
      end
      op.last = op.seq;
      entries[port].push_back(op);
      gen_index[port]++;
      gen_time[port] = cycle + 1;
      if (frame.heartbeat || gen_index[port] >= frame.count) begin
        done_cycle[port][f] = cycle + longint'(frame.done_delay);
        gen_frame[port]++;
        gen_index[port] = 0;
        gen_time[port]  = cycle + 3;
      end
    end
  endfunction

  function automatic bit frame_resolved(int port, int f);
    return done_cycle[port][f] >= 0 && cycle >= done_cycle[port][f];
  endfunction

  // A frame of the line with claims that has resolved and not yet been told to the unit
  function automatic int resolve_due(int port);
    foreach (frames[port][f]) begin
      if (claimed[port][f] && !resolve_sent[port][f]) begin
        return frame_resolved(port, f) ? f : -2;
      end
    end
    return -1;
  endfunction

  // Apply the answers of one cycle to the model in the order the unit must use
  task automatic take_answers(output bit rewind[3]);
    // The ports are taken in order, line A first
    int order[$] = '{0, 1, 2};
    bit a_live = prev_valid[0] && !prev_void[0] && !result[0].retry;
    bit b_live = prev_valid[1] && !prev_void[1] && !result[1].retry;
    if (a_live && b_live) begin
      check(result[0].first && !result[1].first, $sformatf("line A first at %0d", cycle));
    end
    rewind = '{default: 0};
    foreach (order[i]) begin
      int     port = order[i];
      op_s    op = prev_op[port];
      class_e expect_class;
      bit     expect_committed;
      if (!prev_valid[port] || prev_void[port]) continue;
      if (result[port].retry) begin
        retries[port]++;
        rewind[port] = prev_entry[port];
        continue;
      end
      expect_committed = 0;
      expect_class = CLS_NONE;
      unique case (op.kind)
        OP_MESSAGE: begin
          expect_class = model.message(port, op.seq, op.last, op.speculative, op.frame, op.stamp,
                                       expect_committed);
          check(result[port].cls == expect_class, $sformatf(
                "port %0d message %0d: class %s, expected %s at %0d",
                port,
                op.seq,
                result[port].cls.name(),
                expect_class.name(),
                cycle
                ));
          // A frame may be skipped only when the model agrees; the unit may be more careful
          if (expect_class == CLS_DUPLICATE) begin
            check(!result[port].committed || expect_committed, $sformatf(
                  "port %0d message %0d: committed without cause", port, op.seq));
            if (expect_committed && result[port].committed) skips++;
          end
        end
        OP_HEARTBEAT: begin
          expect_class = model.heartbeat(port, op.seq, op.speculative, op.frame, op.stamp);
          check(result[port].cls == expect_class, $sformatf(
                "port %0d heartbeat %0d: class %s, expected %s",
                port,
                op.seq,
                result[port].cls.name(),
                expect_class.name()
                ));
        end
        default: begin
          model.resolve(port, op.ok, op.stamp);
          resolve_sent[port][op.frame] = 1;
          last_unsettled = cycle;
        end
      endcase
      if (op.kind != OP_RESOLVE) begin
        if (expect_class == CLS_PENDING) begin
          rewind[port] = 1;
        end else begin
          finals[port]++;
          void'(entries[port].pop_front());
          in_flight[port]--;
          if (port < 2 && op.speculative && expect_class inside {CLS_NEW, CLS_AHEAD, CLS_FILL})
            claimed[port][op.frame] = 1;
          if (port == 2) replay_taken++;
        end
      end
    end
  endtask

  // Present the next operation of each port
  task automatic present(bit rewind[3]);
    for (int port = 0; port < 3; port++) begin
      op_s op;
      int  due;
      // A rewound entry is presented again next, and what was presented behind it is void
      prev_op[port] = now_op[port];
      prev_valid[port] = now_valid[port];
      prev_entry[port] = now_entry[port];
      prev_void[port] = rewind[port];
      if (rewind[port]) in_flight[port] = 0;
      now_valid[port] = 0;
      if (port < 2) begin
        arrive(port);
        due = resolve_due(port);
        // Drop entries of a failed frame that were never answered
        while (in_flight[port] == 0 && entries[port].size() != 0 &&
               !(prev_valid[port] && !prev_void[port]) &&
               frame_resolved(
            port, entries[port][0].frame
        ) && !frames[port][entries[port][0].frame].good) begin
          void'(entries[port].pop_front());
        end
        if (due >= 0) begin
          if (in_flight[port] == 0 && !(prev_valid[port] && !prev_void[port])) begin
            now_op[port] = '{
                kind: OP_RESOLVE,
                frame: due,
                index: 0,
                seq: 0,
                last: 0,
                speculative: 0,
                ok: frames[port][due].good,
                stamp: int'(since_reset)
            };
            now_valid[port] = 1;
            now_entry[port] = 0;
          end
        end else if (in_flight[port] < entries[port].size() && $urandom_range(
                99
            ) < 92 && !(prev_valid[port] && !prev_void[port] && !prev_entry[port])) begin
          op = entries[port][in_flight[port]];
          // A later frame waits while an earlier one has unresolved claims
          // Nor is a new frame presented behind one still in flight
          if ((due == -2 && op.frame != first_claimed(
                  port
              )) || (in_flight[port] != 0 && entries[port][0].frame != op.frame)) begin
          end else if (!(frame_resolved(port, op.frame) && !frames[port][op.frame].good)) begin
            op.speculative = !frame_resolved(port, op.frame);
            op.last = op.seq;
            if (!op.speculative && op.kind == OP_MESSAGE) begin
              op.last = (frames[port][op.frame].seq + u64'(frames[port][op.frame].count - 1)) ^
                  frames[port][op.frame].shift;
            end
            op.stamp = entries[port][in_flight[port]].stamp;
            now_op[port] = op;
            now_valid[port] = 1;
            now_entry[port] = 1;
            in_flight[port]++;
          end
        end
      end else begin
        // Keep the replay entries filled in order
        while (entries[2].size() < 3 && replay_taken + entries[2].size() < replay_seqs.size()) begin
          op = '{
              kind: OP_MESSAGE,
              frame: 0,
              index: 0,
              seq: 0,
              last: 0,
              speculative: 0,
              ok: 0,
              stamp: 0
          };
          op.seq = replay_seqs[replay_taken+entries[2].size()];
          op.last = op.seq;
          entries[2].push_back(op);
        end
        if (in_flight[2] < entries[2].size() && (replay_steady || $urandom_range(99) < 70)) begin
          now_op[2] = entries[2][in_flight[2]];
          now_valid[2] = 1;
          now_entry[2] = 1;
          in_flight[2]++;
        end
      end
    end
  endtask

  function automatic int first_claimed(int port);
    foreach (frames[port][f]) begin
      if (claimed[port][f] && !resolve_sent[port][f]) return f;
    end
    return -1;
  endfunction

  always_comb begin
    for (int port = 0; port < 3; port++) begin
      query_valid[port] = now_valid[port];
      query[port] = '0;
      if (now_valid[port]) begin
        query[port].op = now_op[port].kind == OP_MESSAGE ? SEQ_OP_MESSAGE :
            (now_op[port].kind == OP_HEARTBEAT ? SEQ_OP_HEARTBEAT :
            (now_op[port].ok ? SEQ_OP_COMMIT : SEQ_OP_FAIL));
        query[port].seq = now_op[port].seq;
        query[port].last = now_op[port].last;
        query[port].speculative = now_op[port].speculative;
        query[port].frame = frame_id_t'(now_op[port].frame);
        query[port].stamp = stamp_t'(now_op[port].stamp);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Recovery side: offers, answers to queries and lost ranges

  bit          offers_on;
  bit          replay_steady;
  bit          offer_seen;
  int          offers;
  int          offer_index;
  longint      starved;
  longint      offer_rise     [$];
  seq_range_t  asks           [$];
  bit          ask_strict;
  bit          asking;
  seq_range_t  ask_now;
  gfh_seq_model::range_s ask_before[$];
  gfh_seq_model::range_s answered[$];
  int          answers_checked;
  seq_range_t  losts          [$];
  seq_range_t  losses_seen    [$];

  // Every new offer is a listed entry that is unrequested, resolved and due
  task automatic watch_offers();
    bit due;
    bit offer_stale = 0;
    if (offer_valid && !offer_seen) begin
      offer_seen = 1;
      offers++;
      offer_rise.push_back(since_reset);
      offer_index = -1;
      foreach (model.gaps[i]) begin
        if (model.gaps[i].first == offer.first && model.gaps[i].last == offer.last) offer_index = i;
      end
      // An entry marked while a relist taken a few cycles before is still being merged into it
      // is offered with its old bounds, and the merge then offers the whole entry again
      if (offer_index < 0 && since_reset - relist_taken_at <= RelistMergeCycles) begin
        foreach (before_relist[i]) begin
          if (before_relist[i].first == offer.first && before_relist[i].last == offer.last &&
              model.entry_offerable(before_relist[i], int'(since_reset), gap_wait)) begin
            offer_stale = 1;
          end
        end
      end
      check(offer_stale || (offer_index >= 0 &&
                            model.offerable(offer_index, int'(since_reset), gap_wait)),
            $sformatf("offer [%0d,%0d] at %0d is a due entry: %s", offer.first, offer.last,
                      since_reset, model.show()));
      if (!offer_stale) void'(model.mark(offer.first, offer.last));
    end
    if (offer_valid && offer_ready) offer_seen = 0;
    offer_ready <= offers_on && $urandom_range(99) < 70;

    // Nothing due waits long while offers are taken
    due = 0;
    foreach (model.gaps[i]) begin
      if (!model.gaps[i].requested && !model.gaps[i].speculative &&
          model.gaps[i].first < model.next + u64'(HOLD_WINDOW) &&
          (model.gaps[i].immediate || int'(since_reset) - model.gaps[i].detected > gap_wait + 50)) begin
        due = 1;
      end
    end
    starved = (offers_on && due && !offer_valid) ? starved + 1 : 0;
    if (starved >= 400) begin
      check(0, $sformatf("a due entry waits for its offer at %0d: %s", since_reset, model.show()));
      starved = 0;
    end
  endtask

  // Answers cover what was listed for the whole query, in order and inside the range
  task automatic watch_answers();
    if (ask_valid && ask_ready) begin
      ask_now = ask;
      asking = 1;
      answered.delete();
      model.parts(ask.first, ask.last, ask_before);
    end
    if (answer_valid && answer_ready) begin
      if (answer_part) begin
        check(answer.first <= answer.last && answer.first >= ask_now.first &&
              answer.last <= ask_now.last && (answered.size() == 0 ||
                                                  answered[$].last < answer.first),
              $sformatf("answer [%0d,%0d] in order inside [%0d,%0d]", answer.first, answer.last,
                        ask_now.first, ask_now.last));
        answered.push_back('{first: answer.first, last: answer.last});
      end else begin
        check(answer_end && answered.size() == 0 || answer_end,
              "an empty answer ends the query");
      end
      if (answer_end) begin
        gfh_seq_model::range_s after[$];
        model.parts(ask_now.first, ask_now.last, after);
        if (ask_strict) begin
          bit same = after.size() == answered.size();
          foreach (after[i]) begin
            if (same) same = after[i].first == answered[i].first && after[i].last == answered[i].last;
          end
          check(same, $sformatf("answer to [%0d,%0d] is exactly the listed parts", ask_now.first,
                                ask_now.last));
        end else begin
          // What stayed listed from the query to its end is answered
          foreach (ask_before[i]) begin
            foreach (after[j]) begin
              u64 low = ask_before[i].first > after[j].first ? ask_before[i].first : after[j].first;
              u64 high = ask_before[i].last < after[j].last ? ask_before[i].last : after[j].last;
              if (low <= high) begin
                bit covered = 0;
                foreach (answered[k]) begin
                  if (answered[k].first <= low && high <= answered[k].last) covered = 1;
                end
                check(covered, $sformatf("listed [%0d,%0d] answered", low, high));
              end
            end
          end
        end
        answers_checked++;
        asking = 0;
      end
    end
    answer_ready <= $urandom_range(99) < 80;
    if (!(ask_valid && !ask_ready)) begin
      ask_valid <= !asking && !(ask_valid && ask_ready) && asks.size() != 0;
      if (!asking && !(ask_valid && ask_ready) && asks.size() != 0) begin
        ask <= asks.pop_front();
      end
    end
  endtask

  // A lost range reaches the merge only once next has reached its first sequence
  task automatic watch_losses();
    if (loss_valid && loss_ready) begin
      check(loss.first <= next, $sformatf("loss [%0d,%0d] handed at next %0d", loss.first,
                                          loss.last, next));
      losses_seen.push_back('{first: loss.first, last: loss.last});
    end
    if (lost_valid && lost_ready) void'(losts.pop_front());
    if (!(lost_valid && !lost_ready)) begin
      lost_valid <= losts.size() != 0;
      if (losts.size() != 0) lost <= losts[0];
    end
    loss_ready <= $urandom_range(99) < 60;
  endtask

  // Compare the state with the model once it has settled
  task automatic compare_state();
    bit same = head == model.head;
    int count = 0;
    for (int i = 0; i < GAP_ENTRIES; i++) count += gaps[i].valid;
    same &= count == model.gaps.size();
    for (int i = 0; i < GAP_ENTRIES && same; i++) begin
      if (i < model.gaps.size()) begin
        same &= gaps[i].valid && gaps[i].gap.first == model.gaps[i].first &&
            gaps[i].gap.last == model.gaps[i].last &&
            gaps[i].speculative == model.gaps[i].speculative &&
            gaps[i].gap.detected == stamp_t'(model.gaps[i].detected);
      end else begin
        same &= !gaps[i].valid;
      end
    end
    same &= gaps_empty == (model.gaps.size() == 0);
    if (!same && cycle - last_unsettled > SettleCycles) begin
      string text = $sformatf("unit head %0d gaps", head);
      for (int i = 0; i < GAP_ENTRIES; i++) begin
        if (gaps[i].valid)
          text = {
            text,
            $sformatf(
                " [%0d,%0d %0d %0d]",
                gaps[i].gap.first,
                gaps[i].gap.last,
                gaps[i].speculative,
                gaps[i].gap.detected
            )
          };
      end
      foreach (model.gaps[i])
      text = {text, $sformatf(" <%0d %0d>", model.gaps[i].speculative, model.gaps[i].detected)};
      check(0, $sformatf("state at %0d: %s; model %s", cycle, text, model.show()));
      last_unsettled = cycle;
    end else if (same) begin
      passed++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && running) begin
      bit rewind[3];
      watch_offers();
      watch_answers();
      watch_losses();
      compare_state();
      take_answers(rewind);
      // A relist taken at this edge follows the answers of this cycle
      if (relist_valid && relist_ready) begin
        before_relist  = model.gaps;
        relist_taken_at = since_reset;
        model.insert(relist.first, relist.last, int'(since_reset), 0, 0, relist_immediate);
        void'(relists.pop_front());
        last_unsettled = cycle;
      end
      // Offer a range and hold it until it is taken
      if (!(relist_valid && !relist_ready)) begin
        relist_valid <= relists.size() != 0 && (relist_eager || $urandom_range(99) < 50);
        if (relists.size() != 0) relist <= relists[0];
      end
      present(rewind);
      if (init_valid) begin
        model.init(init_next, init_head);
        last_unsettled = cycle;
      end
      if (next != last_next) begin
        model.advance(next);
        last_next = next;
        last_unsettled = cycle;
      end
    end
    cycle <= cycle + 1;
  end

  bit running;
  bit relist_eager;
  gfh_seq_model::gap_s before_relist[$];
  longint relist_taken_at = -100;
  u64 last_next;
  seq_range_t relists[$];

  // Cycles since reset, as the unit counts them for the stamp of a relisted range
  always @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else since_reset <= since_reset + 1;
  end
  int random_frames = SEQ_WIDTH < 16 ? 24 : 120;
  int random_seeds = 40;
  int first_seed = 1;
  initial begin
    void'($value$plusargs("seeds=%d", random_seeds));
    void'($value$plusargs("first_seed=%d", first_seed));
  end

  // Trace a window of cycles on request
  longint trace_from = -1;
  longint trace_to = -1;
  initial begin
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end
  always @(posedge clk) begin
    if (cycle >= trace_from && cycle <= trace_to) begin
      $display(
          "%0d: q %b/%0d/%0d/%0d %b/%0d/%0d/%0d %b/%0d | r %0d/%s %0d/%s %0d/%s | head %0d busy %0d bar %0d kill %b open %0d | %s",
          cycle, query_valid[0], query[0].op, query[0].seq, query[0].speculative, query_valid[1],
          query[1].op, query[1].seq, query[1].speculative, query_valid[2], query[2].seq,
          result[0].retry, result[0].cls.name(), result[1].retry, result[1].cls.name(),
          result[2].retry, result[2].cls.name(), head, dut.table_busy, dut.barrier_q, dut.kill_q,
          dut.open_valid_q, model.show());
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Scenarios

  int watchdog;

  always @(posedge clk) begin
    watchdog++;
    if (watchdog > WatchdogCycles) begin
      $display("FAIL watchdog expired");
      $display("gfh_seq: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  task automatic reset_all();
    running = 0;
    rst_n = 1'b0;
    init_valid = 1'b0;
    next = 64'd1;
    next_skip = 1'b0;
    last_next = 64'd1;
    for (int port = 0; port < 3; port++) begin
      frames[port].delete();
      done_cycle[port].delete();
      claimed[port].delete();
      resolve_sent[port].delete();
      entries[port].delete();
      in_flight[port] = 0;
      gen_frame[port] = 0;
      gen_index[port] = 0;
      now_valid[port] = 0;
      prev_valid[port] = 0;
      prev_void[port] = 0;
      retries[port] = 0;
      finals[port] = 0;
    end
    replay_seqs.delete();
    replay_taken = 0;
    replay_steady = 0;
    relists.delete();
    relist_valid = 1'b0;
    relist_eager = 0;
    gap_wait = stamp_t'(200);
    line_up = 2'b11;
    relist_immediate = 1'b0;
    offer_ready = 1'b0;
    offers_on = 1'b1;
    offer_seen = 0;
    offers = 0;
    starved = 0;
    offer_rise.delete();
    ask_valid = 1'b0;
    answer_ready = 1'b0;
    asks.delete();
    asking = 0;
    ask_strict = 0;
    answers_checked = 0;
    lost_valid = 1'b0;
    loss_ready = 1'b0;
    losts.delete();
    losses_seen.delete();
    model = new(GAP_ENTRIES);
    watchdog = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    // Start the session at sequence 1
    init_next  <= 64'd1;
    init_head  <= 64'd1;
    init_valid <= 1'b1;
    @(posedge clk);
    init_valid <= 1'b0;
    model.init(1, 1);
    repeat (8) @(posedge clk);
    last_unsettled = cycle;
    start_cycle = '{default: cycle};
    running = 1;
  endtask

  // Add a frame to a line; it resolves done_delay cycles after its last entry arrives
  function automatic void add_frame(int port, u64 seq, int count, bit good = 1, u64 shift = 0,
                                    bit heartbeat = 0, int done_delay = 8);
    frame_s frame = '{
        seq: seq,
        count: count,
        good: good,
        heartbeat: heartbeat,
        shift: shift,
        done_delay: done_delay
    };
    if (frames[port].size() == 0) gen_time[port] = start_cycle[port];
    frames[port].push_back(frame);
    claimed[port].push_back(0);
    resolve_sent[port].push_back(0);
    done_cycle[port].push_back(-1);
  endfunction

  // Nothing left to present, answer or resolve
  function automatic bit ports_busy();
    for (int port = 0; port < 3; port++) begin
      if (now_valid[port] || prev_valid[port] || entries[port].size() != 0) return 1;
    end
    for (int port = 0; port < 2; port++) begin
      if (gen_frame[port] < frames[port].size()) return 1;
      if (resolve_due(port) != -1) return 1;
    end
    return replay_taken < replay_seqs.size();
  endfunction

  task automatic wait_idle(int extra = 100);
    while (ports_busy()) @(posedge clk);
    repeat (extra) @(posedge clk);
  endtask

  // One line delivers consecutive frames at a message per cycle
  task automatic test_new_stream();
    $display("test new stream");
    reset_all();
    start_cycle[0] = cycle;
    for (int f = 0; f < 10; f++) add_frame(0, 64'd1 + u64'(f * 8), 8);
    wait_idle();
    check(model.head == 81 && head == 81, "new stream: head follows");
    check(retries[0] == 0, $sformatf("new stream: no retry on a steady stream (%0d)", retries[0]));
  endtask

  // R2: both lines present the same sequences with 0, 1 or 2 cycles of skew, and the winning
  // copy's frame fails
  task automatic test_same_sequence(int skew);
    $display("test same sequence, skew %0d", skew);
    reset_all();
    start_cycle[0] = cycle;
    start_cycle[1] = cycle + longint'(skew);
    for (int f = 0; f < 6; f++) begin
      add_frame(0, 64'd1 + u64'(f * 6), 6, f != 2);
      add_frame(1, 64'd1 + u64'(f * 6), 6);
    end
    wait_idle();
    check(head == 37 && gaps_empty, $sformatf("skew %0d: the other line refilled", skew));
  endtask

  // Fills at a message per cycle from the late line
  task automatic test_fill_stream();
    $display("test fill stream");
    reset_all();
    start_cycle[0] = cycle;
    start_cycle[1] = cycle + 60;
    add_frame(0, 1, 10);
    add_frame(0, 41, 10);
    add_frame(1, 1, 10);
    add_frame(1, 11, 10);
    add_frame(1, 21, 10);
    add_frame(1, 31, 10);
    add_frame(1, 41, 10);
    wait_idle();
    check(head == 51 && gaps_empty, "fill stream: the gap is filled");
    check(retries[1] <= 2, $sformatf("fill stream: fills need no retry (%0d)", retries[1]));
  endtask

  // Case 1: a flipped sequence bit lists a false gap that the failed frame takes back
  task automatic test_corrupt_seq();
    $display("test corrupt sequence");
    reset_all();
    start_cycle[0] = cycle;
    start_cycle[1] = cycle + 4;
    add_frame(0, 1, 5);
    add_frame(0, 6, 5, 0, Corrupt, 0, 12);
    add_frame(0, 11, 5);
    add_frame(1, 1, 5);
    add_frame(1, 6, 5);
    add_frame(1, 11, 5);
    wait_idle();
    check(head == 16 && gaps_empty, "case 1: no false gap and head is back");
  endtask

  // R8: fills of a late line whose frame fails are listed again
  task automatic test_fill_retract();
    $display("test fill retract");
    reset_all();
    start_cycle[0] = cycle;
    start_cycle[1] = cycle + 40;
    add_frame(0, 1, 5);
    add_frame(0, 11, 5);
    add_frame(1, 1, 5);
    add_frame(1, 6, 5, 0);
    add_frame(1, 11, 5);
    wait_idle();
    check(head == 16 && model.gaps.size() == 1, "R8: the failed fills are listed again");
    replay_seqs = '{6, 7, 8, 9, 10, 3};
    wait_idle();
    check(gaps_empty, "R8: replay refilled them");
  endtask

  // Gap table capacity: merge on full and a refused split
  task automatic test_full_table();
    $display("test full table");
    reset_all();
    start_cycle[0] = cycle;
    for (int f = 0; f < 36; f++) add_frame(0, 64'd1 + u64'(f * 4), 2);
    wait_idle();
    check(model.merged != 0, "full table: an insert merged");
    replay_seqs = '{138, 134};
    wait_idle();
    check(model.refused != 0, "full table: a split was refused");
  endtask

  // Heartbeats list the gap below them, and a failed heartbeat takes it back
  task automatic test_heartbeat();
    $display("test heartbeat");
    reset_all();
    start_cycle[0] = cycle;
    add_frame(0, 1, 4);
    add_frame(0, 9, 0, 1, 0, 1);
    add_frame(0, 20, 0, 0, 0, 1);
    wait_idle();
    check(head == 9 && model.gaps.size() == 1, "heartbeat: gap listed, failed one taken back");
  endtask

  // Ranges listed again from outside merge with their neighbours; a full table joins the nearest
  task automatic test_relist();
    $display("test relist");
    reset_all();
    start_cycle[0] = cycle;
    for (int f = 0; f < 12; f++) add_frame(0, 64'd1 + u64'(f * 10), 4);
    wait_idle();
    relists.push_back('{first: 5, last: 7});
    relists.push_back('{first: 60, last: 62});
    relists.push_back('{first: 65, last: 66});
    relists.push_back('{first: 100, last: 103});
    wait_idle(SettleCycles + 20);
    while (relists.size() != 0) @(posedge clk);
    repeat (SettleCycles + 20) @(posedge clk);
    // Single committed sequences between the gaps
    for (int f = 0; f < 12; f++) relists.push_back('{first: 3 + u64'(f * 10), last: 3 + u64'(f * 10)});
    while (relists.size() != 0) @(posedge clk);
    repeat (SettleCycles + 20) @(posedge clk);
    check(GAP_ENTRIES > 24 || model.merged != 0, "relist: a full table merged a relisted range");
  endtask

  // Entries below next are trimmed
  task automatic test_trim();
    $display("test trim");
    reset_all();
    start_cycle[0] = cycle;
    add_frame(0, 1, 2);
    add_frame(0, 10, 2);
    add_frame(0, 20, 2);
    wait_idle();
    next = 64'd5;
    repeat (SettleCycles) @(posedge clk);
    next = 64'd15;
    wait_idle(SettleCycles + 10);
    check(model.gaps.size() == 1 && gaps[0].gap.first == 15, "trim: entries below next go");
  endtask

  // Offers: after the gap wait, never while the listing frame is open, at once for a join
  // backlog, a DRAM error range or a line that is down
  task automatic test_offers();
    longint rise;
    int count;
    $display("test offers");
    reset_all();
    gap_wait = stamp_t'(120);
    start_cycle[0] = cycle;
    add_frame(0, 1, 4);
    add_frame(0, 9, 4);
    wait_idle(gap_wait + 40);
    check(offers == 1 && offer_rise[0] - model.gaps[0].detected >= gap_wait &&
          offer_rise[0] - model.gaps[0].detected <= gap_wait + 8, $sformatf(
          "offers: one offer within the gap wait plus 8 cycles (%0d offers, %0d cycles)", offers,
          offers == 0 ? 0 : offer_rise[0] - model.gaps[0].detected));
    // A frame that lists a gap and stays open past the wait
    add_frame(0, 20, 3, 1, 0, 0, gap_wait + 100);
    wait_idle(gap_wait + 40);
    check(offers == 2 && model.gaps.size() == 2 && model.gaps[1].requested,
          "offers: the open frame's gap is offered after its commit");
    // Both lines past a gap
    start_cycle[1] = cycle;
    add_frame(0, 30, 2);
    add_frame(1, 30, 2);
    wait_idle(10);
    count = offers;
    rise = since_reset;
    add_frame(0, 40, 2);
    add_frame(1, 40, 2);
    wait_idle(40);
    check(offers == count + 1 && offer_rise[count] - rise < 40,
          "offers: a gap both lines are past is offered at once");
    // A line down
    line_up = 2'b01;
    model.hurry = 1;
    count = offers;
    add_frame(0, 50, 2);
    wait_idle(40);
    check(offers == count + 1, "offers: a gap is offered at once while a line is down");
    line_up = 2'b11;
    repeat (8) @(posedge clk);
    model.hurry = 0;
    // A relisted DRAM error range
    count = offers;
    relist_immediate = 1'b1;
    relists.push_back('{first: 2, last: 3});
    while (relists.size() != 0) @(posedge clk);
    repeat (40) @(posedge clk);
    relist_immediate = 1'b0;
    check(offers == count + 1 && model.gaps[0].first == 2 && model.gaps[0].requested,
          "offers: a DRAM error range is offered at once");
    // A join backlog
    count = offers;
    @(posedge clk);
    init_next  <= 64'd1;
    init_head  <= 64'd300;
    init_valid <= 1'b1;
    @(posedge clk);
    init_valid <= 1'b0;
    repeat (40) @(posedge clk);
    check(offers == count + 1 && offer.first == 1 && offer.last == 299,
          "offers: the join backlog is offered at once");
  endtask

  // A due gap is offered in time while replay fills another gap at every chance it gets
  task automatic test_offer_under_fills();
    longint detected;
    $display("test offer under fills");
    reset_all();
    gap_wait = stamp_t'(60);
    start_cycle[0] = cycle;
    add_frame(0, 1, 4);
    add_frame(0, 10, 4);
    add_frame(0, 80, 4);
    wait_idle(0);
    check(model.gaps.size() == 2, "offer under fills: two gaps listed");
    detected = longint'(model.gaps[0].detected);

    // Start the fills of the upper gap before the lower one is due
    while (since_reset < detected + longint'(gap_wait) - 8) @(posedge clk);
    replay_steady = 1;
    for (u64 s = 14; s < 80; s++) replay_seqs.push_back(s);
    wait_idle(20);
    check(offers >= 1 && offer_rise[0] - detected <= longint'(gap_wait) + 16, $sformatf(
          "offer under fills: offered within the gap wait plus 16 cycles (%0d offers, %0d cycles)",
          offers, offers == 0 ? 0 : offer_rise[0] - detected));
    check(model.gaps.size() == 1 && model.gaps[0].first == 5 && model.gaps[0].requested,
          "offer under fills: the upper gap is filled and the lower one requested");
  endtask

  // A gap stays due while relists every few cycles merge into it from both sides
  task automatic test_relist_due();
    longint detected;
    longint rise = -1;
    $display("test relist into a due gap");
    reset_all();
    gap_wait = stamp_t'(60);
    start_cycle[0] = cycle;
    add_frame(0, 1, 4);
    add_frame(0, 40, 4);
    wait_idle(0);
    check(model.gaps.size() == 1 && model.gaps[0].first == 5 && model.gaps[0].last == 39,
          $sformatf("relist into a due gap: one gap listed, %s", model.show()));
    detected = longint'(model.gaps[0].detected);

    // Send the claimed sequences back one at a time, above and below the gap
    relist_eager = 1;
    while (since_reset < detected + longint'(gap_wait) - 30) @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      relists.push_back('{first: 40 + u64'(k), last: 40 + u64'(k)});
      relists.push_back('{first: 4 - u64'(k), last: 4 - u64'(k)});
    end
    while (relists.size() != 0 || since_reset < detected + longint'(gap_wait) + 24) begin
      if (offer_valid && offer.first <= 5 && 5 <= offer.last && rise < 0) rise = since_reset;
      @(posedge clk);
    end
    relist_eager = 0;
    check(rise >= 0 && rise - detected <= longint'(gap_wait) + 16, $sformatf(
          "relist into a due gap: offered within the gap wait plus 16 cycles (%0d cycles)",
          rise < 0 ? -1 : rise - detected));
    wait_idle(SettleCycles);
  endtask

  // A gap that is already due is offered in time while a relist merges into it every few cycles
  task automatic test_relist_while_due();
    longint detected;
    longint rise = -1;
    longint due_at;
    int k = 0;
    $display("test relists into a gap already due");
    reset_all();
    gap_wait = stamp_t'(40);
    start_cycle[0] = cycle;
    add_frame(0, 1, 8);
    add_frame(0, 40, 8);
    wait_idle(0);
    check(model.gaps.size() == 1 && model.gaps[0].first == 9 && model.gaps[0].last == 39,
          $sformatf("relists into a due gap: one gap listed, %s", model.show()));
    detected = longint'(model.gaps[0].detected);
    due_at = detected + longint'(gap_wait);

    // Hand back one claimed sequence every five cycles, below the gap and then above it, from a
    // few cycles before the gap falls due
    relist_eager = 1;
    while (since_reset < due_at - 10) @(posedge clk);
    while (since_reset < due_at + 40) begin
      if (offer_valid && offer.first <= 9 && 9 <= offer.last && rise < 0) rise = since_reset;
      if ((since_reset - due_at) % 5 == 0 && relists.size() == 0 && k < 16) begin
        if (k % 2 == 0) relists.push_back('{first: 8 - u64'(k / 2), last: 8 - u64'(k / 2)});
        else relists.push_back('{first: 40 + u64'(k / 2), last: 40 + u64'(k / 2)});
        k++;
      end
      @(posedge clk);
    end
    relist_eager = 0;
    $display("relists into a due gap: %0d relists, offered %0d cycles after the gap was seen", k,
             rise < 0 ? -1 : rise - detected);
    check(k >= 4, $sformatf("relists into a due gap: %0d relists taken", k));
    check(rise >= due_at && rise - detected <= longint'(gap_wait) + 16,
          $sformatf("relists into a due gap: offered within the gap wait plus 16 cycles (%0d cycles)",
                    rise < 0 ? -1 : rise - detected));
    wait_idle(SettleCycles);
  endtask

  // A gap that starts beyond the request window waits for next to bring it in
  task automatic test_window();
    int count;
    $display("test window");
    reset_all();
    gap_wait = stamp_t'(20);
    start_cycle[0] = cycle;
    add_frame(0, 1, 2);
    add_frame(0, 64'd1100, 2);
    add_frame(0, 64'd1200, 2);
    wait_idle(100);
    count = offers;
    check(count == 1 && model.gaps.size() == 2 && !model.gaps[1].requested,
          "window: a gap beyond the window is not offered");
    next = 64'd200;
    repeat (40) @(posedge clk);
    check(offers == count + 1 && model.gaps[1].requested,
          "window: the gap is offered once the window reaches it");
  endtask

  // Beyond the window a copy is dropped and its gap stays listed until the window reaches it
  task automatic test_beyond_window();
    int index;
    $display("test beyond window");
    reset_all();
    start_cycle[0] = cycle;
    start_cycle[1] = cycle + 40;
    add_frame(0, 1, 4);
    add_frame(0, 64'd20000, 2);
    add_frame(1, 5, 3);
    add_frame(1, 64'd9000, 2);
    replay_seqs.push_back(64'd9005);
    wait_idle();
    check(model.gaps.size() == 1 && model.gaps[0].first == 8 && model.gaps[0].last == 19999 &&
          head == 20002, $sformatf("beyond window: copies beyond it leave the gap whole, %s",
                                   model.show()));
    next = 64'd8500;
    repeat (SettleCycles) @(posedge clk);
    replay_seqs.push_back(64'd9005);
    add_frame(1, 64'd9010, 2);
    wait_idle();
    check(!model.listed(9005, index) && !model.listed(9010, index) &&
          model.listed(9009, index) && model.listed(12288, index),
          $sformatf("beyond window: copies fill once next brings them in, %s", model.show()));
  endtask

  // A copy of the sequence the merge announces it will step over waits until next has stepped
  // over it, and is then taken as below next
  task automatic test_skip();
    int index;
    $display("test skip");
    reset_all();
    start_cycle[0] = cycle;
    add_frame(0, 1, 2);
    add_frame(0, 10, 2);
    wait_idle();
    next = 64'd3;
    repeat (SettleCycles) @(posedge clk);
    next_skip = 1'b1;
    replay_seqs.push_back(64'd3);
    replay_seqs.push_back(64'd4);
    repeat (SettleCycles) @(posedge clk);
    check(replay_taken == 0 && model.listed(3, index),
          $sformatf("skip: the copy at next waits while the step is announced, %s", model.show()));
    next_skip = 1'b0;
    next = 64'd4;
    wait_idle();
    check(!model.listed(3, index) && !model.listed(4, index) && replay_taken == 2, $sformatf(
          "skip: the copy is dropped once next steps over it and the one above it fills, %s",
          model.show()));
  endtask

  // Answers: exactly the listed parts of the range, clipped, lowest first
  task automatic test_answers();
    $display("test answers");
    reset_all();
    offers_on = 0;
    start_cycle[0] = cycle;
    for (int f = 0; f < 6; f++) add_frame(0, 64'd1 + u64'(f * 10), 5);
    wait_idle();
    ask_strict = 1;
    asks.push_back('{first: 1, last: 60});
    asks.push_back('{first: 8, last: 27});
    asks.push_back('{first: 17, last: 18});
    asks.push_back('{first: 1, last: 5});
    asks.push_back('{first: 50, last: 52});
    while (answers_checked < 5) @(posedge clk);
    replay_seqs = '{17, 7, 30};
    wait_idle();
    asks.push_back('{first: 1, last: 60});
    asks.push_back('{first: 15, last: 20});
    while (answers_checked < 7) @(posedge clk);
  endtask

  // Lost ranges go to the merge in the order next reaches them
  task automatic test_losses();
    $display("test losses");
    reset_all();
    offers_on = 0;
    start_cycle[0] = cycle;
    add_frame(0, 1, 4);
    add_frame(0, 9, 4);
    add_frame(0, 20, 4);
    wait_idle();
    losts.push_back('{first: 15, last: 19});
    losts.push_back('{first: 5, last: 8});
    repeat (60) @(posedge clk);
    check(losses_seen.size() == 0, "losses: nothing handed before next reaches a range");
    next = 64'd5;
    repeat (30) @(posedge clk);
    check(losses_seen.size() == 1 && losses_seen[0].first == 5, "losses: the range at next");
    next = 64'd15;
    repeat (30) @(posedge clk);
    check(losses_seen.size() == 2 && losses_seen[1].first == 15, "losses: then the next one");
  endtask

  // Random traffic: two lines with skew, losses and failed frames, and replay fills
  task automatic test_random(int seed);
    u64 seq = 1;
    int skew;
    $display("test random %0d", seed);
    void'($urandom(seed));
    reset_all();
    skew = $urandom_range(12);
    start_cycle[0] = cycle;
    start_cycle[1] = cycle + longint'(skew);
    for (int f = 0; f < random_frames; f++) begin
      int count = $urandom_range(8, 1);
      for (int port = 0; port < 2; port++) begin
        int draw = $urandom_range(99);
        if (draw < 8) continue;
        add_frame(port, seq, count, draw >= 16, draw < 11 ? Corrupt : 0, 0, $urandom_range(10, 2));
      end
      if ($urandom_range(99) < 5) begin
        for (int port = 0; port < 2; port++) add_frame(port, seq + u64'(count), 0, 1, 0, 1);
      end
      seq += u64'(count);
    end
    for (int i = 0; i < 40; i++) replay_seqs.push_back(u64'($urandom_range(int'(seq), 1)));
    for (int i = 0; i < 20; i++) begin
      u64 low = u64'($urandom_range(int'(seq), 1));
      asks.push_back('{first: low, last: low + u64'($urandom_range(40))});
    end
    wait_idle();
    // Fill whatever is still listed
    foreach (model.gaps[i]) begin
      for (u64 s = model.gaps[i].first; s <= model.gaps[i].last; s++) replay_seqs.push_back(s);
    end
    wait_idle();
    check(gaps_empty && head == model.head, $sformatf(
          "random %0d: every gap refilled, head %0d, %s", seed, head, model.show()));
    $display("  random %0d: retries %0d %0d %0d over %0d %0d %0d answers", seed, retries[0],
             retries[1], retries[2], finals[0], finals[1], finals[2]);
  endtask

  initial begin
    running = 0;
    start_cycle = '{default: 0};
    test_new_stream();
    test_same_sequence(0);
    test_same_sequence(1);
    test_same_sequence(2);
    test_fill_stream();
    test_corrupt_seq();
    test_fill_retract();
    test_full_table();
    test_heartbeat();
    test_trim();
    test_relist();
    test_offers();
    test_offer_under_fills();
    test_relist_due();
    test_relist_while_due();
    test_window();
    test_beyond_window();
    test_answers();
    test_losses();
    for (int seed = first_seed; seed < first_seed + random_seeds; seed++) test_random(seed);
    test_skip();
    $display("gfh_seq: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "gfh_seq failed");
    $finish;
  end

endmodule
