Design review
=============

The plan was reviewed before any design work by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported only faults that they could show, each with its failing case. Rows R1 to R14 are their findings, and rows S1 to S6 are six further cases found by a later reading of the plan. Rows F1 to F57 are faults that tests, proofs and synthesis runs found in the design later, each reduced to its failing case in the same way. Every fix below is in the architecture or the interface specification. The status column gives the result of the covering test in ``make test`` as it stands.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 26 22 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run that covers it
     - Status
   * - R1
     - After an output stall or a retract, back-to-back 1,500-byte frames kept the merge in HOLDING for good. Hold entries became valid only at commit, so every new frame found hold non-empty and each message waited a whole frame.
     - high
     - Hold drains a message at ``next`` while its frame is still open, marked speculative, and the switch to cut-through may fall inside a frame.
     - Top test: output stall, then steady full-size frames. Latency must be back within 10 cycles one frame after hold empties.
     - passes (``r1_stall_full_frames``, ``make test``)
   * - R2
     - Both lines present sequence 100 in the same cycle, or one or two cycles apart. A's copy is claimed and B's dropped as a duplicate, then A's frame fails its FCS and 100 has to be replayed although B carried it.
     - medium
     - A copy of a sequence claimed by an open frame is PENDING and waits. Only copies of committed sequences are dropped.
     - Top test: skew of 0, 1 and 2 cycles with an FCS error on the winning line. No request is sent and the other line refills the range.
     - passes (``r2_same_cycle_fcs``, ``make test``)
   * - R3
     - The merge left spilling while a frame was open. The frame's first messages were written at commit into a block that never closed, so the output stopped for up to 1,024 messages' time.
     - medium
     - The mode changes only at a live frame boundary, and every block completed outside spilling is published at once.
     - Top test: late join at 1 message per microsecond through the switchover. No stall beyond one DRAM round trip.
     - passes (``r3_low_rate_switchover``, ``make test``)
   * - R4
     - A loss on both lines during a deep catch-up lies beyond the request window and waits about 1.4 ms for its request.
     - medium
     - None, by design. A response beyond the window has no place in build U, and in a catch-up the bucket limits requests anyway. The specification states the request bound with its conditions (token, free slot, gap inside the window).
     - Top test: double loss during a catch-up, requested as it enters the window and recovered before the switchover.
     - passes (``r4_double_loss_catchup``, ``make test``)
   * - R5
     - Requests were admitted by message count while hold is counted in 64-byte cells. Losing the first response datagram of a 512-message request of large messages overflows hold, and the refusals use up server attempts and end in a false loss.
     - medium
     - Requests are admitted only against free hold cells, one per requested message, and local refusals never count as attempts. A server answers in order, so every replay fill, taken or refused, pushes the deadline of its own request and of each later request in flight to the same server. A request at ``next`` queued behind refused answers therefore keeps its server, while a request whose own answer is lost still times out on time.
     - Top test: first response datagram lost with 512-byte messages. No loss and no failover.
     - passes (``r5_first_response_lost``, ``make test``)
   * - R6
     - Session change with skewed lines. Line A shows the new session while line B still carries the old one, and the block flips between the two, replaying from 1 each time.
     - high
     - A new session is adopted once every line that is up has shown it or the skew window has passed, and only if it has not been adopted since the join. Older sessions are then dropped.
     - Top test: session change with 1 us of skew in mid-recovery. One SESSION record, and the old tail is delivered from the lagging line.
     - passes (``r6_session_change_skew``, ``make test``)
   * - R7
     - The output is stalled, hold is full of live messages and the replay of ``next`` is refused. The request times out on every server and the range is declared lost though every server answered. In build T the block's own back-pressure starves the deadlines the same way.
     - high
     - Deadlines stop during local refusal or back-pressure, which never counts as an attempt, and live messages may not take the cells kept for replay. In build T they also stop while ``tcp_rx_tready_o`` is low, which includes the wait for release buffer room for a whole Data message.
     - Top test in both builds: long output stall during a gap recovery. No loss and no failover.
     - passes in both builds (``r7_stall_during_gap``, ``make test``)
   * - R8
     - A retract of a frame whose claims were fills (a late line, or a replay datagram with an overrunning length prefix) moved ``head`` back below thousands of stored sequences. A replay fill could also reach the output between a speculative message and its retract and come out twice.
     - high
     - Claims record NEW, AHEAD or FILL. A retract moves ``head`` back over NEW and AHEAD claims only and lists FILL claims again. Replay is released only after its whole datagram passes every check, and it waits behind an open frame like a line.
     - Top tests: FCS error on a late line's fill frame while holding, and a replay datagram with an overrunning length prefix. No duplicate and no lost sequence at the output.
     - passes (``r8_late_fill_fcs``, ``r8_replay_overrun``, ``make test``)
   * - R9
     - A retry sent one request per unfilled part, so three parts with ``outstanding`` at 2 put three requests in flight.
     - medium
     - Each part takes its own table entry and its own tokens.
     - Formal bound on requests in flight at 2 outstanding, and a top test with out-of-order partial responses and then a dead server.
     - passes (``r9_partial_then_dead``, ``make test``). The formal bound passes in ``make formal``: on ``gfh_rcv`` with two request entries, requests in flight never exceed PACE_OUTSTANDING and each request is sent with fewer in flight (abc pdr, unbounded). The outstanding bound also passes in the recovery unit test
   * - R10
     - Eight-byte messages, line B 10 cycles behind A, and A loses a frame. B's first copy waited behind about 137 buffered duplicates dropped one per cycle, about 130 cycles against the 10-cycle limit.
     - high
     - Each duplicate is dropped in one cycle, and a buffered frame whose sequences are all committed is skipped whole.
     - Latency measurement with 8-byte messages, 10 cycles of skew and a frame lost on one line.
     - passes (``r10_skew_loss_latency``, worst 8 cycles, ``make test``)
   * - R11
     - Payload realignment in gfh_rx waited for the next input beat at most offsets, which added up to 2 cycles and broke the 10-cycle budget.
     - high
     - gfh_rx passes raw beats and the payload offset, and gfh_dgram aligns every message without waiting for the beat after its last byte.
     - Latency measurement over every payload offset (with and without 802.1Q, with IPv4 options) and every message end position.
     - passes (``latency_line_a`` and ``latency_line_b``, worst 9 cycles, ``make test``)
   * - R12
     - An 8 KiB line buffer of 128-bit message-aligned beats filled in 1.7 us with 8 to 17-byte messages, which is shorter than a 2 us skew window.
     - medium
     - Each line buffer holds 16 KiB, and the skew window ends early at a high-water mark.
     - Top test: skew window at its maximum with 8-byte and 17-byte messages at full line rate. No overflow and no loss.
     - passes (``r12_skew_small_messages``, ``make test``)
   * - R13
     - Build T logged out while recovery was idle, so a gap during the day needed a connection and a login, about 12,000 cycles, before its request.
     - medium
     - Build T connects and logs in at the join and stays logged in for the session. After a connection failure it connects and logs in again after the backoff, and after a failover at once, to the server that gfh_rcv names for new requests.
     - Gap request target measured in build T. Top tests of a failed, closed or refused connection and of a dead server.
     - passes (``top_t.gap_request``, 35 cycles against 1,216, ``top_t.server_dies``, ``top_t.login_refused``, ``top_t.login_timeout``, ``top_t.connection_drop``, ``top_t.connection_closed``, ``make test``)
   * - R14
     - Requests waited for a full count of tokens, so a 290-message gap with 100 tokens waited 32 us.
     - low
     - A request takes the smallest of the gap, ``burst`` and the tokens held.
     - Proof that the bucket is never exceeded, and a top test of request sizes against tokens.
     - passes (``r14_request_sizes``, ``make test``). The bucket proof passes in ``make formal``: on ``gfh_rcv``, every request count is at least 1, at most PACE_BURST and at most the tokens of the bucket as the specification counts it, with ticks exactly TICK_CYCLES apart (k-induction at depth 6, unbounded)
   * - S1
     - Both lines are live with ``head`` at 1000. A frame on line A has a high bit of its sequence flipped, which only the FCS shows, so its first message is AHEAD and lists a gap of about 2\ :sup:`40` sequences. The frame fails, ``head`` returns only to its first claim and the gap stays. Real messages then count as fills, the false range is requested and declared lost, and the feed breaks again and again.
     - high
     - Every gap listing and ``head`` advance is tagged with the frame that caused it. When the frame fails, ``head`` returns to one past the highest sequence claimed by frames that did not fail, and what the frame listed is removed. A gap listed by an open frame is not requested before the frame commits, and heartbeats and ends of session act only after their frame has passed.
     - Top test: corrupt high sequence bit with an FCS error, with the other line live and with it down. No request, no LOSS, and the output differs only by a RETRACT.
     - passes (``rv2_corrupt_seq``, and ``seq_window`` with the flipped bit beyond the sequence window during a catch-up, ``make test``)
   * - S2
     - Build U catches up on 512-byte messages with ``burst`` at 512. A request for 1 to 512 is admitted against 512 free cells although each message needs eight. The datagram carrying 1 and 2 is lost, 3 to 130 fill every cell and the rest is refused. Hold can drain only once 1 arrives, the full hold keeps the deadline from running, and a retry would need free cells, so recovery hangs while the spill fills.
     - high
     - The deadline of the request covering ``next`` never stops because hold is full, and a request starting at ``next`` needs no free cells, since its messages go straight to the output.
     - Top test in build U: 512-byte messages, ``burst`` 512, first response datagram lost. Recovery completes with no loss.
     - passes (``rv2_lost_replay_512``, and ``refusal_at_next`` of the recovery unit testbench, which checks that a held refusal stops only the deadlines above ``next``, ``make test``)
   * - S3
     - The merge is holding with ``next`` at 100 and 101 to 150 committed in hold. Line B, late, delivers 100 in a long frame as a speculative fill, and hold drains 101 to 150 behind it while B's frame is open. B's frame fails, the RETRACT voids 100, and after 100 is recovered 101 is neither stored nor listed, so the output hangs.
     - high
     - The merge enforces the output rule. After a speculative message goes out, hold, spill, replay and the other line wait until that frame's COMMIT or RETRACT has been sent.
     - Top test of this case, and an assertion in gfh_merge that only the open frame's messages follow a speculative message.
     - passes (``rv2_spec_fill_hold``, ``make test``); the assertion is ``only_open_frame_follows`` in gfh_merge
   * - S4
     - Line B is down and a long frame on line A carries a flipped bit in its session field. Every line that is up has shown the new session, so it is adopted before tlast, and then the FCS fails. The real session now counts as an earlier one and is dropped until software joins again. A join with any session learns from an unchecked datagram in the same way.
     - high
     - A session is adopted, at a join or later, only from a frame that has passed its FCS, UDP checksum and framing checks. Its messages wait in the line buffer until then.
     - Top tests: corrupt session field with an FCS error while the other line is down, at a join with any session and in mid-feed. No SESSION record and the feed goes on.
     - passes (``rv2_corrupt_session``, ``make test``)
   * - S5
     - The spill drains with ``next`` at 20,000 and 50,000 old-session messages stored when a new session is adopted whose first datagram has sequence 41. The join lists 1 to 40, but ``next`` stays above 20,000 for the old drain, so the entry is trimmed and the new session hangs at 1. Delaying the new join until the drain ends (about 357 us) overflows a line buffer that fills in 5.2 us.
     - high
     - ``next`` and ``head`` are kept per session epoch. The new session is tracked and spilled while the old one drains, and the old ``next`` never trims or windows the new session's gaps.
     - Top test: session change during a long spill drain. The old tail, then SESSION, then the new session from 1, with no hang and no live loss.
     - passes (``rv2_session_change_drain``, ``make test``)
   * - S6
     - The gap table is full with its highest entry at 4990, and 4991 to 4999 are in hold. Sequence 5000 is lost on both lines, so it merges with that entry to give 4990 to 5000. Every server is dead, the range is declared lost, LOSS covers 4990 to 5000 and the nine stored messages are discarded although they were accepted and never sent.
     - high
     - When a range is declared lost, the output steps through it, delivers every sequence that hold or spill contains, and sends LOSS only for the runs stored nowhere.
     - Top test of this case. LOSS for 4990 and for 5000 alone, with 4991 to 4999 delivered, as the reference model predicts.
     - passes (``rv2_full_table_loss``, ``make test``)
   * - F1
     - A relist merged into a due gap renewed its age, so relists every few cycles kept the gap from ever being requested.
     - high
     - A merge keeps the age of the oldest entry it joins, and a due gap stays due.
     - gfh_seq unit case of relists into a due gap every few cycles, and the gap request check of property 4 (``make formal``, bounded).
     - passes (``gfh_seq``, ``seq_request``)
   * - F2
     - The spill ring is full across a session change. The new session's first drops were part of the old session's report, so the merge had no loss run for them and waited at the first of them for good.
     - high
     - Each epoch's drops start a run of their own. A new epoch's first drop that meets a held report of a committing frame waits a cycle behind it.
     - gfh_spill unit phase of drops in three epochs on a full ring, and top test ``spill_full_session_change``.
     - passes (``gfh_spill``, ``spill_full_session_change``, ``make test``)
   * - F3
     - Build T fails over while a Data message arrives. The close cut the message short and it counted under replay FAIL_FRAMING, and a whole Data message that arrived while the Logout waited was dropped uncounted.
     - low
     - A Data message that a close cuts short counts in no counter, and the client takes whole Data messages until the close.
     - gfh_rply_t unit checks, and top test ``random.3`` of build T.
     - passes
   * - F4
     - The fill runs of gfh_seq and the nearest-entry indices of its gap table were written in a process with an asynchronous reset that did not reset them. Synthesis gated their enable with the reset, and 522 endpoints took the reset synchronizer as data (-15.5 ns).
     - medium
     - Both are reset.
     - Whole-block ``make synth``.
     - fixed in the RTL, not yet synthesized again
   * - F5
     - A full gap table refuses to split an entry, yet a line copy of the filled sequence goes to the spill ring while the sequence stays listed. A later copy is classified as a fill, refused by hold and counted nowhere.
     - medium
     - Such a copy is classified CLS_REFUSED, claims nothing and leaves its sequence listed, and the request lane at ``next`` in gfh_rcv keeps the request table from filling with blocked parts.
     - Top tests ``full_table_spilled_copies`` and ``random.3`` of both builds.
     - passes
   * - F6
     - A range listed again after a refused fill merges with a touching requested entry and is asked for again within a few cycles, and gfh_rcv can then hold one range in two retry entries, one of which may declare it lost.
     - high
     - None yet. gfh_rcv holds back a part that starts inside a request in flight. A separate entry for the relisted range and one owner for each range in gfh_rcv were written and taken back with F5.
     - Top-level check of re-asks before REQUEST_TIMEOUT in every run, and top test ``refusal_in_flight`` of both builds.
     - re-ask check passes
   * - F7
     - An offer waits behind a join backlog while a reordered line frame fills its gap. The request is sent for a range the table no longer lists and times out.
     - medium
     - None yet. A check of each new part against the gap table once it is sent was written with F6 and taken back.
     - Top test ``random_all.7``.
     - passes on its seed, with the fault not removed
   * - F8
     - Hold is out of cells and the request issue holds a fresh part above N that cells block. It is parked only while two entries are free, so the offer holding N is never taken, and once a next level takes the last free entry no request is sent again.
     - high
     - gfh_rcv requests the part at N through a lane of its own once N has waited with no request over it. A next level over N whose backoff is spent moves to a free entry, and a part at N that no entry holds is sent from a free or idle slot.
     - Top tests ``refusal_in_flight`` and ``blocked_parts_gap_at_next`` of build U.
     - passes (``refusal_in_flight``, ``blocked_parts_gap_at_next``, ``gfh_rcv``)
   * - F9
     - The first datagram of a new session reaches line B a cycle before line A and both wait for the adoption. Each line's view of the other still shows the old session, so line A delivers sequence 1 and line B the rest.
     - low
     - Each line shows the other its oldest unanswered entry, and the lines are held for a few cycles past an adoption.
     - Top test ``session_late_first`` of both builds, and gfh_arb unit cases with the new session one cycle apart on the lines.
     - passes (``session_late_first``, ``gfh_arb``, ``make test``)
   * - F10
     - A spill run of drops ends at a message from hold delivered at N, while the merge still counts later drops as sent to the ring, so the output waits at the next dropped sequence for good.
     - high
     - A run ends only at a message the spill ring stored again.
     - Top test ``spill_loss_hold_in_run`` of both builds.
     - passes
   * - F11
     - Messages spilled without speculation do not move the mark that a RETRACT returns to, so after a failed frame a fill is spilled below messages already in the ring and the output waits at it for good.
     - high
     - The return mark also moves with every message spilled above it without speculation.
     - Top test ``fill_below_spilled``.
     - passes
   * - F12
     - Messages discarded inside gfh_spill after a DRAM error stay in the merge's count of spilled messages, so the block never returns to cut-through.
     - high
     - gfh_spill reports each discarded message and the merge counts it out.
     - Top tests ``dram_write_error_switchover`` and ``dram_read_error_switchover`` of both builds.
     - passes
   * - F13
     - The eight-slot lost-range store fills with ranges above N and never takes the range at N, so the output waits for good.
     - high
     - Lost sequences are kept as bits over twice the request window, with no limit on the number of ranges.
     - Top test ``many_lost_ranges``.
     - passes
   * - F14
     - Deadlines above N that run while hold has no cell count as attempts, so data the servers sent is declared lost.
     - high
     - Such a timeout is re-sent to the same server after its backoff and counts no attempt.
     - Top test ``refused_time_no_attempt`` of both builds.
     - passes
   * - F15
     - A zero length prefix is accepted and committed as an empty record, and the other line's copy is then dropped.
     - medium
     - A zero length fails the datagram's framing.
     - Top test ``zero_length_prefix`` of both builds and ``replay_cut_short``.
     - passes
   * - F16
     - A frame cut before its UDP length releases bytes it never carried, with flags.aborted clear.
     - medium
     - The closing beat carries flags.aborted and only the bytes received, and a cut message none of which has left is dropped.
     - Top test ``frame_cut_short`` of both builds.
     - passes
   * - F17
     - With both lines carrying the feed, line A's message waits behind line B's copies of datagrams already delivered, up to 78 cycles.
     - high
     - Each line shows the other the last sequence of its newest datagram, and copies of delivered datagrams no longer hold a live message.
     - Top tests ``latency_two_lines`` and ``latency_lagging_copies`` of both builds.
     - ``latency_lagging_copies`` passes; ``latency_two_lines`` fails with line B 2 cycles behind
   * - F18
     - A retract reaches gfh_seq later than the 4 cycles that the claim-once proof assumes, when both lines' copies fail or a decoder overflows.
     - medium
     - A line reports a failed frame that sent messages only once its queued entries and claims have left it.
     - Top tests ``retract_both_lines_late``, ``retract_both_checksum`` and ``decoder_overflow_run``, checked by NextBack.
     - passes
   * - F19
     - A first message that waits in its decoder is stamped when it leaves, so the other line's later copy wins.
     - medium
     - The arbiter stamps it by its line beat from the decoder's wait and holds the other line's copies behind the decoder's floor.
     - Top tests ``late_stamp_winner`` and ``late_stamp_short_burst`` of both builds.
     - passes
   * - F20
     - Build U takes replay from an enabled server outside the join set, a LEAVE keeps the gap table, DRAM_ERRORS counts error ranges, and an old session's replay counts no REPLAY_DROPS.
     - low
     - The replay receiver checks the join set, a LEAVE clears the table, every error response is counted and raises DRAM_ERROR, and an old session's replay counts each message.
     - Top tests ``replay_outside_join_set``, ``leave_clears_gaps``, ``counter_dram_errors`` and ``old_session_replay_drops``.
     - passes
   * - F21
     - The port budgets of a unit run count from the ideal clock edge while the unit's registers see the clock through a tree of about 140 ps at the slow corner, so an input credited with 100 ps needs more hold buffering than the flow can insert. gfh_out and gfh_csr stopped in clock tree synthesis with hold unrepaired.
     - high
     - Unit port budgets count from the clock at one of the unit's registers, and an input is credited with the 20 ps hold uncertainty that every output meets. The output FIFO and the replay release buffer write their RAMs from a register stage, since a RAM macro holds its data 50 ps.
     - ``make pnr`` of gfh_out, gfh_csr and gfh_rx, and the unit testbench ``gfh_out``.
     - passes
   * - F22
     - The arbiter releases a held AHEAD message at 896 of the 1,024 beats of its line buffer, where Arbitration gives 768.
     - low
     - The release level is 768 beats or entries, and the text gives the entry and frame slot levels too.
     - None. No test holds an AHEAD message while its line buffer fills to the release level.
     - not tested
   * - F23
     - A decoder counted as behind its line only from a late first message of a datagram, so a decoder late within a run of short messages could hold the first message of its next datagram with an earlier stamp than the other line's copy.
     - medium
     - A decoder is behind from the late first beat of any message, as the arbiter already did, and Arbitration states it.
     - Top tests ``late_stamp_short_burst`` and ``latency_short_runs`` of both builds.
     - passes
   * - F24
     - The hold write and its answer make one round trip within a cycle, which neither gfh_merge nor gfh_hold can meet at 600 MHz.
     - medium
     - gfh_hold decides the admission of each head the merge can offer a cycle ahead and picks by the merge's moved flag, so the refusal meets its share. The write ready comes from a free cell fetched a cycle ahead (F29).
     - ``make synth`` of gfh_merge and gfh_hold, the store unit testbench and its assertions that each decision equals the direct lookup.
     - gfh_hold -22.6 ps and gfh_merge -25.5 ps, on paths inside each unit (not met)
   * - F25
     - With PACE_OUTSTANDING at 1, an entry whose retry work lay above N always found a count of one and kept the only request slot, while the entry whose retry work held N was never picked. The output waited at one sequence for 1.5 million cycles.
     - high
     - Retry work that holds N is picked before any other work, and while it waits and no request in flight covers N, parts above N and fresh parts leave the last request slot free.
     - Top test ``next_part_first`` (build U), and the gfh_rcv unit testbench.
     - passes
   * - F26
     - The retry at N went to the last server its range had left, and its answer waited on the one replay port behind another server's answers to earlier requests. Those fills pushed only the deadlines of requests to their own server, so the retry timed out as its last attempt and the range was declared lost although the server had sent it.
     - high
     - A fill inside any request sent earlier also pushes the deadline of the request that covers N, and a request from whose range a store refused a message while it lay above N counts no attempt at its timeout.
     - Top tests ``refused_time_no_attempt`` and ``relist_in_retry`` of both builds.
     - passes
   * - F27
     - The failure of a frame whose speculative message was leaving hold waited until the whole record had left, so ``next`` reached the sequencer 7 cycles after the failure. A message that its frame cut short also left hold padded to its full length without the aborted flag.
     - high
     - The merge shows ``next`` back to the sequencer as soon as the open run's frame fails, and the RETRACT still follows the record's last beat. A record from hold ends at the cut with the bytes there and flags.aborted, and the padding is discarded.
     - Top tests ``retract_hold_record`` and ``retract_hold_cut`` of both builds and ``retract_behind_hold_record`` of build T, the ``NextBack`` assertion, and the ``seq_once`` and ``merge_order`` proofs.
     - see ``make test``
   * - F28
     - When two entries of the gap table merged, the merged entry kept only the lower entry's ready verdict, so a due gap merged with a younger entry below it waited two more cycles. Property 4 was checked only for 11 cycles from reset.
     - medium
     - A joined gap keeps the first sighting of the gap it joins and stays requestable if either part was. Property 4 is proved by k-induction.
     - The gfh_seq unit testbench (relists into a gap falling due) and the ``seq_request`` proof.
     - passes
   * - F29
     - gfh_arb missed 600 MHz by 113.5 ps from a line's intake into the output queue, gfh_hold by 166.5 ps from its free lists and drain ready, gfh_rcv by 82.5 ps from the learn input, and gfh_merge by 30.8 ps from hold's write ready.
     - medium
     - Copies of the intake's read data valid, a free cell fetched a cycle ahead for each hold write port, a registered drain flush, a registered pick of the oldest retry work, and the merge's spill start taken off hold's ready.
     - ``make synth`` of each unit.
     - gfh_arb +2.4 ps, gfh_rcv +173.6 ps; gfh_hold and gfh_merge see F34
   * - F30
     - The layout of gfh_dgram missed setup by 8.9 ps on paths from ``beat_i`` through the parser into the write data of the message queue's RAM macros, whose clock pins see a later clock.
     - medium
     - The message queue and the datagram header RAM are written from a register stage, and a read of a word still in the stage takes a registered copy of it.
     - ``make pnr`` of gfh_dgram, and the gfh_frontend unit testbench, which requires both forwarding cases to occur.
     - setup met at both corners (+14.7 ps slow), hold see F35
   * - F31
     - An offer of 937 to 945 waited in the offer register of gfh_rcv behind the join backlog for about 133,000 cycles while line A filled those sequences. The two requests then sent for them timed out with no fill, and TIMEOUTS read one above the counter model's bound.
     - medium
     - A fresh part that has waited more than 16 cycles since its offer asks the gap table for its listed parts, as retry work does, and only listed parts are sent.
     - ``top_u.random_all.7``.
     - passes
   * - F32
     - Servers that reorder their answer datagrams by up to 3,000 cycles sent answers above N ahead of the answer at N. Hold refused them, so each retry of the range at N got one message through and each timeout counted an attempt, until the range failed over from a server that had answered every request.
     - high
     - The request that covers N keeps the lowest sequence a store refused from its answer. Once N reaches it, the timeout counts no attempt and fires REQUEST_TIMEOUT after the send, however often fills pushed the deadline. A sequence that no server has holds N below every refused one, so it is still given up.
     - ``reordered_answers_attempts`` of both builds, and the gfh_rcv unit testbench, whose model takes the rule.
     - passes
   * - F33
     - A range listed again after a refused fill joined an entry already requested, and gfh_rcv checked a new part only against the other entries' requests in flight, so two entries could hold one range and one could declare it lost while the other still asked for it.
     - high
     - Each range has one owner: a part stops below another entry's range, a fresh part that starts inside another entry's range moves past it, and a part that another range cuts short is not parked. The room to each range is worked out a stage early, so the issue path meets 600 MHz (+174.9 ps).
     - ``OneOwner`` in ``dv/sva/gfh_sva_owner.svh``, bound into gfh_rcv in every top-level run of both builds.
     - passes
   * - F34
     - gfh_hold missed 600 MHz by 22.6 ps from its drain ready into the drain's head beat register, gfh_merge by 25.5 ps from next through the session end compare, and gfh_seq by 947.5 ps, 662.7 ps of it between registers.
     - medium
     - The hold drain keeps the beat after the head in a register. The merge matches the session end against every value next can take a cycle early. gfh_seq picks each cycle's change from the ports decided alone, registers the last change already decoded, works out the table's offer outputs for both outcomes of a classified change, registers the bounds beside a placed range, and registers the busy state of the table steps a step ahead.
     - ``make synth`` of each unit.
     - gfh_hold +44.8 ps, gfh_merge +31.2 ps, gfh_seq -165.2 ps at its ports and +23.0 ps between registers
   * - F35
     - The second layout of gfh_dgram met setup at both corners but missed hold at the fast corner by 5.8 ps on 4 paths from ``beat_i`` into the write data of the beat buffer's RAM macros, whose clock pins see the clock 93 ps after their leaf buffer.
     - medium
     - Hold repair with a margin of 25 ps, as the layout of gfh_rply_u needed for the same kind of path.
     - ``make pnr`` of gfh_dgram with ``HOLD_SLACK_MARGIN=25``.
     - hold met at both corners (+8.4 ps fast), passed
   * - F36
     - A LEAVE written while replay answers were arriving discarded the gap table, and a replay copy classified after it was dropped as DUPLICATE, which is right. ``DroppedAsCopy`` in ``gfh_sva_once`` took only a join as the end of an epoch and stopped the run ("sequence 145 dropped without a claim").
     - medium
     - The claim-once checker takes gfh_seq's LEAVE as the end of an epoch, drops its claims and checks no drop until the next join. The pacing and owner checkers keep no state of an epoch, and the offer checker already ends its epoch at a LEAVE.
     - Top test ``leave_during_answers`` of both builds (LEAVE 0 to 39 cycles after an answer, in 14 rounds).
     - passes
   * - F37
     - With line A 1 cycle behind line B, line A's copy of 137 was dropped inside the committed DUPLICATE range 136 to 137, and the skew probe ended only on a copy answer with the sampled sequence, so LINE_SKEW kept reading 1 cycle for 65,535 cycles while the lines ran up to 40 cycles apart.
     - medium
     - The skew probe follows the first beat of every message as each decoder passes it on, with its arrival stamp, and ends on the other line's message of the same sequence whatever its classification. The Status section gives the sampling rule.
     - Top tests ``line_skew_phases`` (12 phases from -40 to 20 cycles) and ``line_skew_phases_random`` of both builds.
     - passes
   * - F38
     - Server 0 answered in shuffled order, and each stored answer above N split the catch-up gap until the table held 32 entries. Further answers inside an entry were dropped as splits without a trace for gfh_rcv, so the request at N timed out as an attempt three times and failed over from a server that had sent every message.
     - high
     - gfh_seq reports a replay copy dropped as a split of a full gap table, and gfh_rcv takes it as an answer. It pushes the deadlines as a fill does and the timeout of its request counts no attempt, as for a refusal by a store.
     - Top test ``split_answers_full_table`` of both builds, and ``top_u.full_table_shuffled_answers``.
     - passes
   * - F39
     - An entry whose request 109+14 timed out started a next level over N, and in the same step sent 123+6 from its own retry work above N. It did so each time its request ended, so "once that entry has no request in flight" never held for the level, and no request covering N left for 50,000 cycles.
     - high
     - A next level over N whose backoff has passed is sent from its own entry ahead of the entry's retry work above N, and keeps no request slot while its backoff runs.
     - Top tests ``retry_next_level_first`` of both builds and ``next_level_own_retry`` of build U.
     - passes
   * - F40
     - With each answer sent whole in shuffled order and hold full of live messages, only the datagrams that arrived in order from N got through, since a request at N was taken to need no cells. After 3,000,000 fault-free cycles the output was at 943 of 2,817.
     - high
     - A request asks for no more messages than hold can store in any order of arrival, each sized by the largest message seen lately, and for no sequence that hold could not store together with every sequence between N and it.
     - Top tests ``catchup_shuffled_answers`` of both builds and ``spared_timeout_hold_full`` of build U. ``shuffled_answers_pace`` checks the catch-up pace of the targets with shuffled answers.
     - passes
   * - F41
     - Parts of one next level that came from requests with different counts shared the level's count, so a part failed over to server 1 after 3 of its own timeouts on server 0 with ATTEMPTS 4.
     - medium
     - Each part counts its own timeouts. A part whose count differs from its entry's next level takes a free entry as a level of its own, and with no free entry the level keeps the lower count, so no part fails over early.
     - Top tests ``next_level_part_attempts`` and ``silent_server_part_at_next`` of build U and the gfh_rcv unit testbench.
     - passes
   * - F42
     - The classification result from gfh_seq reaches gfh_arb at 1,167 ps, and gfh_arb missed its 500 ps share by 576.1 ps through the line readers, which decoded the answer before every choice that hangs on it.
     - high
     - gfh_arb works out each outcome of the answer from registers and picks among them with plain gates in ``gfh_arb_answer``. The line readers keep the next wanted beat, fetch address and read address for each outcome in registers, and the start mark of a fill that passes an empty claim queue is applied a cycle later. The replay fill to gfh_rcv leaves a register, and gfh_rcv takes it straight into its deadlines.
     - ``make synth DESIGN_NAME=gfh_arb``, and the arbiter's unit testbench and latency tests.
     - +48.3 ps after sizing
   * - F43
     - The Counters section did not say where a copy that a full line buffer loses is counted, so the DUPLICATES of a line whose buffer filled behind a slow DRAM fell short of the counter model with no counter that showed the difference.
     - medium
     - A full line buffer loses the copy with its frame, and each such frame counts under DROP_BUFFER_FULL of its line. Joining a session gives the DRAM write rate the spill needs.
     - Top tests ``line_buffer_full``, ``first_copy_spill_backpressure`` and ``first_copy_slow_dram`` of both builds, and the counter check of every random test.
     - passes
   * - F44
     - The first layout of gfh_merge missed setup at the slow corner by 64.7 ps from the replay head (``replay_i``) through three gates of the replay lane to the head it names to hold (``hold_replay_ahead_o``). The path has 150 ps between its input and output shares, which synthesis met by 31.2 ps.
     - medium
     - The replay beat passes a register stage ahead of the replay lane, so the head named to hold leaves registers and no path runs from ``replay_i`` to an output.
     - ``make synth DESIGN_NAME=gfh_merge`` and ``make pnr`` of gfh_merge with ``HOLD_SLACK_MARGIN=25``.
     - passes, +9.8 ps of setup slack at the slow corner
   * - F45
     - RETRIES counted every request sent from an entry's retry work. A fresh part parked in an entry became retry work that no request had asked for, so ``line_buffer_full``, with no timeout at all, read RETRIES 138 where the request log gave 0.
     - low
     - A parked entry keeps its lowest unasked sequence, and a request counts under RETRIES only when it asks again for part of an earlier request's range. The register map gives that definition.
     - Top tests ``line_buffer_full`` of both builds, ``retries_timeouts_at_next`` and ``retries_fresh_parts``, and the RETRIES check of every random test.
     - passes
   * - F46
     - A line copy that reaches the merge below the last spilled sequence and finds no cell in hold is dropped and listed again. This was stated only for a fill, but a first copy that waited in a full line buffer while the other line's fills of the gap above it were spilled meets it too, so ``first_copy_slow_dram`` read line B's DROP_BUFFER_FULL as 25 where the counter model took 29 frames as lost.
     - low
     - Joining a session states the drop for every line message at or below the last spilled sequence, and that no counter counts it. The counter model leaves such frames out of the low bound of DROP_BUFFER_FULL.
     - Top test ``first_copy_slow_dram`` of both builds.
     - passes
   * - F47
     - A merge of a full gap table lists sequences that were already accepted, so a line copy of such a sequence can be refused as a split and counted under GAP_SPLITS_REFUSED where the counter model expected DUPLICATES. ``reduce_search_all`` of build U on seed 13 without shuffled answers read line B DUPLICATES 632 against 665 to 1,244.
     - low
     - Counters says that a copy refused as a split never counts under DUPLICATES, whether or not a copy of its sequence was accepted. The counter check lowers each receiver's low bound of DUPLICATES by GAP_SPLITS_REFUSED and checks that the shortfalls of the three receivers together stay within it.
     - The counter check of every random test.
     - passes
   * - F48
     - With the gap table full of gaps that line losses listed above the catch-up gap, each answer of a server that sends in shuffled order would split the catch-up gap and is dropped, except the one at N. Each request then moves N by a few sequences. ``random_all`` of build U on seed 13 and ``random`` of build T on seed 12 crawl until their budgets end.
     - medium
     - None. Full gap table keeps an entry of a full table whole when a copy would split it, as the architecture asks. The same run of build T with a table of 64 entries, outside the specification, delivered every message.
     - Top tests ``top_u.random_all.13`` and ``top_t.random.12``.
     - fails (listed)
   * - F49
     - With server 0 silent and every entry taken, the part 10+1 at N failed over on its third timeout, joined its entry's next level 10 to 11 and took the level's lower count, two timeouts on server 0. It went to server 0 again at once, every REQUEST_TIMEOUT, and ``random_all`` of build U on seed 35 stopped at sequence 10.
     - high
     - The block keeps the range and count of the last request over N that timed out, and a part of retry work or of a next level that starts at N goes with that count up to the end of that range.
     - Top test ``silent_server_part_at_next`` of build U.
     - passes
   * - F50
     - A part whose count differs from its entry's next level takes a free entry, and a later part of the entry that does not touch the level then joins it across the sequences that the free entry holds. ``random_all`` of build U on seed 35 joins 333 to 334 to the level 328 to 329 while another entry owns 330 to 332.
     - medium
     - None yet. A part should join its entry's next level only where the two touch. Putting such a part back in front of its entry's retry work, with that work's count and no backoff, kept ``OneOwner`` but broke the part counts of the ``gfh_rcv`` testbench and the TIMEOUTS bound of ``top_u.random`` on seed 12, so it was taken back.
     - Top tests ``next_level_two_owners`` of both builds and ``top_u.random_all.35``.
     - fails (listed)
   * - F51
     - A frame whose speculative run was on the output yielded to the other line's earlier copy once it had resolved. In ``random_all`` of build T on seed 34 line B's frame resolved with 2761 to 2764 still in its buffer, line A showed its earlier copy of 2753 behind a full claim queue, and neither line could move: the output waited inside line B's run for good.
     - high
     - A message of a frame that has sent a speculative message does not yield to the other line, also after the frame has resolved (Arbitration).
     - Top test ``run_rest_after_resolve`` of both builds.
     - passes
   * - F52
     - When the connection failed in the beat that ended a Data message taken at one beat in three, the block emptied its byte ring before parsing the rest, so the whole message was dropped as cut short and its messages were asked for again. ``random_all`` of build T on seed 26 read replay FRAMES and DATAGRAMS one short.
     - medium
     - The session client parses the Data message whose bytes are all in its ring before it empties the ring, and only then leaves the closing state.
     - Top test ``connection_fails_after_whole_data`` of build T.
     - passes
   * - F53
     - Build T counted a request under REQUESTS when it was decided, so a Request that a close withdrew before the engine took it still counted. ``random_all`` of build T on seed 33 read REQUESTS one above the requests seen at the port.
     - low
     - Build T counts REQUESTS and RETRIES when the last byte of the Request has been taken.
     - Top test ``connection_fails_request_offered`` of build T.
     - passes
   * - F54
     - gfh_seq_offer has 5,966 ports, which a die at the default utilization of 40 percent cannot place. At 8 percent its first layout routed cleanly and met hold but missed setup at the slow corner by 24.2 ps from the join input (``init_i``) to the mark valid (``mark_valid_o``), a path between ports that synthesis met by 52.1 ps within the 700 ps share of the mark.
     - medium
     - The mark valid meets ``init_i`` in a single gate, and the pins also use M6 and M7 so that the die can be filled to 20 percent, which meets that path. Grouping the two pins at 8 percent made it worse (-167.8 ps), because the buffer that drives ``init_i`` to its many loads then crossed the die.
     - ``make pnr DESIGN_NAME=gfh_seq_offer``. With hold repaired to 25 ps, four hold buffers on an edit input (``joined_i``) left -2.0 ps of setup, so this unit repairs hold to the flow's 10 ps.
     - passes
   * - F55
     - A request was kept to the room that hold's free cells give for messages of the largest recent size, less the messages owed to the requests in flight, and to 1,024 cells of such messages above N. Answers that arrive in order go straight to the output and take no cell, yet they held the room. With hold full of live messages each round trip asked for one message at N, and a late join behind 500 messages with DRAM errors crawled at one message per 20,000 cycles.
     - high
     - None yet. Limiting requests by the room only while the answers come out of order met ``catchup_hold_full`` in build U, but ``top_u.random`` on seed 12 then read TIMEOUTS above the counter model's bound, with the cause not traced, so it was taken back.
     - Top tests ``catchup_hold_full`` and ``ordered_answers_large`` of both builds.
     - ``catchup_hold_full`` fails (listed). ``ordered_answers_large`` (482-byte messages in ordered answers) meets its target
   * - F56
     - With both lines carrying every datagram 1 to 5 cycles apart and their framing drawn apart, a message waits in the arbiter behind the other line's frame of the datagram before it until that frame resolves, and then takes 12 to 29 cycles from the beat holding its last byte. In the same run line A's copy of 4100 wins where line B's copy was stamped a cycle earlier.
     - high
     - None yet.
     - Top test ``latency_close_lines`` of both builds.
     - fails (listed)
   * - F57
     - The logic of ``gfh_core`` (session records, join and leave state, the DRAM bursts open, the gap count, the status and events for ``gfh_csr`` and the reset synchronizer) and of ``gfh_arb_seq`` (the run of refused sequences) lay in no unit that ``make pnr`` lays out, so none of it was placed, routed or signed off.
     - medium
     - The logic moved unchanged into two units, ``gfh_control`` and ``gfh_seq_relist``, which ``make pnr`` lays out, and ``gfh_core`` and ``gfh_arb_seq`` only connect units. The unit run of ``gfh_control`` missed setup by 24.2 ps from the gap table's valid bits through their sum into STATUS, so the gap count now leaves a register and STATUS shows it a cycle later.
     - ``make pnr DESIGN_NAME=gfh_control`` and ``make pnr DESIGN_NAME=gfh_seq_relist``, and the top-level tests of both builds.
     - passes (both layouts at both corners)
