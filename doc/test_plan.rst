Guadalupe-FH test plan
======================

The top-level testbench of build U drives ``gfh_top_u`` through its ports only. Behavioural models stand in for everything around the block: a publisher, two line MACs, the unicast MAC with four replay servers behind it, the output consumer, the DRAM and the register master. A transaction-level reference model, written from the interface specification, takes what the testbench sent and checks every output record against it. The targets of the specification are measured in their own tests and fail when a figure is missed.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Job
   * - Publisher (``gfh_publisher``)
     - Keeps every session it has published, with the bytes of every message (1 to 1,450 bytes, the largest that fits a 1,500-byte IPv4 packet). Builds data datagrams, heartbeats and end-of-session datagrams, and starts new sessions.
   * - Line models (``gfh_line_model``)
     - Wrap a datagram in Ethernet II, an optional 802.1Q tag, IPv4 with 0 to 10 option words and UDP, with both checksums. Inject loss, duplicates, reordering, skew, the FCS error bit, bad UDP checksums, bad IPv4 header checksums, frames for another port, overrunning length prefixes, and a flipped sequence or session bit under a bad FCS.
   * - Stream sources (``gfh_stream_source``)
     - Drive ``line_a``, ``line_b`` and ``rply_rx`` in bursts at about two-thirds duty, record the cycle of every beat taken and the ``time_i`` of the first beat, and mark the first frame to end after a reset as discarded.
   * - Replay servers (``gfh_replay_farm``)
     - Decode every request on ``rply_tx`` with an independent parser, check both checksums and every address field, and answer with house datagrams after a round trip. A server can answer out of order, repeat or drop datagrams, send too much, send a framing error, go silent after some datagrams, or never answer. Every request frame goes into a pcap capture.
   * - Output sink (``gfh_out_sink``)
     - Takes records with random back-pressure, long stalls or ``tready`` held low, and checks the AXI4-Stream rules, tkeep, and a constant tuser within a record.
   * - DRAM model (``gfh_dram_model``)
     - AXI4 slave with a 120-cycle read latency, reordering across IDs, random ready, long stalls, and error responses on request. It checks burst rules, the outstanding limits, and reads of data whose write has not been acknowledged.
   * - Register master (``gfh_csr_master``)
     - AXI4-Lite accesses, one of each kind at a time, from the first cycle after reset.
   * - Reference model (``gfh_refmodel``)
     - Predicts the record stream and checks each record as it arrives (see below).

The reference model predicts which sequences each epoch delivers and which it reports lost, in order, the bytes of every message, and every field of SESSION, END_OF_SESSION and LOSS. It predicts the source of each message where the winner follows from the arrival stamps alone, which a test asks for (the live and latency tests). Where the specification leaves timing free, it checks the record against the rules instead: a message comes from a copy that arrived before it left with the ``source`` and ``ingress_time`` of that copy, a message that is not speculative comes from a frame that ended and passed, a speculative run contains only its frame's messages and ends with exactly one COMMIT (alone or riding) or RETRACT covering exactly the run, and a LOSS covers only sequences that no server could still give and that never arrived in a good frame. The ports do not show hold's refusals, so a sequence counts as arrived only through a good line copy classified NEW or AHEAD, and a server that answers every request can still give a sequence until it has been asked for it ATTEMPTS times since the join.

A test that lets the spill ring overflow may also see a LOSS of sequences that arrived. The model accepts one only if no replay copy of it came, the ring may have lacked room for it when its first good line copy arrived, and that copy was a live message of the epoch. After a join, a live message is one whose last byte came after the join. After a session change it is any copy in the datagram that started the change or in a later frame, because that datagram waits with the frames behind it until the adoption and its messages are then spilled.

Each run ends with the line ``gfh_top_u: N passed, N failed``, where a check is one named comparison or one group of model findings, and calls ``$fatal`` when anything failed. A run stops at its first failure: a failed check, a reference model mismatch or a finding of any model ends it at once with the mismatch printed, so a failing test never runs on to its limits. A run also fails when the output sends no record for 100,000 cycles while published messages remain to be delivered and the output is not held off. The limit is at least twice REQUEST_TIMEOUT. In build T it runs only while the server owes no Data message on the connection, because the answer at N comes behind every answer owed there. A watchdog fails a run that passes its cycle limit.

Reset
-----

``rst_ni`` asserts asynchronously, so the testbench asserts it as a real reset would. A run starts with ``rst_ni`` high and the block in its random initial state, clocks it for three edges so that its reset synchronizer holds a defined level, and then drops ``rst_ni`` at a random point in the clock period. The design's assertions are off until that first fall, and the models are held in reset until the block's first reset ends, so nothing is taken from the block before it. Every later reset of a test also falls at a random point in the period.

From the fall of ``rst_ni`` until the second rising edge after it rises, the testbench checks that every ready and valid output and ``irq_o`` are low, right after the fall and on every edge. From the third edge on, the three receivers must be ready and the control outputs known.

Running the tests
-----------------

``dv/run_tests.sh`` builds the testbench from ``dv/top/tb.f`` and runs every line of ``dv/top/tests.txt`` with ``+test=NAME +seed=N`` and random initial state. You can run one test by hand from the repository root::

   verilator --binary --timing --assert --x-assign unique --x-initial unique \
     -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv -f dv/top/tb.f \
     --top-module tb_gfh_top_u -Mdir build/test/top_u -o sim
   build/test/top_u/sim +test=catchup +seed=1 +verilator+rand+reset+2 +verilator+seed+1

Request captures and the testbench's own decoding of them are written to ``build/test`` (``+pcap_dir=`` changes it). ``dv/top/decode_requests.sh build/test`` decodes every capture with tshark as MoldUDP64 and compares session, first sequence, count, addresses and both checksum results with the testbench's log.

Directed tests
--------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``refmodel_selftest``
     - The reference model accepts a correct stream and finds a wrong time, a wrong byte, a repeated sequence and an unjustified LOSS.
   * - ``codec_selftest``
     - Frame checksums against vectors computed outside the testbench (``dv/tests/cases/codec_vectors.txt``), parsing with tags and options, and the datagram codec.
   * - ``pcap_selftest``
     - Requests laid out as the specification gives them pass the server decoder, and answers carry the published bytes.
   * - ``reset_only``
     - A reset alone: nothing moves, and a second reset is followed by a register read, a write, its read-back and a frame on each line, all presented in the first cycle after it.
   * - ``reset_first_cycle``
     - The same accesses in the first cycle after a reset from idle complete correctly, the first frame is discarded, and the block then joins and works.
   * - ``reset_mid_traffic``
     - Reset during catch-up, with frames on the lines and back-pressure on the output and the DRAM, cuts every transfer. The accesses in the first cycle after it complete, nothing from before the reset comes out, and a join at the live head then delivers a complete session, so the test does not depend on recovery.
   * - ``reg_reset_values``
     - Every register of the map reads its reset value, and unlisted offsets answer SLVERR with zero.
   * - ``reg_access``
     - Byte strobes, reserved bits, read-only and write-only registers, aligned ring bases, refused commands and CMD_ERROR, W1C, ``irq_o`` against IRQ_ENABLE, RW idle writes refused while joined, WAIT_LIVE, and LEAVE back to IDLE.
   * - ``reg_counters``
     - Every counter reads zero after reset, DROP_BUFFER_FULL at +0x3C of each receiver included.
   * - ``reg_restart_status``
     - The restart example of the requirements driven over AXI4-Lite: join any session from 1 on servers A and B, pace 6 per microsecond with burst 512 and outstanding 8, gap wait 2 us. STATUS, NEXT, HEAD, SPILLED, REQUESTS, RETRIES and RECOVERY are read during the catch-up and after the switchover, and each field must lie between the model's values at the cycle the read was issued and the cycle it was answered.
   * - ``reg_counters_lines``
     - Frames that each receiver must drop, one per cause, and failed frames with their retracts. Every receiver counter is compared with the model's count from the frames' own bytes, and the first frame after reset is not counted.
   * - ``reg_counters_recovery``
     - A silent server, a failover to a server that answers twice, and a gap lost on every server. Requests, retries, timeouts, failovers, losses, lost messages and duplicates are compared with the request log and the output records.
   * - ``reg_counters_spill``
     - A full spill ring and DRAM write errors. SPILL_DROPS counts every dropped live message, SPILL_LOSS_SEQ holds the first, and DRAM_ERROR is raised.
   * - ``reg_counters_gap_table``
     - A 33rd gap merges into the full table and a fill inside an entry of the full table is refused (GAP_MERGES, GAP_SPLITS_REFUSED).
   * - ``reg_irq``
     - Every interrupt bit set by its event, held while masked, on ``irq_o`` only while enabled, kept by a write of zero, cleared by a write of one, and kept when the clear meets a new event in the same cycle.
   * - ``reg_irq_end_of_session``
     - END_OF_SESSION and IDLE raised at the end of a session, with ``irq_o`` seen on the exact cycles.
   * - ``reg_session_change``
     - SESSION raised at a session change, and the receiver counters through it.
   * - ``sw.check_regs``
     - ``sw/gfh_regs.h`` compiled into a C check of every offset, field position and mask against the register tables of the interface specification, read by a script. A table line that cannot be parsed fails the check.
   * - ``live_basic``
     - Join at the head, cut-through on clean lines, exact winners by arrival stamp, and no request.
   * - ``join_backlog``
     - Late join from sequence 1 with the backlog from replay.
   * - ``fixed_session``
     - A join to a named session ignores datagrams of other sessions before and after it.
   * - ``heartbeat_gap``
     - A loss just before a quiet spell is found by the heartbeats and recovered.
   * - ``end_of_session``
     - END_OF_SESSION comes after the gap before it is filled, and the block returns to IDLE with both interrupts.
   * - ``line_down``
     - A silent line goes down after LINE_DOWN_TIMEOUT, raises LINE_B_DOWN, and a later gap is recovered.
   * - ``leave_mid_catchup``
     - LEAVE during catch-up ends the output at a record boundary with the run resolved, nothing follows IDLE, the DRAM is idle, and a new join works.
   * - ``spill_full``
     - Small rings overflow: SPILL_LOSS is raised, the first LOSS starts at SPILL_LOSS_SEQ, no dropped sequence is requested, and the messages stored again follow the LOSS.
   * - ``spill_full_message_ring``
     - Only the message ring can fill. No live message is dropped while the ring has room for it by the accounting of the spill rings.
   * - ``dram_errors``
     - Write and read error responses raise DRAM_ERROR and the affected messages are recovered.
   * - ``seq_window``
     - During a 10,000-message catch-up, a copy and gaps beyond the sequence window, including an AHEAD claim whose sequence has bit 40 flipped (S1), are classified against N and the head alone, and the dropped copy is requested once the request window reaches it.
   * - ``lagging_fill_at_loss``
     - The late line's copy of a four-message datagram arrives one cycle later in each round, from 4 cycles before to 36 cycles after a range is declared lost, with the gap listed by a held datagram, by a heartbeat and under line B traffic. Every message is either delivered or covered by the LOSS, never both and never after it.
   * - ``session_change_mid_drain``
     - A third session appears while the second drains a long backlog and would overfill a line buffer. Its datagrams are dropped and counted in OTHER_SESSION until the drain ends, and it is adopted from its first datagram after that.
   * - ``end_repeat_same_line``, ``end_repeat_other_line``
     - An end-of-session datagram is repeated, on the same line while the first still waits in the line buffer and on the other line. END_OF_SESSION carries the time and line of the datagram that fixed the end, which is the first end on the same line and the repeat on the other line, since nothing waits ahead of it there.
   * - ``leave_register_states``
     - Register accesses in the first cycles after a LEAVE and after the JOIN that follows. STATE and LEAVING hold until the output is empty and the DRAM has answered, IDLE is raised only then, and JOIN is refused while LEAVING is set.
   * - ``equal_stamp_framings``
     - Both lines carry the same datagram over each ordered pair of four framings (none, an 802.1Q tag, one IPv4 option word, a tag with three option words), with a first message of 1 to 24 bytes, and the frames are timed so that the line beats completing the first 16 bytes of the first message come in the same cycle. Line A wins every such pair.
   * - ``first_copy_by_stamp``
     - Both lines carry 300 datagrams at 60 percent duty each, so either line may come first, during a late join with the output at half rate and short stalls. The line whose copy of a datagram's first message came first delivers the whole datagram, by the exact winners of the reference model, and the line counters follow the counter model. Build T has the same test.
   * - ``session_late_first``
     - Three sessions are adopted in turn, then late datagrams of the second and the first session arrive, on one line and on both. Each is dropped and counted in OTHER_SESSION, and none starts a session change, raises SESSION, sets DRAINING or moves EPOCH.
   * - ``leave_wait_live``, ``leave_live``
     - LEAVE in WAIT_LIVE before any datagram, and in LIVE with both lines busy and the output slowed, with a STATUS and an IRQ_STATUS read queued behind it and STATUS polled back to back. STATE keeps its value while LEAVING is set, IDLE is raised only with STATE IDLE once the output is empty and the DRAM has answered, LEAVING clears within 1,040 cycles of the output and the DRAM going idle, and the next join starts at epoch 1 after the leave in WAIT_LIVE.
   * - ``reset_ready_first_cycle``
     - Four resets of different lengths, each released half a cycle after an edge with a register read queued while ``rst_ni`` is low. Both line receivers are ready and the read is taken in the cycle after the third rising edge, and neither in the two cycles before.
   * - ``end_after_spill_loss``
     - The spill ring fills during a slow catch-up and the session ends while it is still full. The LOSS of the dropped run leaves before END_OF_SESSION, which carries E.
   * - ``spill_loss_at_head``
     - The spill ring drops every live message up to the head, and the output reaches the head. The next datagram is lost on both lines and later ones follow. The dropped run ends at the head, so the lost datagram is requested and delivered rather than covered by a LOSS.
   * - ``spill_loss_session_change``
     - As ``spill_loss_at_head``, then a new session starts and goes live. Its datagram at the first sequence of the old session's dropped run is lost on both lines while later ones follow, and it is requested and delivered in the new session.
   * - ``cover_replay_fcs_checksum``
     - A server answers a gap with a frame that fails both its FCS and its UDP checksum. The frame is dropped whole and counted under FAIL_FCS alone, the same server is asked again for the range after the deadline, and nothing is lost.
   * - ``cover_server_3``
     - Servers 0 to 2 stay silent with ATTEMPTS at 1. The gap fails over through the servers in index order to server 3, which answers it and the next gap, with every counter as the counter model gives it. Build T has the same test with logins refused by servers 0 to 2.
   * - ``r5_first_response_lost_lines_1``, ``r5_first_response_lost_lines_2``, ``r5_first_response_lost_server_1``, ``r5_first_response_lost_server_2``, ``r5_first_response_lost_request_1``, ``r5_first_response_lost_request_2``
     - As ``r5_first_response_lost``, with the live lines started one or two cycles later after the JOIN, every server answering one or two cycles later, or the first beat of every request taken one or two cycles late, so that the requests and answers fall on other cycles. Every message is delivered with no LOSS and no failover.
   * - ``refusal_in_flight``
     - A late join behind 512-byte messages, which take 8 hold cells each, with a live feed of 64-byte messages, requests of 64 messages and the first answer datagram lost. Until the first answer the block sizes its requests by the one cell of the live messages, so hold fills with the answers above N and refuses a replay fill inside the range of a request in flight (REPLAY_REFUSALS is not zero). No request asks again for that range before the request's REQUEST_TIMEOUT, and every message is delivered with no LOSS. Build T has the same test.
   * - ``blocked_parts_gap_at_next``
     - A join from 1 with the head at 301, messages of 600 to 1,400 bytes, PACE_BURST 200, PACE_RATE 50, REQUEST_TIMEOUT 20,000 and BACKOFF 1,000. The servers answer after 500 to 1,500 cycles, each datagram a further 0 to 3,000 cycles later, in any order and now and then twice. Hold runs out of cells on answers above N while a gap at N waits. Every message is delivered with no LOSS. Build T has the same test.
   * - ``full_table_spilled_copies``
     - During a slow catch-up line A loses every fourth datagram of the live feed and line B carries all of them 4,000 cycles later, so the gap table fills to its 32 entries, merges gaps and refuses the line A copies that would split an entry. Line B's copies of those sequences then arrive. GAP_MERGES and GAP_SPLITS_REFUSED are not zero, every sequence is delivered once with no LOSS, and every counter follows the counter model.
   * - ``spill_full_session_change``
     - The spill ring is full and the output is held off when the session changes, so the new session's first live messages are dropped. The output goes on from the new SESSION record with a LOSS from the new session's first dropped sequence and delivers the rest.
   * - ``late_first_message_stamp``
     - In LIVE, line A sends a datagram of 150 messages of 1 to 3 bytes and right behind it a datagram whose first message therefore leaves the decoder many cycles after its line beat. Line B carries only the second datagram, with the beat completing the first 16 bytes of its first message from 3 cycles before to 4 cycles after line A's. The winner follows the stamps of the line beats, line A on equal stamps, by the exact winners of the reference model.
   * - ``latency_lagging_copies``
     - Both lines carry 40 datagrams of 1 to 4 messages of 8 to 512 bytes back to back at full rate, with line B 2, 7, 23, 96, 410 and 1,500 cycles behind in turn and the output ready. Line B's copies of datagrams that line A has delivered arrive beside line A's next datagram, and every message meets the live latency target of 10 cycles, with line A's copies the exact winners. Build T has the same test.
   * - ``late_stamp_short_burst``
     - As ``late_first_message_stamp``, with 12, 20, 28 and 36 one-byte messages ahead, so that the first message of the second datagram waits up to 12 cycles in line A's decoder, and line B's beats from one cycle before to three cycles after line A's. Line A wins from equal stamps on, by the exact winners of the reference model. Build T has the same test.
   * - ``retract_both_checksum``
     - In LIVE, both copies of a datagram of one message of 200 to 480 bytes fail their UDP checksum, line B 18 cycles behind line A, in eight rounds. Line B's copy refills the sequence after line A's RETRACT and is still leaving when its own frame fails. Every retract moves ``next`` back within the 4 cycles that ``NextBack`` allows, the message is recovered from replay with no LOSS, and the block is back in LIVE before each round.
   * - ``next_part_first``
     - A late join of 105 messages of 700 bytes, with the answers to the first and third requests lost, the first datagram of the retry of the first lost too, and PACE_OUTSTANDING lowered from 2 to 1. N is asked for again after at most two parts above it, and every message is delivered with no LOSS.
   * - ``retry_next_level_first``
     - Both builds. A late join of 20 messages asked for as 1+20 with PACE_OUTSTANDING 1, PACE_BURST then lowered to 5, and server 0's answers to 1+20 and to its retry 1+5 lost, so a next level over N waits out its backoff while its entry holds the retry work 6 to 20. The next request is the retry of N, sent within 400 cycles after that backoff, and every message is delivered with no LOSS.
   * - ``next_part_first_outstanding_1``
     - Build T. A late join of about 1,100 messages of 100 to 700 bytes, line B 2,498 cycles behind, loss and failed frames on both lines, servers that lose or corrupt some answers, and PACE_OUTSTANDING lowered from 2 to 1 during the catch-up. Every message is delivered with no LOSS, and the output never waits at one sequence longer than a bound made of GAP_WAIT, the skew, REQUEST_TIMEOUT, the backoffs, the round trips and the answers owed on the connection.
   * - ``retract_hold_record``, ``retract_hold_cut``
     - Both builds. The output is held off so that line B's message goes through hold, and line B's frame of one 342-byte message then fails its FCS, or a framing fault cuts the message at 288 bytes. The record from hold ends at the cut with the aborted flag, RETRACT follows it, line A's copy is delivered, and ``NextBack`` holds in every round.
   * - ``retract_behind_hold_record``
     - Build T. A sequence lost on both lines keeps the merge holding while line B's frame of one 342-byte message, cut 300 bytes in, is released and drained from hold as a speculative record. The RETRACT follows the record, line A's copy is delivered and no assertion fires.
   * - ``refusal_inside_flight``
     - Both builds. Hold refuses an answer above N from a request still in flight. The refused sequence is asked for again only after that request has ended, no two requests in flight overlap, and nothing is lost.
   * - ``spared_timeout_hold_full``
     - Build U. In LIVE with 64-byte messages and server 0 alone, N, N + 3 and 60 messages of 1,400 bytes from N + 6 are lost on both lines, and no server sends N or N + 3. The request for the 60 messages is sized by the short messages seen, so hold fills with their answer and refuses the rest (REPLAY_REFUSALS is not zero). While the request at N waits out its BACKOFF, the deadline of the request for N + 3 runs with that refusal held, and its timeout counts no attempt. N + 3 is asked for more than ATTEMPTS times and N exactly ATTEMPTS times, and the only LOSS records are of N and N + 3.
   * - ``reordered_answers_attempts``
     - Both builds. A late join of 600 to 1,400-byte messages with both servers answering every request, each answer datagram delayed by up to 3,000 cycles in shuffled order, ATTEMPTS 3. Every message is delivered with no LOSS and no FAILOVER.
   * - ``split_answers_full_table``
     - Both builds. A late join of 900 messages of 400 bytes, three to a datagram, with both servers answering every request whole in shuffled order and ATTEMPTS 3. The answers stored above N split the catch-up gap until the gap table is full, and later answers inside an entry are dropped as splits while their request is in flight. Every message is delivered with no LOSS, no FAILOVER and no request to server 1.
   * - ``request_full_burst``
     - Both builds. With PACE_RATE 64 the bucket fills to PACE_BURST (TOKENS reads 512) before a late join behind a 1,500-message backlog, and the first request asks for 1+512. Every message is delivered with no LOSS and every counter matches the counter model.
   * - ``leave_during_answers``
     - Both builds. Fourteen rounds of a late join of 32 to 200-byte messages with live traffic and the output ready on 70 percent of cycles, each ended by a LEAVE written 0 to 39 cycles after a replay answer at or above the output ends. Each round reaches IDLE with no record after it, and a last join delivers every message.
   * - ``line_skew_phases_random``
     - Both builds. Both lines carry every datagram with identical framing, line A 1 cycle behind for 12,000 cycles and then at random skews of either sign for about 4,000 cycles each. At the end of each phase LINE_SKEW gives the skew of that phase from the beats of both copies.
   * - ``next_level_own_retry``
     - Build U. A late join behind 600 to 1,400-byte messages with a live feed of 64-byte messages, so the first requests are sized by one cell and overfill hold, with answers 500 to 1,500 cycles late and spread over 3,000 cycles more, GAP_WAIT 1,200 and ATTEMPTS 3. The output never waits at a sequence longer than two requests in flight, the longest backoff, GAP_WAIT + 1,024 and a tick without a request for it, and every message is delivered with no LOSS.
   * - ``full_table_shuffled_answers``
     - Build U. The case of ``next_level_own_retry`` with each answer shuffled, so the gap table fills and refuses splits. No range fails over and no request goes to server 1, since server 0 answers every request, and every message is delivered with no LOSS.
   * - ``shuffled_answers_pace``, ``ordered_answers_pace``
     - Both builds. The catch-up case of the performance targets with 464-byte messages, each answer sent whole in shuffled order or in order. Cut-through comes within 1.1 x backlog / (pace - live) + one round trip of the JOIN.
   * - ``catchup_shuffled_answers``
     - Both builds. A late join behind 2,500 messages of 100 to 1,450 bytes with a full bucket, pace 3 per microsecond, live 1 per microsecond and a 1,200-cycle round trip, each server sending every answer whole in shuffled order. The block reaches cut-through within 1.1 x backlog / (pace - live) plus one round trip (826,200 cycles), counted from the JOIN write to the first record cut through, and delivers every message with no LOSS.
   * - ``next_level_part_attempts``
     - Build U. A late join of 200-byte messages with server 0 dead, ATTEMPTS 4 and PACE_BURST lowered from 20 to 5 after the first request, so the retries of one range go in parts whose counts differ. Every sequence is asked of server 0 four times before it is asked of server 1, and every message is delivered with no LOSS.
   * - ``silent_server_part_at_next``
     - Build U. A late join of 40 messages of 64 bytes with server 0 silent, ATTEMPTS 3 and every request entry holding four messages of the backlog. PACE_BURST is lowered from 4 to 2 after eight requests and to 1 after sixteen, so the part 1+1 at N fails over while its rest 2 stays in the same next level with fewer timeouts and no entry is free. Sequence 1 is asked of server 0 exactly three times and then of server 1, and every message is delivered with no LOSS.
   * - ``retries_timeouts_at_next``
     - Build U. A late join of 64-byte messages in which server 0 withholds sequence 1 from its first two answers. RETRIES counts exactly the requests that ask again for part of an earlier request's range, and every message is delivered with no LOSS.
   * - ``retries_fresh_parts``
     - Build U. A late join of 1,024 messages of 512 bytes at PACE_OUTSTANDING 8 with the first answer datagram of server 0 lost. RETRIES counts only the requests that ask again for part of an earlier request's range.
   * - ``next_deadline_hold_full``
     - Build U. A late join of 512-byte messages asked for in one request whose first answer datagram is lost, so hold fills with the answers above N. The part at N goes again within REQUEST_TIMEOUT, one BACKOFF and a tick of the request's last fill.
   * - ``refmodel_answered_loss``
     - Build U, on the reference model alone. A LOSS after an intact answer of a reliable server counts as answered, a LOSS after answers with a bad UDP checksum does not, and a LOSS of a range never asked of a server is rejected.
   * - ``first_copy_slow_dram``
     - Both builds. A late join of 600 messages with both lines carrying 200 datagrams, line A 900 cycles behind line B, and nothing else impaired but the DRAM. It is ready on 80 percent of cycles outside stalls of 200 cycles, which start with a chance of 1 percent a cycle, so its write channel is ready on about a quarter of the cycles. The DRAM is slower than the feed, so line B's buffer fills and loses frames as Spill ring full gives it. Every message comes from line B's copy, which arrives first, by the exact winners of the reference model, unless line B's frame was lost or its copy reached the merge below the last spilled sequence with no cell in hold (Joining a session). Line B's DROP_BUFFER_FULL lies between the line B frames that delivered none of their own messages and whose missing messages came through replay and from nowhere else, and all the line B frames that delivered none of their own messages. Line A's losses do not show at the ports, so line A's DROP_BUFFER_FULL is bounded by its frames that passed, and each frame it counts may take its duplicates off the counter model's DUPLICATES.
   * - ``first_copy_spill_backpressure``
     - Both builds. The case of ``first_copy_slow_dram`` with stalls of 150 cycles, so that the spill backs up into the line buffers for thousands of cycles without filling them. The DRAM holds back write beats on at least 15,000 cycles, and every message comes from line B's copy by the exact winners of the reference model. DROP_BUFFER_FULL of line B reads zero.
   * - ``line_buffer_full``
     - Both builds. A late join of 600 messages with line A down, so that line B alone carries the feed. The DRAM's write channel is held while line B sends 60 datagrams of four 100 to 400-byte messages, so the spill writer's buffer and then line B's buffer fill and line B loses frames, whose sequences the servers supply. Every line B frame that passed its checks delivers all of its messages or none, at least one delivers none, and line B's DROP_BUFFER_FULL equals the number that delivered none. Line A and replay DROP_BUFFER_FULL read zero, and there is no LOSS.
   * - ``ahead_held_line_buffer``
     - Both builds. While the block is live, line A loses one datagram and goes on with datagrams of four 200-byte messages, while line B runs 8,000 cycles behind and SKEW_WINDOW and GAP_WAIT are 20,000. Only line A's buffer level can release its held AHEAD message. HEAD moves past the gap no earlier than the start of the message that takes the buffer to 768 beats and no later than 64 cycles after its last byte, plus a cycle for each message of the held datagram. The output matches the reference model with exact winners, DROP_BUFFER_FULL reads zero, and there is no request and no LOSS.
   * - ``ahead_held_line_buffer_short``
     - Both builds. The case of ``ahead_held_line_buffer`` with datagrams of fifty 8-byte messages, each taking one beat and one entry of line A's buffer.
   * - ``run_rest_after_resolve``
     - Both builds, nine rounds. While the output is held off, line A carries a datagram of 6 to 8 messages ahead of the 12-message datagram below it, so its first message is held as AHEAD, and line B carries the lower datagram 200 to 300 cycles later, first with a bad UDP checksum and then whole. Line B's second frame resolves while its messages still wait in its line buffer and line A shows its earlier copy behind a full claim queue. Every message of the round leaves once the output is let go, the lower datagram's last message leaves hold from line B without the speculative flag, and there is no LOSS.
   * - ``connection_fails_after_whole_data``
     - Build T. The engine fails the connection in the cycle in which it hands over the last byte of a Data message of 13 messages in one beat with four bytes of the next, three times. Each such Data message arrived whole, so it counts as a replay frame and its messages are used, no later request asks for them again, and only the next Data message is cut short.
   * - ``connection_fails_request_offered``
     - Build T. The connection fails while a Request waits at the engine's port with Data still owed. The close withdraws the Request, which never reaches the server, and REQUESTS counts exactly the requests that the server received whole.
   * - ``run_parts_at_reach``
     - Both builds. 1,400-byte messages with line B bringing the messages at N two at a time, a full gap table and later parts dropped as splits, so that the request entries hold many small parts of one gap as requests and next levels. No two entries overlap (``OneOwner``) and every message comes out with no LOSS. The case was drawn from a ``OneOwner`` failure of ``random_all`` in build T on seed 32, which this test does not reach.
   * - ``random_answer_faults``
     - Build T. The random test of 200 datagrams on seed 12 with only the servers' answer faults and the pace and stalls of the TCP engine. Every message is delivered, and a LOSS is accepted only where no server that answers every request is left with attempts.
   * - ``random_all_short``
     - Build T. The random test with every fault on seed 41, cut to its first 125 datagrams and with the DRAM always ready, so that the connection to server 2 drops inside a Data message. The block reconnects and delivers every message.
   * - ``ordered_answers_large``
     - Both builds. The catch-up case of the performance targets with 482-byte messages, three to a datagram, two servers answering every request in order 20 us after it, TICK_CYCLES 600, PACE_RATE 6, PACE_BURST 512 and PACE_OUTSTANDING 8. Cut-through comes within 1.1 x backlog / (pace - live) + one round trip (1,662,000 cycles) of the JOIN.
   * - ``catchup_hold_full``
     - Both builds. A late join behind 500 messages of 32 to 200 bytes while live datagrams of 2 to 6 messages every 150 to 300 cycles fill hold, PACE_RATE 60, servers answering in order 20,000 cycles after each request, and DRAM write and read errors. The block reaches LIVE within the catch-up formula for these numbers plus a round trip for every PACE_OUTSTANDING DRAM error responses (and in build T one for the login), and delivers every message.
   * - ``next_level_two_owners``
     - Both builds. A late join of 12 short messages with sequence 1 withheld by every server and a full gap table, so that one entry's next level 2 to 3 and another entry's next level 4 to 6 stand side by side, and the part 7+2 of the first entry times out with no attempt and the count of its level. No two entries may hold overlapping ranges (``OneOwner``), no request may overlap one in flight, and every message but the withheld one comes out.
   * - ``latency_close_lines``
     - Both builds. Both lines carry every datagram of 4 to 30 messages of 8 to 40 bytes, with 1 to 24 idle cycles between datagrams, both lines at 65 percent duty, half of the frames of each line with an 802.1Q tag and 30 percent with IPv4 options, drawn apart for each line, and line B 1 to 5 cycles behind line A. Every message reaches the output within 10 cycles of the beat holding its last byte, apart from the wait behind a predecessor whose delivered copy is still arriving.
   * - ``line_skew_phases``
     - Both builds. Both lines carry every datagram of 1 to 4 messages, one every 150 to 300 cycles, with the same framing at full rate. Line A runs 1 cycle behind line B, then the lines run 2, -2, 3, -3, 5, -5, 9, -9, 20 and -40 cycles apart for about 4,000 cycles each, and last side by side. LINE_SKEW read at the end of each phase gives that phase's skew, with VALID set and LATE_B set while line B is the later line or the lines are side by side, and every message is delivered.

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Case
     - Test
     - Expected result
   * - The first live datagram is a heartbeat
     - ``first_heartbeat``
     - The head is learned from it and the backlog below it is replayed.
   * - A replay response overlaps the live head
     - ``replay_overlaps_head``
     - Servers answer 400 messages too many. No message comes from replay before the lines could have delivered it.
   * - The session changes mid-recovery
     - ``session_change_recovery``
     - Old epoch ends with its stored messages and LOSS records, then one SESSION from sequence 1.
   * - A retract for a range the other line already delivered
     - ``retract_other_delivered``
     - Only the sequences the failed frame sent itself are retracted, refilled from the other line, with no request.
   * - A server dies mid-request
     - ``server_dies``
     - FAILOVER is raised, the next server gets requests for exactly the unfilled range, and nothing is lost.

Design review rows
------------------

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Row
     - Test
     - Check
   * - R1
     - ``r1_stall_full_frames``
     - After an output stall and full-size frames, every message is within 10 cycles once the hold has drained.
   * - R2
     - ``r2_same_cycle_fcs``
     - Zero, one and two cycles of skew with an FCS error on line A: no request, and the committed copies come from line B.
   * - R3
     - ``r3_low_rate_switchover``
     - Late join at 1 message per microsecond reaches LIVE with no output stall over 2,000 cycles while a message waits.
   * - R4
     - ``r4_double_loss_catchup``
     - A loss on both lines during catch-up is requested and recovered, with no LOSS.
   * - R5
     - ``r5_first_response_lost``
     - 512-byte messages with the first response datagram lost: no LOSS and no failover.
   * - R6
     - ``r6_session_change_skew``
     - Session change with line B 1 us behind: one new SESSION, and the old tail from line B is delivered.
   * - R7
     - ``r7_stall_during_gap``
     - Output held off for eight request timeouts during a recovery: no LOSS and no failover.
   * - R8
     - ``r8_late_fill_fcs``, ``r8_replay_overrun``
     - A late line's fill frame fails while holding, and replay datagrams overrun their length: no duplicate, no lost sequence.
   * - R9
     - ``r9_partial_then_dead``
     - Out-of-order partial answers and then a dead server at PACE_OUTSTANDING 2. Requests surely in flight never exceed the limit.
   * - R10
     - ``r10_skew_loss_latency``
     - 8-byte messages, line B 10 cycles behind, line A loses a frame: every message within 10 cycles.
   * - R11
     - ``latency_line_a``, ``latency_line_b``
     - Latency over every payload offset, with and without 802.1Q and with 0 to 10 option words, and over message end positions.
   * - R12
     - ``r12_skew_small_messages``
     - 8 and 17-byte messages at full line rate with line B 1,000 cycles behind and line A losing frames: no request and no loss.
   * - R13
     - build T testbench
     - Gap request target in build T. It does not apply to build U.
   * - R14
     - ``r14_request_sizes``
     - A 290-message gap with 100 tokens: the first request asks for 100, the next follows the next tick.

The second review added six cases, each with its own test.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Case
     - Test
     - Check
   * - 1
     - ``rv2_corrupt_seq``
     - Sequence bit 40 flipped under a bad FCS: no request, no LOSS, the feed continues.
   * - 2
     - ``rv2_lost_replay_512``
     - 512-byte messages, the response datagram with the first two messages lost: recovery completes.
   * - 3
     - ``rv2_spec_fill_hold``
     - A late fill at N in a failing frame with stored messages behind it: nothing else leaves before its RETRACT, and the output does not hang.
   * - 4
     - ``rv2_corrupt_session``
     - Session bit flipped under a bad FCS at the join and later, with line B down: one SESSION, no session change.
   * - 5
     - ``rv2_session_change_drain``
     - A new session starting at sequence 41 while the old one drains from the spill: both are complete.
   * - 6
     - ``rv2_full_table_loss``
     - 33 single losses with every server silent: LOSS covers exactly the 33 sequences and the messages held inside merged gaps are delivered.

Random tests
------------

``random`` runs on seeds 1 to 4, ``random_reset`` on seeds 5 and 6 and ``random_all`` on seeds 7 to 9, each from random initial state. They join late with a random backlog and use every line fault above at a few per thousand, a random 802.1Q tag and random IPv4 options on each line, line B skew up to 800 cycles, random duty on each line, output back-pressure with stalls of up to 3,000 cycles, DRAM back-pressure and stalls, and servers that drop, repeat and shuffle datagrams and send some with a bad FCS or UDP checksum. ``random_reset`` also resets the block twice under traffic and joins again. ``random_all`` turns every fault on together: datagrams lost on both lines at once (15 per thousand), more loss, reordering and duplicates on each line, line B 400 to 1,100 cycles behind, heavier output back-pressure, three servers of which one dies after a few answers and one stays silent. It expects no LOSS, since one server stays reliable. ``random_first_answer_lost`` on seed 1, in both builds, joins late with a backlog of 2,000 to 4,000 64-byte messages at PACE_OUTSTANDING 8 and PACE_BURST 512, while every server leaves out the first datagram of each answer (once for each sequence) and the lines lose a few datagrams. Every message is delivered with no LOSS. ``random_live`` on seed 10 joins at the live head, reaches LIVE and then runs random faults there, datagrams lost on both lines among them, and checks that messages are cut through under the faults, that every lost datagram comes back from replay without a LOSS, and that the block returns to LIVE once the faults stop.

``reduce_search`` and ``reduce_search_all`` (both builds, outside the suites) run the random test and ``random_all`` with the faults that plusargs name left out, while every random draw is still made, so that a failing seed can be cut down to the fault that matters. They check the same as the random tests.

At the end of every random test of both builds, once the lines have gone quiet and two passes over the counters 1,000 cycles apart agree, every counter is compared with the counter model, which counts from the last reset. Run a test with ``+counter_trace=ADDRESS`` (in hexadecimal) to print each change of one counter with the frames that ended just before it. The receiver counters other than DUPLICATES and DROP_BUFFER_FULL, and LOSSES, LOST_MESSAGES, SPILL_DROPS, RETRACTS, REQUESTS, GAP_MERGES, GAP_SPLITS_REFUSED, DRAM_ERRORS and SESSION_CHANGES must match exactly. The counters below depend on timing that the model does not follow, so each is checked against bounds instead.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Counter
     - Bounds
     - Reason
   * - DUPLICATES of line A and line B
     - From the model's count without the messages of failed line frames, and without the duplicates of as many passed frames as DROP_BUFFER_FULL of the line reads, taken from those with the most, to the model's count with them.
     - A message of a failed frame is counted only if it was classified before its frame ended, which depends on waits that the model does not follow. A frame that its line buffer lost is not classified.
   * - DROP_BUFFER_FULL of line A and line B
     - From the line's frames whose first copy lost to a later copy, which the reference model notes only where the test checks the exact winners, to the line's frames that passed every check. Zero in a test that does not let the line buffers fill.
     - The ports do not show which frames a full line buffer lost, and the fill of the buffers depends on the output and DRAM stalls, which the model does not follow.
   * - DUPLICATES of replay
     - From the model's count without the copies in build U answers that may have found the release buffer full to the model's count. An answer may have found it full when the answers that ended in the 3,000 cycles up to it need more than 256 beats or number 16 or more.
     - An answer that finds no room is refused whole, and how fast the block takes replay depends on the output and hold, which the model does not follow.
   * - GAPS_OPENED
     - From the runs of sequences that no good line frame carried, plus one for the backlog, to that figure plus the line frames, the messages of failed line frames and the replay messages not delivered.
     - A gap listed for a while behind a reordered, late or failed frame, or listed again after a failed fill or a refusal, also counts.
   * - FRAMES_FAILED
     - From the failed line frames that carried a sequence no other copy carried, leaving out frames whose sequence field was hit, to every failed line frame plus DROP_BUFFER_FULL of both lines.
     - Whether a failed frame claimed before the other line's copy depends on the skew window and on waits behind an open frame. The specification does not say whether a message whose sequence lies far above the head is released.
   * - RETRIES
     - From the requests that moved to another server to the requests that overlap an earlier request since the reset.
     - A sequence listed again after a refusal is asked for again without a timeout.
   * - TIMEOUTS
     - From zero to the requests with a sequence whose delivered copy had not arrived 2,400 cycles (twice the reset SKEW_WINDOW) before their first deadline. In build T, from zero to every request.
     - Deadlines stop while the block refuses replay or the output stalls, and a range filled during its backoff is not asked for again. In build T a failed connection times out every request on it.
   * - FAILOVERS
     - From one, if any request moved to another server, to the number of such requests.
     - The parts of one range may move together.
   * - REPLAY_DROPS
     - From the replay copies of sequences that an earlier copy claimed, less those in answers that may have found the release buffer full, to every replay message not delivered.
     - A replay message that hold had no cell for, or whose answer found the release buffer full, is counted under REPLAY_REFUSALS instead.
   * - REPLAY_REFUSALS
     - From the messages of answers too large for the release buffer to that figure plus the replay messages not delivered whose sequence no earlier copy had claimed, and those in answers that may have found the release buffer full.
     - Hold and the release buffer run out of room only under a load that the model does not follow.

Every test also checks the request stream: each request is a 62-byte frame in eight beats with correct checksums and addresses, asks for 1 to PACE_BURST messages, never overdraws a shadow of the token bucket by more than one tick, and never makes more requests surely in flight than PACE_OUTSTANDING. A request counts as surely in flight when it was sent less than REQUEST_TIMEOUT cycles before, after the last reset, join or leave, for the same session, and nothing of its range has arrived since. No request asks again for a sequence that a request of less than REQUEST_TIMEOUT cycles before (less 32 cycles for the lag between taking a request and sending its frame) still covers, after the last reset, join or leave, for the same session, when no copy of that sequence has arrived since. In build T a request whose connection has ended since does not count.

Protocol model cases
--------------------

Each counterexample of the protocol models has a directed test named after it. Where a case turns on the cycle in which two events meet, the test sweeps the offset between them. Both lines then run at full duty, so a beat index maps to a fixed cycle, and Ethernet padding after the UDP datagram moves a frame's tlast, and so its result, behind its last message.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Check
   * - ``m1_corrupt_ahead_undo``
     - Line B delivers N, then line A's copy with its sequence field hit to N + 5 claims AHEAD and fails. No request, no LOSS, and N + 1 onward is delivered.
   * - ``m2_fill_under_failed_ahead``
     - Line B's N + 1 fills the gap that line A's open frame, its field hit to N + 5, listed. N + 1 is sent once, with no request and no LOSS.
   * - ``m3_no_request_while_open``
     - GAP_WAIT is zero and line A's open frame, hit to N + 5, lists N + 1 to N + 4. No request is ever sent.
   * - ``m4_join_on_failed_frame``
     - The first datagram after a join fails with its field hit, and line B lost it. SESSION carries the join's first sequence, and only the lost datagram is requested.
   * - ``m5_timeout_with_hold_full``
     - A late join of 512-byte messages with a burst of 512, and the response datagram carrying N lost. The request covering N is sent again although hold is full, and nothing is lost.
   * - ``m6_store_waits_for_run``
     - Line B fails N and passes N + 1, and line A carries N in a frame whose result is late, first passing and then failing. The reference model checks that nothing leaves inside the run, and no request is sent when A's frame passes.
   * - ``m7_undo_in_full_table``
     - A full gap table of 32 single losses with every server silent, then line A frames hit to N + 5 that fail. LOSS covers exactly the 32 losses.
   * - ``m8_wait_before_other_line``
     - N + 1 lost on both lines, line A's N + 2 waits in the skew window while line B delivers N + 3. The output is in order with no LOSS.
   * - ``p1_copy_at_loss``
     - With ATTEMPTS at 1 and one server, the server answers from 48 cycles before to 8 cycles after the request timeout. The output carries the copy or LOSS, never both.
   * - ``p2_copy_at_undo``
     - Line B skips N and its failing frame claims N + 1. Line A's N is swept from 6 cycles before to 12 cycles after B's tlast. No request and no LOSS.
   * - ``p3_message_at_commit``
     - Line B's frame ends with an 8-byte message and 0 to 12 beats of padding. Every run is resolved, with no request.
   * - ``p4_fill_at_loss``
     - Line A is down, line B skips N, every server is silent, and line A's failing copy of N is swept around the loss declaration. LOSS N is sent once and the output goes on.
   * - ``p5_same_cycle_pending``
     - Line A's failing frame and line B's short passing frame present N from 4 cycles before to 6 cycles after each other. No request and no LOSS.
   * - ``p6_back_to_back_new``
     - Runs of 8 to 16-byte messages on the leading line, line B leading and then line A. No request and no LOSS.
   * - ``p7_same_cycle_copies``
     - Identical frames on both lines in the same cycles. Each sequence is sent once, with no request.

Build T
-------

The testbench of build T (``dv/top_t``) shares the models, the reference model and the register master with build U through ``dv/models/gfh_top_common.svh``, and puts a behavioural TCP engine in front of the replay servers. The engine has a receive window, back-pressure, open, close and status, delivers the byte streams in arbitrary beat splits, and can refuse a login, stay silent, or drop a connection as FAILED or CLOSED inside a message. A passive monitor parses both TCP byte streams from the ports alone.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``reset_only``, ``reset_first_cycle``, ``reset_mid_traffic``
     - As in build U. After a reset in mid-traffic the block closes the engine's connection before it opens its own and discards what arrives meanwhile.
   * - ``live_basic``, ``join_backlog``, ``catchup``
     - Join at the head, late join with the backlog over the replay session, and the catch-up target.
   * - ``gap_request``
     - The gap-request target with the session logged in since the join (R13).
   * - ``r7_stall_during_gap``
     - A long output stall during a gap recovery closes the receive window with no loss and no failover (R7).
   * - ``server_dies``, ``logout_at_failover``
     - A server that goes silent mid-request. The client logs out and closes, connects to the next server, and everything is recovered there.
   * - ``connection_drop``, ``connection_closed``
     - The engine drops the connection inside a Data message. The block reconnects to the same server and re-sends exactly the unfilled parts in order.
   * - ``server_end_of_session``, ``server_unknown_type``
     - A server message that ends the session or has an unknown type fails the connection.
   * - ``login_refused``, ``login_timeout``, ``login_wrong_session``, ``login_refused_then_drop``
     - Login refused, unanswered, or accepted for another session, and a drop on the next server after a refused login.
   * - ``session_change_recovery``
     - The session changes in mid-recovery. The client logs out, closes, and logs in again with the new session.
   * - ``leave_mid_catchup``, ``end_of_session``
     - Logout and close at a leave and at the end of the session, with nothing after them.
   * - ``reply_split_offsets``
     - Server messages start at every lane of a stream beat, and beats end after every byte of a Data message's length, type and house header.
   * - ``reg_restart_status``, ``reg_counters_replay``, ``reg_counters_connection``, ``reg_counters_failover``
     - The restart example read over AXI4-Lite, the replay block's counters of Data messages, TIMEOUTS once for each request in flight on a failed or closed connection, and FAILOVERS as moves of the connection with REPLAY_DOWN, each against the counter model.
   * - ``drain``, ``latency_line_a``
     - The drain and live latency targets in build T.
   * - ``server_length_misfit``, ``data_before_login``
     - A server message whose length does not fit its type fails the connection, which is closed at once without Logout. Data between Login and Login accepted is skipped and the connection stays up.
   * - ``random``, ``random_reset``, ``random_all``
     - Random traffic over a session split at random bytes, with the faults of the build U random tests.
   * - ``random_first_answer_lost``, ``refusal_in_flight``, ``blocked_parts_gap_at_next``
     - As in build U, with the answers over the replay session.
   * - ``end_repeat_same_line``, ``end_repeat_other_line``, ``leave_register_states``, ``leave_wait_live``, ``leave_live``, ``session_change_mid_drain``, ``session_late_first``, ``equal_stamp_framings``, ``reset_ready_first_cycle``
     - As in build U.

Performance targets
-------------------

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Target
     - Test
     - Measurement
   * - Live latency
     - ``latency_line_a``, ``latency_line_b``
     - From the line beat holding a message's last byte (of the delivered copy, or the predecessor's if later) to the output beat holding it becoming valid, at most 10 cycles, over 8 to 512-byte messages.
   * - Gap request
     - ``gap_request``, ``gap_request_lagging``
     - From the line beat holding the first byte of the first message beyond the gap to the first request beat taken, at most GAP_WAIT + 16 cycles, once with both lines past the gap and once with line B 3,000 cycles behind.
   * - Catch-up
     - ``catchup``
     - From the cycle the register port takes the JOIN write to the cycle the first message cut through after the switchover is valid on the output, for a 10,000-message backlog, live 2/us, pace 6/us and a 20 us round trip, at most 1,662,000 cycles (2,770 us). LIVE_SINCE less JOIN_TIME must agree with it within 32 cycles.
   * - Drain
     - ``drain``
     - Share of cycles with a valid output beat while 64-byte live messages drain from the spill with more than 300 messages behind them, at least 90% with a 120-cycle DRAM and the output ready.

Formal
------

``make formal`` proves the properties below with SymbiYosys at the formal sizes of ``gfh_pkg`` (``GFH_FORMAL``: 8-bit sequences and arrival stamps, 3 gap entries, 2 requests outstanding, a hold window of 8 and 2 servers). Each property is proved on the smallest unit that holds its state. The behaviour of the unit's neighbours is written as assumptions, and the second table gives where each assumption is asserted, in the top-level testbenches or in a neighbour's own checks, or that it is not. A proof starts in the reset state: every register with a reset starts in its reset value and every other register starts unknown. The target prints one line per property and fails on a failed, undecided or timed-out proof. Each proof has a limit of 600 s, and the proof of property 4 has 1,200 s. The proof of property 2 took 523 s of its limit on a machine with a load average of about 30 on 8 cores, and the proof of property 4 took past 600 s beside the tests of CI and about 200 s alone on a quiet 8-core machine.

The proofs read Yosys's ``read_slang``, which takes immediate assertions only, so each property is written as immediate assertions over auxiliary state in a harness in ``dv/formal``. Every property is written again as concurrent assertions in ``dv/sva`` (``gfh_sva_order`` at the output of ``gfh_core``, ``gfh_sva_once`` in ``gfh_seq``, ``gfh_sva_pacing`` in ``gfh_rcv``, ``gfh_sva_offer`` in ``gfh_arb_seq`` and ``gfh_sva_switch`` in ``gfh_merge``), and so are the environment assumptions of properties 1, 2 and 4 (``gfh_sva_merge_env`` at the ports of ``gfh_merge``, the rest in ``gfh_sva_once`` and ``gfh_sva_offer``). They are bound into the units, so they run in every top-level test of ``make test`` in both builds.

.. list-table::
   :header-rows: 1
   :widths: 22 14 34 18 12

   * - Property
     - Units
     - What is proved
     - Engine, depth and time
     - Status
   * - 1. Output order
     - ``gfh_merge``
     - From the first SESSION record after a join, every MESSAGE, LOSS and END_OF_SESSION record starts at N. N is set by SESSION and RETRACT and moves past each MESSAGE and LOSS. A record keeps its kind to its last beat.
     - k-induction (smtbmc, yices) at depth 12, 15 to 120 s
     - fails, counterexample at step 9 (see below)
   * - 2. Delivered once or dropped as a copy
     - ``gfh_seq``
     - For one sequence that the solver picks: it is never claimed (NEW, AHEAD or FILL) twice in an epoch, unless a failed frame gave the first claim back or the gap table lists it again, and two ports never claim it in one cycle. A copy of it that is dropped as a DUPLICATE, or skipped with a committed frame, inside the sequence window, at or above next, at or above the first sequence of the join, below the head and not stepped over as lost, has been claimed.
     - k-induction (smtbmc, bitwuzla) at depth 6, 272 to 448 s
     - passes
   * - 3. Request pacing
     - ``gfh_rcv``
     - Every request count is at least 1, at most PACE_BURST and at most the tokens of a bucket counted as the specification defines it (empty at reset, PACE_RATE tokens at each tick, capped at PACE_BURST, debited as the request is taken). Ticks come exactly TICK_CYCLES apart. Requests in flight never exceed PACE_OUTSTANDING, and each request is sent with fewer in flight.
     - k-induction (smtbmc, yices) at depth 6 for the bucket and ticks, abc pdr for the requests in flight, 36 s
     - passes
   * - 4. Gap request bound
     - ``gfh_seq_offer``, then ``gfh_seq`` with it
     - On ``gfh_seq`` with the offer unit, a gap that is listed, not speculative, not requested, starts inside the request window and is at least GAP_WAIT old is offered to the recovery engine within 8 cycles, while messages, relists and trims edit the table as they may. The count is kept for the gap that holds a sequence the solver picks. It runs in each cycle the gap is due, except while an offer waits for the engine or a lower gap is marked ahead of it. On ``gfh_seq_offer`` alone, with the gap table written as assumptions and kept quiet, a due entry is offered within 4 cycles.
     - k-induction (smtbmc, yices) at depth 10 for ``gfh_seq_offer``, 2 to 4 s. Bounded check (smtbmc, yices) of 11 cycles from reset for ``gfh_seq``, 137 s
     - passes, on ``gfh_seq`` for 11 cycles from reset (see below)
   * - 5. Switch to cut-through
     - ``gfh_merge``
     - The merge enters cut-through only from holding, in the cycle it starts the live message at N, with no gap listed, hold empty and no message left in the spill ring by the merge's own count. That message is the next record on the output.
     - abc pdr, 11 s
     - passes

``gfh_rcv`` does not elaborate with 8-bit sequences, since it compares 32-bit offsets, so property 3 is proved at the full sequence width with two request entries, a hold window of 8 and 15 hold cells. The bucket and tick proof needs helper assertions that tie the auxiliary bucket and tick counter to the unit's own ``tokens_q``, ``debit_q``, ``tick_count_q`` and issue pipeline. They are proved with the property, so they add nothing to what is assumed. Property 5 counts the spill ring as drained by the merge's own count of the messages it wrote there (``spill_held_q``), because ``gfh_spill`` counts a message some cycles after the merge writes it. The relation between the two counts is not proved.

Property 1 fails. The bounded part of the k-induction finds a trace from reset in 9 cycles that keeps every assumption below. The design loses a LOSS record when next is stepped over a missing sequence onto the end E of the session:

1. You join, and the SESSION record and the first MESSAGE records leave. Call the sequence N stands at then M.
2. END_OF_SESSION with sequence E = M + 1 is taken. The spill ring reports a dropped run that starts below next, and hold is not empty, so the record unit steps next over the missing M and keeps it as a run to report (``run_q``).
3. In the next cycle next equals E. The head position is recomputed a cycle after each step of next, so ``at_head_i`` is low, no flush condition holds, and END_OF_SESSION is due at once.

The specification (Special cases, End of session) sends END_OF_SESSION only once every sequence below E has been delivered or reported lost, and gives it ``seq`` equal to N. It therefore expects a LOSS record for M and then END_OF_SESSION with ``seq`` M + 1. The merge sends END_OF_SESSION M + 1 while N is M, and the LOSS record is never sent because the merge stops after END_OF_SESSION. ``gfh_merge_record`` offers END_OF_SESSION while a run is still held, so a run open at E has to be flushed first.

The other assertions of the harness tie N to the merge's own state, so that the induction can use them. N after the record of the cycle equals ``next_q``. Exceptions are made for a SESSION record still waiting, a RETRACT still waiting and a run of skipped sequences (``run_first_q`` to ``run_last_q``). The harness also checks that the halves kept beside each sequence (``next_hi_plus_q`` and the rest) follow it, and the bookkeeping of a join or change up to its SESSION record. All of them hold in the cycles before the failure. With END_OF_SESSION left out of the environment, a bounded check of 12 cycles finds a second case at step 10. A run is held, and the head moves back to next inside a pending loss range, so the flush of the run and the jump over the range come in the same cycle. The LOSS record then runs to the end of the range (``range_last`` follows the jump), but next is not moved (``jump_o`` is low while a run is flushed), so the sequences above next are reported again. Whether the head can move back that far is not established. The same check finds a planted fault (the live cut-through compares only the lowest bit of the sequence with next) at step 4, on the output check itself. The induction step does not close at depth 6 even then, because its traces still start from states that no assertion of the harness excludes, such as a message or a skipped run open at a join. Property 1 is therefore not proved for the other records either.

Property 2 is checked on ``gfh_seq``, which holds the head, the gap table and the open frame and so decides every claim and every drop. That a claimed message then leaves the merge once is the order of property 1. The harness watches one sequence. A second claim is allowed while the gap table still lists the sequence (a refused split or a merge of a full table), because the stores then drop the second copy. A relist after a store refused the message ends the claim once the table lists the sequence again, and until then a copy may be dropped. In simulation ``gfh_sva_once`` applies the same two checks to every sequence.

Next is constrained as the merge moves it (Ordering guarantees). It passes a sequence only forward, and it moves back only in the cycle after a join or change, to the first sequence of the new epoch, or for the RETRACT of a failed frame. A retract comes at most 4 cycles after the sequencer decides the failure, once for each failure, and moves next back only over sequences that the failed frame had claimed. The bound matters because the gap table trims below next: from the fifth cycle after a failure the table may read next again, and a trim with next still above the frame's runs would remove the runs it has just listed again. In every top-level run the retract comes 3 cycles after the failure. Without the rule for next, the harness admits a drop of 0x12 after next has passed it without a claim and returned to 0x10 without a retract, which the merge never does. The other rules are that nothing comes before the first join, that a relist lies below the head and that no sequence is zero. ``gfh_sva_once`` asserts each of them in every top-level test of both builds (see the assumption table).

The harness asserts invariants of the reachable states, which the induction may then rely on. Before the first join the unit is idle. A claim lies below the head, and below the head to which the open frame returns unless the frame made it. A claim of the open frame lies in one of its fill runs, or at or above the point to which a failure would return the head. The runs, the table entries and the range under undo are well formed and stay clear of zero and the top. Entries are ordered and below the head, except those above the bound of a pending cut, those a join is about to clear, and a merged entry that may overlap the next one until the merge repeats. A near-entry step holds a full table and a range that touches no entry, and knows the entries below it. A trim reads a next that is not above the current one, and a retract window lies inside an undo. Above all, an unclaimed sequence at or above next and the first sequence wanted and below the head is listed, or lies in the run being listed again or in a run still to come.

The proof also needs a rule about the line that holds the open frame. That line may ask about a message or heartbeat without the speculative mark before it resolves the frame. This happens when the frame passes before the answer that opened it has come back to the line, which then presents the frame's next messages as resolved (for example line B asked about 1,720 to 1,721 with its frame open and the head at 1,726, in the build U random reset test on seed 6). A line presents only the open frame's messages until it resolves it, and a message of a failed frame is never presented, so such a frame has passed and the line resolves it with a commit. The rule is therefore that once the line with the open frame has asked without the speculative mark, it does not fail that frame. The invariants about the head to which a failure returns are asserted only while this has not happened, because a heartbeat of that line without the mark raises the return point one above its own sequence, which is above the head. With the rule, k-induction at depth 6 proves the property and every invariant. The depth of 6 spans the pipeline of the gap table (compare, select, apply) and the compare and decision stages of the unit, whose registers the invariants do not describe. The invariants name registers of ``gfh_seq`` and its table steps: ``head_q``, ``open_valid_q``, ``open_line_q``, ``open_low_q``, ``open_head_q``, ``open_top_q``, ``runs_q``, ``run_count_q``, ``run_next_q``, ``held_q``, ``kill_q``, ``query_q``, ``table_gaps``, ``table_count``, ``table_busy``, ``fail``, ``commit`` and ``relist``, and in ``u_table.u_steps`` ``step_q`` (by its encoding), ``operand_a_q`` to ``operand_d_q``, ``range_first_q``, ``range_last_q``, ``runs_q``, ``run_at_q``, ``runs_left_q``, ``cut_q``, ``bound_q`` and the ``near_`` registers. A change to those registers or to the step encoding needs the harness to follow.

The offer unit judges every entry from the table as it stood a cycle earlier: listed, not speculative, not requested, inside the window and old enough. It keeps these verdicts in step with the table. For the edit of each cycle the table reports the entries that move down (a removal below them), the entries that move up (an insertion below them, or the upper part of a split, which keeps the age of the entry it comes from) and the entries it renews. The renewed entries are a new entry, one rewritten whole, aged afresh or tagged speculative, one cut off or cleared, and the entry marked in that cycle. The offer unit shifts its verdicts in the same way and drops the renewed ones, so its pick always names an entry of the current table. The table marks the asked entry in the same cycle as any other edit, unless that edit removes or renews it, and hands back the bounds the entry has after the edit, which become the offer. A due gap therefore keeps its verdict while fills, trims, splits and merges go on around it or narrow it. An entry that is due only because both lines are past it or the other line is down still waits for three cycles without an edit, because the past bits come a cycle after the entries.

On ``gfh_seq_offer`` the count starts in the first cycle an entry is due and stops while an offer waits for ``gfh_rcv``. With a quiet table the unit offers a due entry within 4 cycles. A bound of 3 is refuted from reset, where the unit treats its first cycles as a join.

On ``gfh_seq`` the check watches one sequence, which the solver picks, and counts the cycles in which the gap holding it is due. The count pauses while an offer waits for ``gfh_rcv``, because its token, free entry and replay port are conditions of the bound in the specification, and while a gap below the watched one is marked, because gaps are requested lowest sequence first. It starts again only once the gap is no longer due. With the engine ready and no other gap due below, which are the conditions of the specification, nothing pauses the count, so the check bounds every cycle from the gap falling due to its mark. The 8 cycles are the part of the 16 cycles past GAP_WAIT that ``gfh_seq`` spends. They cover the window bit, which follows next two cycles late, the two cycles in which the offer unit judges an entry, a pick refused because the same cycle removes it, and a relist merged into the gap, which renews it. A bound of 7 is refuted at step 10. The rest of the 16 cycles covers the arrival stamp, ``gfh_rcv`` and the replay port, which ``gap_request`` and ``gap_request_lagging`` measure end to end.

The check on ``gfh_seq`` leaves out joins and failed frames, keeps next at or below the head and never moves it back, gives every message a stamp from the past and relists only ranges from next to below the head. It is a bounded check of 11 cycles from reset, not a proof for every state. A check of 12 cycles runs past the 600-second limit of the target on a loaded machine, and a k-induction of the check at depth 12 fails from states that no run reaches: the middle of a relist whose working registers no assertion of the harness describes, as for property 2, or a count held over an offer wait. The invariants of the table that the proof of property 2 asserts do not carry over as they stand. This check starts from reset without a join, so the head and next start at 0 and a relist may start at 0. The relist step then takes 255 as the sequence below the range, and a relist of 0 to 75 inside the listed entry 0 to 78 inserts a second entry 0 to 75 above the entry 80 to 125, at step 7 from reset. Sequences start at 1, so the block never relists from 0. With those invariants the induction step at depth 12 still fails on a trace in which a relist every four cycles merges into the due gap and renews it, so the offer unit drops its verdict and the table refuses a mark in the cycle of such an edit, while the count carries 4 cycles from before an offer wait. Whether a run from reset reaches that trace is not known, because it needs about 20 cycles, and the offer unit would need invariants that tie its verdicts to the table and the count to its verdicts. The 11 cycles still reach the case the check is for. A message may carry an arrival stamp from the past and GAP_WAIT is free, so a gap can be due from the second cycle, and the whole bound of 8 cycles then fits with the table edited in every cycle of it. The verdict on an entry depends only on the table and the edits of the last two cycles, so a late mark needs no longer history. Cases that need a longer lead, such as a relist of 13 table steps that ends while a gap is due, are not reached. A check of 14 cycles takes about 1,300 s, beyond the limit of the target, and fails at step 12. There gaps 6 and 10 lie below the watched gap, 12 to 138, and are due as well. Each is picked first and filled by a message in the cycle of its mark, so the table refuses the mark. The window bits, which follow next two cycles late while next moves from 3 to 138, hold back the verdict on the watched gap further, and it is marked only in the ninth counted cycle. The count pauses for a lower gap only once that gap is marked, while the specification bounds the request only when no other gap is due below, so the trace lies outside the bound of the specification. It shows, however, that 11 cycles do not cover every case that the count admits. A table that refuses a mark in every cycle with another edit, as the design did before, fails the check at step 10, with messages editing the table in five cycles in a row. The unit test ``offer under fills`` of ``gfh_seq`` also offers a due gap in time while replay fills another gap at every chance.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Assumption
     - Property
     - Where it is asserted
   * - The pacing registers do not change after the first cycle.
     - 3
     - A condition of the proof. ``gfh_sva_pacing`` checks the same rules in simulation and skips a request decided within 31 cycles of a write to a pacing register, which the old values govern.
   * - The live stream carries line messages only, with ``flags.stored`` clear.
     - 5
     - ``LiveFromLines`` in ``gfh_sva_switch``, bound into ``gfh_merge``.
   * - An offered live beat or frame event stays, unchanged, until it is taken.
     - 1
     - ``live_stable`` and ``frame_stable`` in ``gfh_merge``.
   * - An offered session event or loss range stays, unchanged, until it is taken, except that a leave withdraws either and a join withdraws a loss range.
     - 1
     - ``SessionHeld`` and ``LossHeld`` in ``gfh_sva_merge_env``.
   * - Nothing is offered to the merge before the first join after reset, which finds the merge empty but not stopped. Every later join comes only while the merge is idle. A session change comes only while a session is known, with no END_OF_SESSION taken since the join, and neither comes before the last SESSION record has left and the drain has ended.
     - 1
     - ``NothingBeforeJoin``, ``JoinWhenIdle``, ``ChangeWhenJoined`` and ``OneChangeAtATime`` in ``gfh_sva_merge_env``.
   * - One SESSION record is offered for each join or change, from the next cycle, with the first sequence that it gave.
     - 1
     - ``SessionAfterJoin`` and ``SessionAsAnnounced`` in ``gfh_sva_merge_env``.
   * - From a join until its SESSION record leaves the merge, hold, the spill ring and replay offer no message. From a join or change until then, no loss range is taken and no spill loss is offered.
     - 1
     - ``QuietAfterJoin`` and ``NoLossAfterJoin`` in ``gfh_sva_merge_env``.
   * - Every loss range is ordered and ends below the head, and END_OF_SESSION is at or above the head.
     - 1
     - ``LossBelowHead`` and ``EndAtHead`` in ``gfh_sva_merge_env``. The head is not assumed to move only forward, since it was seen to move back within a session in the ``random`` and ``random_reset`` tests.
   * - Sequences stay 16 below the top of the 8-bit range, and the classification of property 2 sees arrival stamps of zero.
     - 2, 4
     - A condition of the proof. The 64-bit sequences of the design never wrap, and the classification does not read the stamps.
   * - No sequence of property 2 is zero.
     - 2
     - A condition of the proof. Sequences start at 1 in every session (Message format of the specification).
   * - A message asks about its own sequence and a last sequence at or above it. Replay carries messages only, and never speculative ones.
     - 2, 4
     - ``QueryRange`` and ``ReplayMessages`` in ``gfh_sva_once``, bound into ``gfh_seq``.
   * - A relist is ordered and stays offered, unchanged, until it is taken.
     - 2, 4
     - ``relist_ordered`` and ``relist_handshake`` in ``gfh_seq``.
   * - A relist is taken only below the head, and nothing is asked or relisted before the first join.
     - 2
     - ``RelistBelowHead`` and ``QuietBeforeJoin`` in ``gfh_sva_once``.
   * - Once the line with the open frame has asked about a message or heartbeat without the speculative mark, it does not fail that frame.
     - 2
     - ``PassedFrameCommits`` in ``gfh_sva_once``.
   * - Next moves back only in the cycle after a join or change, to its first sequence, or for the RETRACT of a failed frame. A retract comes at most 4 cycles after the sequencer decides the failure, once, and moves next back only over sequences that the frame claimed.
     - 2
     - ``NextBack`` in ``gfh_sva_once``. In the top-level tests every retract comes 3 cycles after the failure. The bound of 4 cycles is what the proof needs, because from the fifth cycle the gap table may trim below next.
   * - GAP_WAIT does not change after the first cycle.
     - 4
     - A condition of the proof, as for the pacing registers. A new GAP_WAIT applies to timers started after the write.
   * - The stamp counts up by one each cycle. An entry changes only in the cycle after a table edit or a join, except that a commit clears its speculative mark, and a marked entry reads requested from the next cycle with nothing else changed.
     - 4
     - ``StampCounts``, ``EntryHeld`` and ``RequestedByMark`` in ``gfh_sva_offer``, bound into ``gfh_arb_seq``.
   * - The table marks the entry that the offer unit asks for unless it edits in that cycle. In a cycle without an edit it moves no entry and renews only the entry it marks.
     - 4
     - ``MarkWhenAsked``, ``MarkUnlessEdited`` and ``QuietMoves`` in ``gfh_sva_offer``.
   * - A window bit is set exactly when its entry starts below next + HOLD_WINDOW, as next stood two cycles earlier, and falls only within two cycles of a table edit, a join or a step back of next.
     - 4
     - ``NearInWindow`` and ``NearHeld`` in ``gfh_sva_offer``.
   * - While an entry is due, the table is not edited, no join comes and next does not move back.
     - 4
     - Not asserted. It is the condition of the bound of 4 cycles on ``gfh_seq_offer`` alone, which ``OfferedInTime`` in ``gfh_sva_offer`` checks over the quiet cycles. The check on ``gfh_seq`` does without it.

``dv/formal/faults.sh`` plants each fault of ``dv/formal/faults.txt`` in a copy of the RTL and checks that its proof fails. Every fault listed there is found: a count one above the tokens, a tick one cycle early and a request sent with the outstanding limit already reached (property 3), and a switch without the switch conditions, a switch from spilling and a switch that ignores the spill ring (property 5), a line copy below the head classified NEW in ``gfh_seq_decide`` (property 2), and two faults of property 4. Each gives a counterexample, except the count above the tokens, which fails the induction step at depth 6 and gives a counterexample when the depth is raised to 20. The fault of property 2 gives a counterexample from reset at step 5, in which the head moves back below a table entry and the range being listed again. The planted fault for property 1 is given above, since its proof already fails on the design. The faults of property 4 are an age compared with > in place of >= in ``gfh_seq_offer``, which the offer task finds at step 4, and a table that refuses a mark in every cycle with another edit, which the check on ``gfh_seq`` finds at step 10. The check on ``gfh_seq`` misses the first in its 11 cycles, because its bound leaves room for a mark one cycle late.

Coverage
--------

Every build of ``make test`` records line and branch coverage of the RTL and the testbench covergroups (Verilator ``--coverage-line --coverage-user``). The control file ``dv/coverage/coverage.vlt`` turns coverage off for the testbench files, so only ``rtl/`` is counted. Each run writes its data to ``build/test/coverage/<run>.dat``. ``make coverage`` reads the runs of the last ``make test`` and runs the tests first only when a file in ``rtl/`` or ``dv/`` has changed since, so CI pays for one suite. ``dv/coverage/report.py`` merges the runs of each testbench with ``verilator_coverage --write`` and folds the instances of a module into one point per source location, which counts as hit when any instance reached it.

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Figure
     - Runs
     - Points
   * - Build U
     - every top-level run of build U
     - lines and branches of the files in ``rtl/gfh_u.f``
   * - Build T
     - every top-level run of build T
     - lines and branches of the files in ``rtl/gfh_t.f``
   * - Total
     - every run of ``make test``, unit testbenches included
     - lines and branches of every file in ``rtl/``

Lines and branches must each reach 90 percent in every row. The target also fails on a run that failed or left no data (a run of a test listed in ``dv/known_failures.txt`` is reported and left out), an unhit cover point, a section of data that is missing (no line, branch or cover point data), and an exclusion that names no point or names a point that was reached. Points that no test can reach are excluded in ``dv/coverage/exclusions.txt``, each range with its reason. ``build/test/coverage/merged/missed.txt`` lists every point still missed.

Every build carries the coverage counters. On the gfh_rcv unit run they add about 8 percent of simulation time (24.5 s of CPU against 22.7 s without them), which is far less than running the suite a second time.

Cover points
~~~~~~~~~~~~

The top-level testbenches of both builds sample four covergroups. The report lists every bin with its hits in each build, and a bin other than an ignore bin that no run of either build hit fails the target. ``get_coverage()`` returns 0 in Verilator, so the bins are read from the data files.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Covergroup
     - Points
   * - ``record_cover``
     - Record kind, each flag, the commit bit, source, message length from 1 to 1,450 in six ranges, speculative by commit, and the kind and source pairs that can occur. LOSS carries no source, and only line datagrams run speculatively or start and end a session, so the pairs are a message from each source and COMMIT, RETRACT, SESSION and END_OF_SESSION from each line. The block sends every commit as a COMMIT record of its own, which the specification allows, so a commit riding on a speculative message cannot occur. Its bin is an ignore bin, which the report lists with its hits but does not require.
   * - ``frame_cover``
     - Source, 802.1Q tag, option words (none, odd, even, ten), payload offset lane (2 or 6, the only lanes a UDP payload can start in), every fault, datagram kind, tag by option words, and faults by source. The lane follows from the tag and the parity of the option words, so it is not crossed with them. A replay frame with both an FCS and a UDP checksum fault comes from ``cover_replay_fcs_checksum``, which checks that the frame is dropped whole, counted under FAIL_FCS alone, and asked for again after the deadline.
   * - ``message_end_cover``
     - Lane of the last byte of every message on its 64-bit input beat, by source.
   * - ``request_cover``
     - Server, and request count (1, up to 99, up to 511, 512). Server 3 is reached by ``cover_server_3`` in both builds, after servers 0 to 2 have failed in index order with one attempt each.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate bugs, one line each, with the unit testbench or top-level test that must catch it. They are test bugs and never part of the design. ``make mutants`` (``dv/mutants/run.sh``) first builds each testbench once on the unchanged design and runs every named test on it, and a test that fails there fails the target. Each row is then planted alone in a copy of ``rtl/`` and ``dv/`` and run against its own test, a few rows side by side, the top-level rows first because their builds take longest. A top-level test is named as ``top_u.<test>`` or ``top_t.<test>``, with an optional seed after a further dot (``top_u.random.3``), and runs on seed 1 unless the name gives one.

The runner finds the old text of a row by content. It follows the line through the history of the file from the commit that drew the row, and otherwise takes the copy nearest the line the table gives. When the old text is no longer in the file, the row fails until it is redrawn on the line that took over its job. A row passes when its test fails on the mutant (a failed check, an assertion or the testbench watchdog), or, for a survivor, when its proof in ``dv/mutants/equiv/`` shows the mutant equivalent to the design. A time-out, a build error or a run without a verdict fails the row. At most two rows may be waived, each with its reason in ``dv/mutants/waived.txt``. Rows of a test listed in ``dv/mutants/pending.txt`` are held and not run.

The rows of the top-level tests name the test that reaches the mutated line.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Row
     - Test
     - Why the test catches it
   * - M01
     - ``top_u.reg_counters``
     - The replay receiver reports a duplicate in every cycle, so its DUPLICATES counter is not zero after reset.
   * - M02
     - ``top_u.end_of_session``
     - END_OF_SESSION carries an all-ones ``ingress_time`` in place of the time of its datagram, which the reference model checks.
   * - M11
     - ``top_u.r5_first_response_lost``
     - Every nonzero ATTEMPTS becomes 1, so the lost first response fails over to server B where the test expects a retry on server A.
   * - M16
     - ``top_u.live_basic``
     - The SESSION record of the join leaves as END_OF_SESSION.
   * - M25
     - ``top_u.reg_access``
     - No write response is ever sent, so the first register write never completes.
   * - M30
     - ``top_u.live_basic``
     - The SESSION record stays pending after it has left and is sent again.

Assumptions
-----------

Where the specification leaves the testbench a choice, it does the following. The live latency figure counts rising edges from the one that takes the ingress beat of the delivered copy to the one at which the output beat is first seen valid. When the predecessor came in a frame of the other line, the figure starts no earlier than six cycles after that frame's tlast, since the message waits for that frame to resolve. The latency tests let both lines go idle between datagrams, so the lagging line never overtakes the leading one. A SESSION record is accepted from any good datagram of the session whose frame ended at most 8 cycles after the earliest one ending after the JOIN write. A LOSS is accepted for a sequence that arrived in a good frame only if that frame ended less than 64 cycles before the LOSS record, or after the first good datagram of a new session.
