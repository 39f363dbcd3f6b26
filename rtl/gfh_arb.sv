// Line arbiter

module gfh_arb
  import gfh_pkg::*;
#(
    parameter int unsigned WAIT_WIDTH = 4
) (
    input logic     clk_i,
    // Assertions sample rst_ni in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input gfh_cfg_t cfg_i,

    // Line A from its datagram decoder
    input logic          line_a_msg_valid_i,
    input msg_beat_t     line_a_msg_i,
    input logic          line_a_header_valid_i,
    input dgram_header_t line_a_header_i,
    input logic          line_a_done_valid_i,
    input frame_done_t   line_a_done_i,

    // Line B from its datagram decoder
    input logic          line_b_msg_valid_i,
    input msg_beat_t     line_b_msg_i,
    input logic          line_b_header_valid_i,
    input dgram_header_t line_b_header_i,
    input logic          line_b_done_valid_i,
    input frame_done_t   line_b_done_i,

    // First beats that left their decoder late, by line, with the cycles each waited there, and
    // such a beat of line A due a cycle late next cycle
    input logic [1:0]                 msg_late_i,
    input logic [1:0][WAIT_WIDTH-1:0] msg_wait_i,
    input logic                       line_a_late_next_i,

    // Replay datagrams that passed every check
    input  logic          replay_valid_i,
    output logic          replay_ready_o,
    input  msg_beat_t     replay_i,
    input  logic          replay_header_valid_i,
    input  dgram_header_t replay_header_i,

    // Session, with the recovery engine
    input  rcv_state_e state_i,
    input  logic       learning_i,
    input  session_t   join_session_i,
    input  logic       join_any_i,
    input  session_t   session_i,
    input  epoch_t     epoch_i,
    input  logic       init_valid_i,
    input  logic       draining_i,
    output logic       learn_valid_o,
    output learn_t     learn_o,
    output logic       adopt_valid_o,
    output learn_t     adopt_o,

    // Classification ports of the sequence tracker: line A, line B, replay
    output logic        [2:0] query_valid_o,
    output seq_query_t  [2:0] query_o,
    input  seq_result_t [2:0] result_i,

    // Towards the merge
    output logic         live_valid_o,
    input  logic         live_ready_i,
    output msg_beat_t    live_o,
    output logic         replay_out_valid_o,
    input  logic         replay_out_ready_i,
    output msg_beat_t    replay_out_o,
    output logic         frame_valid_o,
    input  logic         frame_ready_i,
    output frame_event_t frame_o,
    output logic         claim_wait_o,
    output logic         query_busy_o,

    // Status
    output logic        [1:0] line_up_o,
    output logic              skew_valid_o,
    output source_e           skew_line_o,
    output stamp_t            skew_o,
    output logic              replay_fill_valid_o,
    output seq_t              replay_fill_seq_o,
    output logic              end_valid_o,
    output seq_t              end_seq_o,
    output time_t             end_time_o,
    output source_e           end_source_o,
    output arb_events_t       events_o
);

  `include "gfh_assert.svh"

  localparam int unsigned Lines = 2;
  localparam int unsigned ProbeTimeout = 65535;
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned FloorReach = 2 ** WAIT_WIDTH - 2;

  function automatic logic ticket_before(ticket_t early, ticket_t late);
    ticket_t distance;
    distance = late - early;
    return distance != '0 && !distance[TICKET_WIDTH-1];
  endfunction

  // Per-line signals, index 0 for line A
  logic          [Lines-1:0]                       msg_valid;
  msg_beat_t     [Lines-1:0]                       msg;
  logic          [Lines-1:0]                       header_valid;
  dgram_header_t [Lines-1:0]                       header;
  logic          [Lines-1:0]                       done_valid;
  frame_done_t   [Lines-1:0]                       done;
  logic          [Lines-1:0]                       report_judged;
  logic          [Lines-1:0]                       report_valid;
  learn_t        [Lines-1:0]                       report;
  logic          [Lines-1:0]                       report_join;
  logic          [Lines-1:0]                       report_drop;
  logic          [Lines-1:0]                       claim_top;
  ticket_t       [Lines-1:0]                       ticket;
  logic          [Lines-1:0]                       beat_valid;
  logic          [Lines-1:0]                       beat_through;
  logic          [Lines-1:0]                       through;
  msg_beat_t     [Lines-1:0]                       beat;
  logic          [Lines-1:0]                       beat_start;
  logic          [Lines-1:0]                       beat_top;
  ticket_t       [Lines-1:0]                       beat_ticket;
  logic          [Lines-1:0]                       beat_owner;
  logic          [Lines-1:0]                       grant;
  logic          [Lines-1:0]                       grant_queued;
  logic          [Lines-1:0]                       through_pick;
  logic          [Lines-1:0]                       top_valid;
  logic          [Lines-1:0]                       fill_queued;
  ticket_t       [Lines-1:0]                       top_ticket;
  logic          [Lines-1:0]                       line_frame_valid;
  frame_event_t  [Lines-1:0]                       line_frame;
  logic          [Lines-1:0]                       line_frame_ready;
  logic          [Lines-1:0]                       good_frame;
  logic          [Lines-1:0]                       line_wait;
  stamp_t        [Lines-1:0]                       wait_stamp;
  seq_half_t     [Lines-1:0]                       wait_seq;
  logic          [Lines-1:0]                       wait_passed;
  seq_half_t     [Lines-1:0]                       wait_last;
  logic          [Lines-1:0]                       floor_valid_q;
  logic                                            output_empty;
  stamp_t        [Lines-1:0]                       floor_q;
  seq_half_t     [Lines-1:0]                       floor_seq_q;
  // Only line A's open frame holds the other line's first beats
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [Lines-1:0]                       line_open;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [Lines-1:0]                       start;
  logic          [Lines-1:0]                       start_late;
  seq_t          [Lines-1:0]                       progress;
  logic          [Lines-1:0]                       claim_sample;
  logic          [Lines-1:0]                       arrival;
  seq_t          [Lines-1:0]                       arrival_seq;
  stamp_t        [Lines-1:0]                       arrival_stamp;
  logic          [Lines-1:0]                       end_valid;
  seq_t          [Lines-1:0]                       end_seq;
  time_t         [Lines-1:0]                       end_time;
  logic          [Lines-1:0]                       duplicate;
  logic          [Lines-1:0]                       frame_skipped;
  logic          [Lines-1:0][SKIP_COUNT_WIDTH-1:0] skipped;
  logic          [Lines-1:0]                       other_session;
  logic          [Lines-1:0]                       overflow;
  logic          [Lines-1:0]                       buffer_full;
  logic          [Lines-1:0]                       frame_failed;
  logic          [Lines-1:0]                       up_q;
  logic          [Lines-1:0]                       seen_q;
  logic          [     31:0]                       idle_q           [Lines];

  stamp_t                                          stamp_q;
  stamp_t                                          stamp_previous_q;
  logic                                            enable;
  logic                                            session_known;
  logic                                            hold_q;
  logic                                            line_hold;
  logic          [      2:0]                       settle_q;
  logic                                            replay_drop;
  logic                                            replay_duplicate;
  logic                                            replay_fill_claim;

  assign msg_valid     = {line_b_msg_valid_i, line_a_msg_valid_i};
  assign msg           = {line_b_msg_i, line_a_msg_i};
  assign header_valid  = {line_b_header_valid_i, line_a_header_valid_i};
  assign header        = {line_b_header_i, line_a_header_i};
  assign done_valid    = {line_b_done_valid_i, line_a_done_valid_i};
  assign done          = {line_b_done_i, line_a_done_i};

  assign enable        = state_i != RCV_IDLE;
  assign session_known = state_i == RCV_CATCHUP || state_i == RCV_LIVE;

  // Free-running cycle counter for arrival stamps, with its previous value for late first beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q          <= '0;
      stamp_previous_q <= '1;
    end else begin
      stamp_q          <= stamp_q + 1'b1;
      stamp_previous_q <= stamp_q;
    end
  end

  // Sessions

  logic     [PAST_SESSIONS-1:0] past_valid_q;
  session_t [PAST_SESSIONS-1:0] past_q;
  logic                         candidate_valid_q;
  learn_t                       candidate_q;
  logic     [        Lines-1:0] candidate_lines_q;
  stamp_t                       candidate_stamp_q;
  logic                         adopt_pending_q;
  epoch_t                       adopt_epoch_q;
  logic     [        Lines-1:0] learn_match;
  logic     [        Lines-1:0] report_joined;
  session_t                     join_copy_q;
  logic                         join_fresh_q;
  logic     [        Lines-1:0] candidate_match;
  logic                         adopt_now;
  logic                         candidate_expired_q;

  // Compare the reports with a copy of the join session
  // The join session changes only as the block leaves IDLE, so the copy is stale at most in the
  // first cycle after IDLE. A report waits through that cycle unless any session joins, which
  // keeps the join session input off the learn output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_copy_q  <= '0;
      join_fresh_q <= 1'b1;
    end else begin
      join_copy_q  <= join_session_i;
      join_fresh_q <= state_i == RCV_IDLE;
    end
  end

  assign report_joined = join_fresh_q ? '0 : report_join;

  // Learn from the judged report without its session compares, which cannot apply while the
  // block learns, to keep the session and state inputs off the learn output
  for (genvar line = 0; line < Lines; line++) begin : g_match
    assign learn_match[line] = report_judged[line] && (join_any_i || report_joined[line]);
    assign candidate_match[line] = report_valid[line] && candidate_valid_q &&
        report[line].session == candidate_q.session;
    // Without SESSION_ANY a joined session never changes, so other sessions are dropped. So are
    // further sessions while the old one drains, since the drain may outlast a line buffer.
    // The intake reads the drop only for a datagram of no current or past session, where the
    // judged report is the valid one, so the drop leaves out the session compares.
    assign report_drop[line] = report_judged[line] &&
        (learning_i ? !learn_match[line] && !join_fresh_q :
        session_known && (!join_any_i || draining_i));
  end

  // Learn the first session from the first datagram that passed its checks
  // Line A's join match arrives last and picks every bit of the report, so the report is picked
  // ahead for either outcome of the match, and the match picks between the two.
  learn_t learn_joined;
  learn_t learn_unjoined;

  assign learn_valid_o = learning_i && |learn_match;
  assign learn_joined = report_judged[0] ? report[0] : report[1];
  assign learn_unjoined = report_judged[0] && join_any_i ? report[0] : report[1];
  assign learn_o = report_joined[0] ? learn_joined : learn_unjoined;

  // Adopt a new session once every line that is up shows it, or the skew window has passed
  assign adopt_now = candidate_valid_q && !adopt_pending_q && (
      ((candidate_lines_q | ~up_q) == '1) || candidate_expired_q);
  assign adopt_valid_o = adopt_pending_q && epoch_i == adopt_epoch_q;
  assign adopt_o = candidate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q        <= '0;
      past_q              <= '0;
      candidate_valid_q   <= 1'b0;
      candidate_q         <= '0;
      candidate_lines_q   <= '0;
      candidate_stamp_q   <= '0;
      adopt_pending_q     <= 1'b0;
      adopt_epoch_q       <= '0;
      hold_q              <= 1'b0;
      candidate_expired_q <= 1'b0;
    end else begin
      candidate_expired_q <= candidate_valid_q &&
          (stamp_q - candidate_stamp_q) >= stamp_t'(cfg_i.skew_window);
      if (!session_known || learning_i) begin
        candidate_valid_q <= 1'b0;
        candidate_lines_q <= '0;
      end else if (!candidate_valid_q && |report_valid && join_any_i && !draining_i) begin
        candidate_valid_q <= 1'b1;
        candidate_q <= report_valid[0] ? report[0] : report[1];
        candidate_lines_q <= report_valid[0] ? {report_valid[1] &&
            report[1].session == report[0].session, 1'b1} : 2'b10;
        candidate_stamp_q <= stamp_q;
      end else begin
        candidate_lines_q <= candidate_lines_q | candidate_match;
      end

      if (adopt_now) begin
        adopt_pending_q <= 1'b1;
        adopt_epoch_q   <= epoch_i;
      end
      if (learn_valid_o || adopt_now) begin
        hold_q <= 1'b1;
      end
      if (init_valid_i) begin
        hold_q            <= 1'b0;
        adopt_pending_q   <= 1'b0;
        candidate_valid_q <= 1'b0;
        candidate_lines_q <= '0;
      end
      if (adopt_valid_o && epoch_i != adopt_epoch_q) begin
        adopt_pending_q <= 1'b0;
      end
      // Shift the session being replaced into the past sessions, dropping the oldest
      if (adopt_now) begin
        past_valid_q <= {past_valid_q[PAST_SESSIONS-2:0], 1'b1};
        past_q       <= {past_q[PAST_SESSIONS-2:0], session_i};
      end
      if (learning_i) begin
        past_valid_q <= '0;
      end
      if (!enable) begin
        hold_q          <= 1'b0;
        adopt_pending_q <= 1'b0;
      end
    end
  end

  // Hold the lines a few cycles past the adoption
  // Copies that waited for the adoption are pushed together on both lines. Holding them until
  // each line's wait register shows its oldest entry lets the earlier copy go first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (init_valid_i) begin
      settle_q <= 3'(SettleCycles);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign line_hold = hold_q || settle_q != '0;

  // Lines

  // First beats that may reach the tracker before the other line's entry of the same cycle
  // Line A takes line B's late first beats, which carry the stamp of the previous cycle. Line B
  // takes line A's first beats while line A has a frame open, since line A may hold them for its
  // resolution and equal stamps go to line A.
  assign start[0] = msg_valid[1] && msg[1].first && msg_late_i[1];
  assign start[1] = msg_valid[0] && msg[0].first && line_open[0];
  assign start_late[0] = 1'b1;
  assign start_late[1] = msg_late_i[0];

  // Follow the backlog of each decoder
  // A first beat that waited two cycles or more shows a decoder behind its line. Until the
  // decoder idles, a first message still in it may carry a stamp before the entries that the
  // other line holds, so the floor bounds the stamps still to come: no earlier than the last
  // first beat, and no more than the saturated wait before the next cycle.
  for (genvar line = 0; line < Lines; line++) begin : g_floor
    logic                    step;
    logic                    first;
    stamp_t                  floor_age;
    logic   [WAIT_WIDTH-1:0] first_age;

    assign step = msg_valid[line] || header_valid[line] || done_valid[line];
    assign first = msg_valid[line] && msg[line].first;
    assign floor_age = stamp_q - floor_q[line];
    assign first_age = msg_wait_i[line] > WAIT_WIDTH'(FloorReach) ? WAIT_WIDTH'(FloorReach) :
        msg_wait_i[line];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        floor_valid_q[line] <= 1'b0;
        floor_q[line]       <= '0;
        floor_seq_q[line]   <= '0;
      end else begin
        floor_valid_q[line] <= step && (floor_valid_q[line] ||
            (first && msg_wait_i[line] >= WAIT_WIDTH'(2)));
        if (first) begin
          floor_q[line]     <= stamp_q - stamp_t'(first_age);
          floor_seq_q[line] <= msg[line].desc.seq[SEQ_HALF-1:0];
        end else if (floor_age > stamp_t'(FloorReach)) begin
          floor_q[line] <= stamp_q - stamp_t'(FloorReach);
        end
      end
    end
  end

  for (genvar line = 0; line < Lines; line++) begin : g_line
    gfh_arb_line #(
        .SOURCE    (line == 0 ? SRC_LINE_A : SRC_LINE_B),
        .WAIT_WIDTH(WAIT_WIDTH)
    ) u_line (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .msg_valid_i       (msg_valid[line]),
        .msg_i             (msg[line]),
        .msg_late_i        (msg_late_i[line]),
        .msg_wait_i        (msg_wait_i[line]),
        .header_valid_i    (header_valid[line]),
        .header_i          (header[line]),
        .done_valid_i      (done_valid[line]),
        .done_i            (done[line]),
        .stamp_i           (stamp_q),
        .stamp_previous_i  (stamp_previous_q),
        .enable_i          (enable),
        .hold_i            (line_hold),
        .epoch_i           (epoch_i),
        .session_known_i   (session_known),
        .session_i         (session_i),
        .past_valid_i      (past_valid_q),
        .past_i            (past_q),
        .report_drop_i     (report_drop[line]),
        .join_session_i    (join_copy_q),
        .skew_window_i     (cfg_i.skew_window),
        .other_up_i        (up_q[1-line]),
        .other_progress_i  (progress[1-line]),
        .other_wait_i      (line_wait[1-line]),
        .other_wait_stamp_i(wait_stamp[1-line]),
        .other_wait_seq_i  (wait_seq[1-line]),
        .other_passed_i    (wait_passed[1-line]),
        .other_last_i      (wait_last[1-line]),
        .other_floor_i     (floor_valid_q[1-line]),
        .other_floor_at_i  (floor_q[1-line]),
        .other_floor_seq_i (floor_seq_q[1-line]),
        .wait_o            (line_wait[line]),
        .wait_stamp_o      (wait_stamp[line]),
        .wait_seq_o        (wait_seq[line]),
        .passed_o          (wait_passed[line]),
        .last_o            (wait_last[line]),
        .open_o            (line_open[line]),
        .other_start_i     (start[line]),
        .other_start_late_i(start_late[line]),
        .other_start_seq_i (msg[1-line].desc.seq[SEQ_HALF-1:0]),
        .other_late_i      (line == 1 && line_a_late_next_i),
        .report_judged_o   (report_judged[line]),
        .report_valid_o    (report_valid[line]),
        .report_o          (report[line]),
        .report_join_o     (report_join[line]),
        .query_valid_o     (query_valid_o[line]),
        .query_o           (query_o[line]),
        .result_i          (result_i[line]),
        .claim_top_o       (claim_top[line]),
        .ticket_i          (ticket[line]),
        .beat_valid_o      (beat_valid[line]),
        .beat_through_o    (beat_through[line]),
        .through_o         (through[line]),
        .beat_o            (beat[line]),
        .beat_start_o      (beat_start[line]),
        .beat_top_o        (beat_top[line]),
        .beat_ticket_o     (beat_ticket[line]),
        .beat_owner_o      (beat_owner[line]),
        .grant_i           (grant_queued[line]),
        .through_pick_i    (through_pick[line]),
        .output_empty_i    (output_empty),
        .top_valid_o       (top_valid[line]),
        .top_ticket_o      (top_ticket[line]),
        .fill_queued_o     (fill_queued[line]),
        .frame_valid_o     (line_frame_valid[line]),
        .frame_o           (line_frame[line]),
        .frame_ready_i     (line_frame_ready[line]),
        .good_frame_o      (good_frame[line]),
        .progress_o        (progress[line]),
        .claim_valid_o     (claim_sample[line]),
        .end_valid_o       (end_valid[line]),
        .end_seq_o         (end_seq[line]),
        .end_time_o        (end_time[line]),
        .duplicate_o       (duplicate[line]),
        .frame_skipped_o   (frame_skipped[line]),
        .skipped_o         (skipped[line]),
        .other_session_o   (other_session[line]),
        .overflow_o        (overflow[line]),
        .buffer_full_o     (buffer_full[line]),
        .frame_failed_o    (frame_failed[line])
    );

    // A line with no valid datagram for the timeout is down
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_q[line] <= 1'b0;
        idle_q[line] <= '0;
        up_q[line]   <= 1'b0;
      end else begin
        if (good_frame[line]) begin
          seen_q[line] <= 1'b1;
          idle_q[line] <= '0;
        end else if (idle_q[line] != '1) begin
          idle_q[line] <= idle_q[line] + 1'b1;
        end
        up_q[line] <= cfg_i.line_down_timeout == '0 ||
            ((seen_q[line] || good_frame[line]) && idle_q[line] < cfg_i.line_down_timeout);
      end
    end
  end

  assign line_up_o = up_q;

  // Claims that continue the head are numbered in the order they were made
  ticket_t ticket_q;

  always_comb begin
    ticket[0] = ticket_q;
    ticket[1] = ticket_q;
    if (claim_top[0] && claim_top[1]) begin
      ticket[0] = result_i[0].first ? ticket_q : ticket_q + 1'b1;
      ticket[1] = result_i[0].first ? ticket_q + 1'b1 : ticket_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ticket_q <= '0;
    end else begin
      ticket_q <= ticket_q + TICKET_WIDTH'(claim_top[0]) + TICKET_WIDTH'(claim_top[1]);
    end
  end

  // Live output

  msg_beat_t             out_q         [2];
  logic      [      1:0] out_count_q;
  logic      [      1:0] out_count_d;
  logic                  out_head_q;
  logic                  out_room;
  logic                  out_pop;
  logic                  owner_valid_q;
  logic                  owner_line_q;
  logic      [Lines-1:0] eligible;
  logic                  granted;
  logic                  granted_line;
  logic      [Lines-1:0] owns;
  logic      [Lines-1:0] in_order;
  logic                  prefer_b_q;
  msg_beat_t             granted_beat;

  // Copies of the head pointer, each reading out its own slice of the head beat
  // The live output has only the driver's share of the period, and one register selecting every
  // bit of the beat sits behind a long buffer chain. Each copy feeds back on itself so that
  // synthesis does not merge the copies.
  localparam int unsigned BeatBits = $bits(msg_beat_t);
  localparam int unsigned HeadCopies = 8;
  localparam int unsigned SliceBits = (BeatBits + HeadCopies - 1) / HeadCopies;

  logic [HeadCopies-1:0] out_read_q;
  logic [  BeatBits-1:0] live_bits;

  assign out_pop = live_valid_o && live_ready_i;
  // Count no room from a pop of this cycle, to keep the merge's ready off the grant. The queue
  // then refills a cycle after it was full, which costs neither rate nor latency.
  assign out_room = out_count_q != 2'd2;
  assign output_empty = out_count_q == '0;

  // A message may start when no other message is under way, the output belongs to no other
  // frame, and no older claim above it waits on the other line. The frame that owns the output
  // goes first whatever its order, because the other line waits for its resolution.
  logic [Lines-1:0] may_start;

  for (genvar line = 0; line < Lines; line++) begin : g_eligible
    assign owns[line] = owner_valid_q && owner_line_q == 1'(line) && beat_owner[line];
    assign in_order[line] = !beat_top[line] || !top_valid[1-line] || ticket_before(
        beat_ticket[line], top_ticket[1-line]
    );
    assign may_start[line] = out_room && (!beat_start[line] ||
        (beat_start[1-line] && (owns[line] || (!owner_valid_q && in_order[line]))));
  end

  // Prefer a fill below the head, then take turns
  always_comb begin
    eligible = beat_valid & may_start;
    grant_queued = eligible;
    if (eligible == 2'b11) begin
      if (beat_top[0] != beat_top[1]) begin
        grant_queued = beat_top[0] ? 2'b10 : 2'b01;
      end else begin
        grant_queued = prefer_b_q ? 2'b10 : 2'b01;
      end
    end
  end

  // Pick the line whose fill may pass through its empty claim queue
  // Such a fill is claimed by the answer of this cycle, which comes too late for the choice
  // between the lines, so only an idle output is offered to it, and to one line at a time.
  // A fill that misses the pick waits in its claim queue, where the merge sees it as well.
  always_comb begin
    through_pick = '0;
    if (grant_queued == '0) begin
      through_pick = beat_through & may_start;
      if (through_pick == 2'b11) begin
        through_pick = prefer_b_q ? 2'b10 : 2'b01;
      end
    end
  end

  assign grant = grant_queued | (through_pick & through);
  assign granted_line = grant_queued != '0 ? grant_queued[1] : through_pick[1];
  assign granted_beat = granted_line ? beat[1] : beat[0];
  assign granted = grant_queued != '0 || (through_pick & through) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q   <= '0;
      out_head_q    <= 1'b0;
      out_read_q    <= '0;
      owner_valid_q <= 1'b0;
      owner_line_q  <= 1'b0;
      prefer_b_q    <= 1'b0;
    end else begin
      out_count_q <= out_count_d;
      out_head_q  <= out_head_q ^ out_pop;
      for (int copy = 0; copy < HeadCopies; copy++) begin
        out_read_q[copy] <= out_read_q[copy] ^ out_pop;
      end
      if (granted && granted_beat.first) begin
        prefer_b_q <= !granted_line;
        if (granted_beat.desc.flags.speculative) begin
          owner_valid_q <= 1'b1;
          owner_line_q  <= granted_line;
        end
      end
      if (frame_valid_o && frame_ready_i) begin
        owner_valid_q <= 1'b0;
      end
    end
  end

  // Write the offered beat into the free place whenever there is one
  // The place is counted only when the beat is granted, so the late answer of a fill passing
  // through reaches the count alone.
  always_ff @(posedge clk_i) begin
    if (out_room) begin
      out_q[out_head_q^out_count_q[0]] <= granted_beat;
    end
  end

  assign live_valid_o = out_count_q != '0;
  for (genvar index = 0; index < BeatBits; index++) begin : g_live
    assign live_bits[index] = out_q[out_read_q[index/SliceBits]][index];
  end

  assign live_o = live_bits;

  // Tell the merge of a fill claimed that is not on the live stream yet, wherever it waits in a
  // claim queue or the output, so it does not step over a lost sequence that such a fill has
  // taken. A line answer in flight may claim in the cycle the merge jumps a whole range.
  logic       claim_wait_q;
  logic       query_busy_q;
  logic [1:0] out_fill;

  for (genvar slot = 0; slot < 2; slot++) begin : g_out_fill
    assign out_fill[slot] = (2'(slot) < out_count_q) && out_q[out_head_q^1'(slot)].first &&
        (out_q[out_head_q^1'(slot)].desc.cls == CLS_FILL);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_wait_q <= 1'b0;
      query_busy_q <= 1'b0;
    end else begin
      claim_wait_q <= |(claim_sample & ~claim_top) || |fill_queued || |out_fill ||
          replay_fill_claim;
      query_busy_q <= |query_valid_o[Lines-1:0];
    end
  end

  assign claim_wait_o = claim_wait_q;
  assign query_busy_o = query_busy_q;

  // Resolve the owning frame once its last beat has left
  // The event is taken from the line into a register as soon as the line offers it, and shown
  // to the merge once the output has drained, so that no path runs from the claim queues of a
  // line into the merge. The output count is followed a cycle ahead to keep the resolution in
  // the cycle it had without the register.
  logic         frame_held_q;
  logic         frame_held_d;
  logic         frame_valid_q;
  frame_event_t frame_q;
  logic         frame_load;
  logic         frame_taken;

  // Count the output for either grant, then pick with plain gates
  // A grant can come late with a fill passing through, and a mux would let synthesis move it
  // ahead of the adder.
  logic [1:0] count_granted;
  logic [1:0] count_idle;

  assign count_granted = out_count_q + 2'd1 - 2'(out_pop);
  assign count_idle = out_count_q - 2'(out_pop);
  assign out_count_d = ({2{granted}} & count_granted) | ({2{!granted}} & count_idle);
  assign frame_taken  = frame_valid_q && frame_ready_i;
  assign frame_load   = owner_valid_q && !frame_held_q && line_frame_valid[owner_line_q];
  assign frame_held_d = frame_load || (frame_held_q && !frame_taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_held_q  <= 1'b0;
      frame_valid_q <= 1'b0;
    end else begin
      frame_held_q  <= frame_held_d;
      frame_valid_q <= frame_held_d && !granted && count_idle == '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_load) begin
      frame_q <= line_frame[owner_line_q];
    end
  end

  assign frame_valid_o = frame_valid_q;
  assign frame_o = frame_q;
  for (genvar line = 0; line < Lines; line++) begin : g_frame_ready
    assign line_frame_ready[line] = frame_load && owner_line_q == 1'(line);
  end

  // Replay

  gfh_arb_replay u_replay (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .replay_valid_i       (replay_valid_i),
      .replay_ready_o       (replay_ready_o),
      .replay_i             (replay_i),
      .replay_header_valid_i(replay_header_valid_i),
      .replay_header_i      (replay_header_i),
      .hold_i               (hold_q),
      .session_known_i      (session_known),
      .session_i            (session_i),
      .query_valid_o        (query_valid_o[2]),
      .query_o              (query_o[2]),
      .result_i             (result_i[2]),
      .out_valid_o          (replay_out_valid_o),
      .out_ready_i          (replay_out_ready_i),
      .out_o                (replay_out_o),
      .drop_o               (replay_drop),
      .duplicate_o          (replay_duplicate),
      .fill_claim_o         (replay_fill_claim),
      .fill_valid_o         (replay_fill_valid_o),
      .fill_seq_o           (replay_fill_seq_o)
  );

  // Skew between the lines, from the arrival stamps of the two copies of a message
  // Every copy leaves its decoder, whatever its classification later makes of it, so the
  // measurement follows the decoders rather than the tracker's answers.
  for (genvar line = 0; line < Lines; line++) begin : g_arrival
    assign arrival[line] = msg_valid[line] && msg[line].first;
    assign arrival_seq[line] = msg[line].desc.seq;
    assign arrival_stamp[line] = stamp_q - stamp_t'(msg_wait_i[line]);
  end

  gfh_arb_skew #(
      .ProbeTimeout(ProbeTimeout)
  ) u_skew (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stamp_i        (stamp_q),
      .arrival_i      (arrival),
      .arrival_seq_i  (arrival_seq),
      .arrival_stamp_i(arrival_stamp),
      .skew_valid_o   (skew_valid_o),
      .skew_line_o    (skew_line_o),
      .skew_o         (skew_o)
  );

  // Events

  logic [Lines-1:0] was_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_up_q <= '0;
    end else begin
      was_up_q <= up_q;
    end
  end

  // Report an end of session a cycle after its datagram is taken, so the intake stops here
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_o <= 1'b0;
    end else begin
      end_valid_o <= |end_valid;
    end
  end

  // Take the time of the end from its own buffered datagram, since a repeat may be decoded while
  // the first still waits
  always_ff @(posedge clk_i) begin
    end_seq_o    <= end_valid[0] ? end_seq[0] : end_seq[1];
    end_time_o   <= end_valid[0] ? end_time[0] : end_time[1];
    end_source_o <= end_valid[0] ? SRC_LINE_A : SRC_LINE_B;
  end

  // Register the events, all but the replay drops
  // The core adds a replay drop to the merge's own replay drop of the same cycle, so that event
  // keeps its cycle.
  arb_events_t events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q.duplicate        <= duplicate;
      events_q.frame_skipped    <= frame_skipped;
      events_q.skipped          <= skipped;
      events_q.other_session    <= other_session;
      events_q.overflow         <= overflow;
      events_q.buffer_full      <= buffer_full;
      events_q.went_down        <= was_up_q & ~up_q;
      events_q.frame_failed     <= |frame_failed;
      events_q.replay_drop      <= 1'b0;
      events_q.replay_duplicate <= replay_duplicate;
      events_q.session_change   <= adopt_now;
    end
  end

  always_comb begin
    events_o             = events_q;
    events_o.replay_drop = replay_drop;
  end

  // Checks

  `GFH_ASSERT_HANDSHAKE(live_handshake, live_valid_o, live_ready_i, live_o)
  `GFH_ASSERT_HANDSHAKE(frame_handshake, frame_valid_o, frame_ready_i, frame_o)
  `GFH_ASSERT(output_within_depth, out_count_q <= 2'd2)
  `GFH_ASSERT(head_copies_match, out_read_q == {HeadCopies{out_head_q}})
  `GFH_ASSERT(one_grant, $onehot0(grant))
  `GFH_ASSERT(one_line_resolving, $onehot0(line_frame_valid))
  `GFH_ASSERT(resolution_after_output, frame_valid_o |-> out_count_q == '0)
  `GFH_ASSERT(resolution_held_for_owner, frame_held_q |-> owner_valid_q)
  `GFH_ASSERT(resolution_from_owner,
              |line_frame_valid |-> owner_valid_q && line_frame_valid[owner_line_q])
  // Rule 2: while a frame owns the output, only that frame's messages start on it
  `GFH_ASSERT(
      owner_keeps_output,
      |grant && granted_beat.first && owner_valid_q |-> grant[owner_line_q] && beat_owner[owner_line_q])
  `GFH_ASSERT(
      live_classes,
      live_valid_o && live_o.first |-> live_o.desc.cls inside {CLS_NEW, CLS_AHEAD, CLS_FILL})
  `GFH_ASSERT(live_messages_whole, |grant && !granted_beat.first |-> !beat_start[grant[1]])
  `GFH_ASSERT(no_ready_in_reset, !rst_ni |-> !replay_ready_o, clk_i, 1'b1)
  `GFH_ASSERT(learning_while_waiting, learning_i |-> state_i == RCV_WAIT_LIVE)
  `GFH_ASSERT(join_session_steady, !join_fresh_q |-> join_session_i == join_copy_q)
  `GFH_ASSERT(past_sessions_in_order, (past_valid_q & (past_valid_q + 1'b1)) == '0)
  `GFH_ASSERT(learn_from_valid_report, learning_i |-> learn_match == (learn_match & report_valid))
  `GFH_ASSERT(learn_from_first_match,
              learn_valid_o |-> learn_o == (learn_match[0] ? report[0] : report[1]))

endmodule
