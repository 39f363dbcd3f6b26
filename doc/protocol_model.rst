Protocol models
===============

The message protocol of Guadalupe-FH and the classification pipeline of ``gfh_seq`` are model-checked in Murphi with rumur. Two models cover them. The protocol model (``dv/murphi/gfh_protocol.m``) follows every message from the publisher over both lines and the replay server to the output, one message step at a time. The pipeline model (``dv/murphi/gfh_seq_pipe.m``) follows ``gfh_seq`` cycle by cycle, with its three classification ports, its two compare stages and its gap table. Both are explored exhaustively at the smallest sizes at which requests collide.

The models decide how the block must behave where the specification was open or wrong. Each such decision is written below as a rule, and each counterexample that led to a rule is written as a directed test for the top-level testbench.

Running the models
------------------

``make model`` generates, compiles and runs both verifiers in ``build/model/``. It runs outside CI and fails if either model finds an error or misses a cover point. The recipe calls rumur with a seen-state set of 1 GB allocated up front (``--set-capacity 1000000000``), compiles with ``cc -O2 -mcx16`` and links with ``-lpthread``. The pipeline model is generated with ``--deadlock-detection off``, because its idle cycle at the end of the feed is a legal self-loop. Its liveness property checks progress instead.

The results below were measured with rumur 2025.02.02 on a shared eight-core host. Run time includes the liveness pass, which takes most of it in the pipeline model. Both figures come from runs with one thread (``--threads 1``), which ``make model`` does not set, so it uses every core. The protocol model runs with the constants given in its section, uncut, and took 189 s under a load of about 7. Expect longer runs on a busy machine. The pipeline model ran under a load of about 5. That model is cut down to keep it near five minutes, as its section describes. With the store refusal and its relist as well, it explored 500,478 states in 2,999 s on two threads.

.. list-table::
   :header-rows: 1
   :widths: 22 18 20 20 20

   * - Model
     - State size
     - States
     - Rules fired
     - Run time
   * - Protocol
     - 359 bits
     - 1,220,843
     - 5,996,817
     - 189 s on one thread at a load of about 7
   * - Pipeline
     - 281 bits
     - 284,594
     - 4,078,564
     - 317 s on one thread at a load of about 5

Every cover point in both models is reached, so none of the properties below holds by being vacuous. The cover points include a merge on a full gap table, a copy dropped unclaimed because it would split an entry of a full table (in the protocol model, from a line and from replay), a failed frame with messages on the output, a fill inside the gap of an open frame, a request at ``next`` while hold is full, a declared loss with stored messages inside it, a second stored copy, the switch to cut-through, a join from a heartbeat, a replay fill that a store refuses and that is listed again, and a claim of the old ``next`` that holds every port.

Message protocol model
----------------------

The model holds a publisher, two lines with their line buffers, the block and a replay server. The block has ``next`` and ``head``, the gap table, hold, the spill ring, the request table, the merge modes and one open speculative frame. An output checker reads every record the block sends.

The publisher sends sequences 1 to 4 in frames of one or two messages. For each frame, each line either delivers it, loses it or delivers it with a failing FCS. Line A can also deliver it with a corrupted sequence field that the FCS then rejects, either far beyond the feed (6 and up) or one above the true sequence, so a wrong message can claim a sequence. The lines are alike, so only line A corrupts fields. At most one frame fails in a run. A frame resolves at any point after its messages are in the line buffer, either before its first message is classified or while it is open. Once every sequence is sent, a heartbeat with sequence 5 can be sent on an empty line at any time, which reveals a loss at the end of the feed.

The block starts in a join from sequence 1 and learns the head from the first datagram or heartbeat that passed its checks. Messages are routed by the merge modes of the specification. Requests cover the listed part of the hold window, lowest first, and each response datagram carries one message and can be lost. A request that has no response left in flight times out, unless its deadline is frozen, and is sent again over its listed span. After its second try its listed sequences are declared lost. Drains from hold and spill, the change from SPILLING to HOLDING and every response are separate steps, so any of them can be delayed behind any other step.

An insert into a full gap table merges with its nearest entry. A copy whose sequence lies inside an entry of a full table, at neither end, claims nothing. It is dropped, whether it comes from a line or from replay, and the entry stays whole, so its sequence stays listed until a later copy fills it or its range is declared lost (rule 22). The model has no counters, so the count under GAP_SPLITS_REFUSED is not checked, and it has no deadlines for the drop to leave alone.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Parameter
     - Value in the model
   * - Sequences in the feed
     - 1 to 4, corrupted fields up to 7
   * - Messages per frame
     - 1 or 2
   * - Line buffer
     - 2 messages per line
   * - Gap table entries
     - 2
   * - Requests in flight, messages per request
     - 2, up to 2
   * - Tries per request
     - 2, then the range is declared lost
   * - Hold window
     - 3 sequences from ``next``
   * - Hold cells, cells per message, cells live may use
     - 4, 2, 2
   * - Spill backlog for the change to HOLDING
     - 1 message or less
   * - Failed frames per run
     - 1

The model checks these properties in every state:

* Sequence state. Every sequence from ``next`` to one below ``head`` is listed, held, spilled or claimed and waiting at a line buffer's head. It is in exactly one of these places, except inside a range that a full gap table merged. Nothing lies at or above ``head``, and nothing is listed, held or waiting below ``next``.
* Order. Output sequences are consecutive. After a speculative message, only messages of its frame follow until exactly one COMMIT or RETRACT. A LOSS never falls inside a speculative run. After a RETRACT the output resumes at its first sequence.
* Data. A message sent without speculation, and every message of a committed frame, carries its own payload.
* Nothing lost or duplicated. A LOSS covers only a published sequence that no store holds and no line buffer has claimed. A claimed message always has a place to go. Together with consecutive output, this means every accepted message is sent once or dropped as a copy of one that was.
* Head and stores. ``head`` never passes the published feed unless a frame that will fail is open. The spill ring holds sequences in rising order, and cut-through holds nothing in hold or spill.
* Progress. From every state, a state in which the whole feed has been delivered or reported lost can be reached (a rumur liveness property). rumur's deadlock check is also on.

gfh_seq pipeline model
----------------------

The pipeline model is cycle accurate. In each cycle line A, line B and replay can each present one message. Stage 1 compares each message against the registered state (``next``, ``head``, the gap table) and keeps only the results of those compares. Stage 2, one cycle later, classifies the messages in port order (line A, line B, replay). It corrects its stage-1 results with the claims made in the previous cycle and with the claims of the earlier ports in the same cycle, and then updates ``head`` and the gap table. If ``next`` has stepped on since stage 1, or the merge steps it over a listed sequence in this cycle, and a message at the old ``next`` would claim it, every port is held instead (rule 17). Up to three claims take effect per cycle, in port order. The gap table supports insert with merge into touching entries, fill by shrinking, trimming or splitting, merge with the nearest entry on a full table, trim below ``next``, and the undo of a failed frame's claims by kind. A fill inside an entry of a full table, at neither end, is refused: the copy is dropped unclaimed and its sequence stays listed (rule 22).

Each stage-2 result is compared with a reference classification of the same message against the state as it stands in that cycle. The pipeline must give the same result, or PENDING, which only delays the message. It may also drop a copy as DUPLICATE where the reference says FILL or refused, but only for a sequence that a merge on a full table listed although it was already claimed.

The lines send rising sequences that can skip one (a loss on that line), start a speculative frame at any message, and carry one corrupted field (sequence 6) in a frame that must fail. The lines stay within two sequences of each other. Replay presents the lowest listed sequence, one message in flight at a time. Per cycle, one of these events can happen as well: line A's or line B's frame passes or fails, or the merge steps ``next`` over a listed sequence as a LOSS (once per run). The merge also sends ``next`` as soon as it is claimed, one step per cycle, and sends nothing but the open frame's messages after a speculative one. It never steps over a refused sequence.

The model leaves out a store that refuses a replay fill, and the relist of its sequence (``REFUSALS`` is 0). With ``REFUSALS`` at 1, a store may refuse the replay fill classified in a cycle between frames, instead of a LOSS step. The refused sequence is then neither claimed nor listed until ``gfh_seq`` lists it again at the end of the next cycle. The block lists it some cycles later, and the model keeps to one cycle to stay small. That relist is a gap-table edit made after the cycle's claims, so every message in stage 1 goes back to its stream as for a failed frame, and a copy classified before the relist is dropped as a DUPLICATE. That version runs for about 50 minutes and was last run before the change of rule 22.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Parameter
     - Value in the model
   * - Sequences on the lines
     - 1 to 4, corrupted field 6
   * - Classification ports
     - 3 (line A, line B, replay)
   * - Stages
     - 2
   * - Gap table entries
     - 2
   * - Skew between lines
     - 2 sequences or less
   * - Failed frames, LOSS steps per run
     - 1, 1
   * - Refusals by a store per run
     - 0 (1 in the full model, a replay fill while no frame is open or being sent, listed again at the end of the next cycle)

The model checks these properties:

* Classification. Every stage-2 result agrees with the reference, as described above.
* Sequence state. Every sequence from ``next`` to one below ``head`` is claimed or listed, or refused and waiting to be listed again, and both claimed and listed only where a merge on a full table listed it. A refused sequence is neither claimed nor listed while it waits. Nothing is claimed or listed at or above ``head``, and nothing is listed below ``next``. Gap entries are ordered, apart and within ``next`` to ``head``.
* Claims. A sequence is claimed once. A speculative claim belongs to a frame that has not resolved, and at most one frame is open. The open frame's claims lie at or above its lowest claim.
* Head. ``head`` never passes what the lines have sent unless a frame with a corrupted field is open.
* Progress. From every state, a state can be reached in which both lines have sent the whole feed, no frame is open and the pipeline is empty.

Rules for the specification
---------------------------

The models pass with the rules below, and each rule marked with a test in the next section fails without it. Rules 1 to 13 come from the protocol model and rules 14 to 22 from the pipeline model. The protocol model follows rule 22 as well.

1. When a frame fails, ``head`` returns to the value it had when the frame made its first claim, or to one past the highest sequence that another source claimed while the frame was open, whichever is higher. Every gap listed at or above that point is removed. Sequences the frame claimed as FILL are listed again. A rule that returns ``head`` only to one past the highest sequence claimed by frames that have not failed would also drop a gap that a heartbeat listed just before the frame opened.
2. A gap listed while a frame is open, at or above the point that rule 1 would return ``head`` to, is neither requested nor declared lost until the frame has resolved.
3. A heartbeat takes effect only after its frame has passed every check and while no frame is open. The model passes without the second condition, but only because the next heartbeat lists the gap again, so the rule avoids losing a heartbeat's gap to a failed frame.
4. At a join, ``head`` is learned only from a datagram that has passed every check, or from a heartbeat. A message classified while its frame is open never starts a session.
5. The deadline of the request whose range covers ``next`` never freezes because hold is full. A request whose first sequence is ``next`` needs no free hold cell, and replay at ``next`` goes straight to the output.
6. Once a speculative message is on the output, hold, spill, replay, the other line and LOSS all wait until its frame's COMMIT or RETRACT has been sent.
7. A range declared lost stays listed and is never requested again. When the output reaches each of its sequences, it sends the stored copy if hold or spill has one, waits for the message if a line buffer holds it claimed, and otherwise sends LOSS. A copy that arrives after the declaration is dropped. The model also passes if such a copy is accepted as a FILL until the output reaches it.
8. A message that waits for the skew window after an AHEAD claim is forwarded before the other line's message above it is classified. Arrival-stamp order gives this, and the specification must say so.
9. At most one frame is open. A message of an unresolved frame from the other line waits while a frame is open, even below the open frame's lowest claim, and a line's next frame claims nothing until its open frame has resolved.
10. A line message goes to the spill ring only if its sequence is above the last sequence written there. Otherwise it goes to hold if the window and the live cells allow it. A FILL that neither can take is dropped and its sequence is listed again. The protocol model lists it in the step of the refusal. ``gfh_seq`` lists it some cycles later, which the pipeline model checks with a relist one cycle late: copies classified in between are dropped, and the output waits at the sequence. A request whose range held the sequence can retire before the relist, and the sequence is then requested as a new gap, as the specification states.
11. A write to a hold slot that is already valid is dropped. Inside a range that a full table merged, a sequence can be stored twice, once in hold and once in the spill ring, and whichever store drains it second discards it as below ``next``.
12. The merge enters CUT_THROUGH only from HOLDING, at a live message whose sequence is ``next``, when after its claim ``head`` is one past it, no gap is listed and hold and spill are empty. It leaves CUT_THROUGH for HOLDING on a retract.
13. Replay at or above ``head`` is dropped, and replay waits under the open-frame rule like a line.
14. Stage 1 compares each message against the state registered at the start of its cycle. Stage 2 corrects those compares with the claims made in the previous cycle and by earlier ports in the same cycle. Port order is line A, line B, replay, and up to three claims per cycle change ``head`` and the gap table in that order.
15. A message in the pipeline gets PENDING if a speculative claim of another line made after its stage-1 compare lies at or below its sequence, or if the message is itself speculative while another frame has just opened.
16. PENDING rewinds the stream to that message. Younger messages of the same stream that are already in the pipeline are classified as usual, and when the stream presents them again they are copies.
17. When ``next`` steps on in the cycle after a message's stage-1 compare, and a message that was equal to the old ``next`` would claim it (NEW, AHEAD or FILL), every port is held for that cycle (PENDING), and the message comes round again below ``next`` as a DUPLICATE. A message at the old ``next`` that is a copy anyway is dropped at once. The same holds while the merge announces a step of ``next`` over a listed sequence, so a fill of that sequence is never claimed in the cycle of the announcement, and the merge cancels the step if a fill of it was claimed in the cycle before. The hold depends on ``next`` of the current cycle alone, which arrives late, so it only cancels the writes of the cycle and never feeds the classification.
18. When a frame fails, every message of another port in stage 1 is returned to its stream as PENDING, because its compares predate the undo.
19. A frame's result is passed to its own messages still in the pipeline. On a pass they are classified as committed, and on a failure they are dropped.
20. Stepping ``next`` over a listed sequence as a LOSS is a gap-table operation that ``gfh_seq`` grants after the cycle's claims. It is refused if the sequence was claimed in that cycle.
21. A copy of a sequence that a merge on a full table listed although it was claimed may be dropped as DUPLICATE, since stage 2 cannot see the new bounds of the merged entry.
22. A fill that would split an entry of a full table claims nothing. The copy is dropped and the entry stays whole, so its sequence stays listed and a later copy can fill it. A claim therefore always takes its sequence out of the table, except inside a range that a full table merged.

Counterexamples and directed tests
----------------------------------

Each row gives a counterexample that a model found when the rule named was left out, written as a directed test. Sequences are the model's, and you can offset them to any base. "Seen" is what the model showed without the rule.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 26 26

   * - Test
     - Rule
     - Stimulus
     - Expected
     - Seen without the rule
   * - M1
     - 1
     - Join from 1. Line B delivers 1. Line A delivers 1 with its sequence field corrupted to 6 and a failing FCS, and A's frame is classified before its result.
     - The AHEAD claim of 6 is undone. ``head`` is 2 again and nothing is listed. Line B's 2 is NEW. No request and no LOSS.
     - ``head`` stays at 6 with 2 to 5 listed, so sequences never sent are requested and later reported lost.
   * - M2
     - 1
     - Both lines deliver 1. Line A's frame of 2 has its field corrupted to 6 and fails. It claims 6 first, then line B's 2 fills the listed gap and is stored, then A's frame resolves.
     - ``head`` returns to 3, above line B's 2, and nothing is listed. 2 is sent once.
     - With ``head`` back where the frame found it (2), sequence 2 is stored at ``head``. Line B's 3 then lists 2 again, so 2 is requested and can be sent twice.
   * - M3
     - 2
     - Line B delivers 1 and 2. Line A's frame of 1 and 2 has its fields corrupted to 6 and 7 and is classified first, listing 2 to 5. Set the gap wait to zero and let the servers answer only for published sequences.
     - No request leaves while A's frame is open. After it fails, 2 comes from line B, and no LOSS is sent.
     - Requests for 2 and 3 leave at once. 3 is never published, its tries run out, and LOSS 3 is sent for a sequence that never existed.
   * - M4
     - 4
     - Join with any session. The first datagram, on line A, has its sequence field corrupted to 6 and fails its FCS. Line B has lost it.
     - The join waits for a datagram that passes. ``head`` is learned from that datagram or the next heartbeat.
     - The join lists 1 to 5 from the failed datagram, and ``head`` stays beyond the feed after the retract.
   * - M5
     - 5
     - Join while sequences 1 to 3 are lost on both lines, with messages of two hold cells and four cells in hold. The response datagram for 1 is lost on both tries of its request, and 2 and 3 arrive and fill hold.
     - The request covering 1 times out although hold is full. It is sent again without a free cell, and 1 goes to the output or is reported lost, then 2, 3 and the spilled live messages follow. Use 512-byte messages and a burst of 512 for the full-size version.
     - The deadline of the request for 1 stays frozen while hold is full, and the output never moves again (liveness fails).
   * - M6
     - 6
     - Join. Line B's frame of 1 fails its FCS and its frame of 2 passes, so 1 is listed and 2 is spilled. Line A delivers 1 in a frame whose result is late.
     - 1 goes out speculative. 2 stays in the spill ring until A's frame resolves. Then COMMIT and 2 follow, or RETRACT, recovery of 1, then 1 and 2.
     - The spill ring sends 2 right after the speculative 1, before its COMMIT or RETRACT.
   * - M7
     - 7
     - Sequences 1 and 3 are listed in a full table of two entries, 2 is in hold and 4 is in the spill ring. Line A's frame of 4 carries a field corrupted to 6 and fails after its AHEAD claim, whose gap merged with the entry of 3. Every server is silent.
     - LOSS 1, message 2, LOSS 3, message 4 from the spill ring. No LOSS covers 4.
     - 4 stays listed after the undo, is declared lost with 3, and LOSS 4 is sent while 4 is in the spill ring.
   * - M8
     - 8
     - Join at 1 from line A. 2 is lost on both lines. Line A's 3 claims AHEAD and waits for the skew window. Line B then delivers 4 in a speculative frame, and replay fills 2 into hold.
     - Line A's 3 is forwarded before B's 4 is classified, and the output carries 1, 2, 3, 4.
     - B's 4 is spilled ahead of A's 3, which then fits neither the spill ring nor the live cells of hold, and a claimed message is lost.
   * - P1
     - 17
     - 1 is listed and declared lost. A replay copy of 1 reaches stage 1 in the cycle the merge steps ``next`` over 1 as a LOSS.
     - The replay copy is held for a cycle, comes round again and is dropped as DUPLICATE. The output carries LOSS 1 only.
     - The copy is classified FILL one cycle later, after LOSS 1 was sent.
   * - P2
     - 18
     - Line B's speculative frame skips 1, so B's 2 claims AHEAD and lists 1. Line A's 1 reaches stage 1 in the cycle B's frame fails.
     - A's 1 is PENDING, comes round again and is NEW at ``head`` 1. Nothing stays listed.
     - A's 1 is classified FILL against a gap that the undo has removed, and ``head`` stays at 1 with 1 claimed.
   * - P3
     - 19
     - Line B's speculative frame claims 1. Its next message, 2, reaches stage 1 in the cycle the frame passes.
     - 2 is claimed as committed, and no frame is left open.
     - 2 is claimed as speculative for a frame that has already resolved, so no COMMIT or RETRACT ever closes it.
   * - P4
     - 20
     - Line B skips 1, so 1 is listed, and 1 is declared lost. Line A's late speculative copy of 1 is classified FILL in the cycle the merge steps ``next`` over 1. A's frame then fails.
     - Either LOSS 1 with A's copy dropped, or A's copy claims 1 and no LOSS is sent, never both.
     - LOSS 1 is sent and A's copy is claimed. After A's frame fails, 1 is listed again below ``next``, so it is requested and never sent.
   * - P5
     - 15
     - Line A's speculative frame and line B (frame resolved) present 1 in the same cycle.
     - A claims 1 and B's copy is PENDING. If A's frame fails, B's copy claims 1 without a request.
     - B's copy is dropped as DUPLICATE while A's claim is still speculative.
   * - P6
     - 14
     - Line B presents 1 and 2 in consecutive cycles.
     - 1 and 2 are both NEW and nothing is listed.
     - Without the back-to-back correction, 2 is AHEAD of the stale ``head`` 1 and lists 1 after it was claimed.
   * - P7
     - 14
     - Lines A and B present 1 in the same cycle, both committed.
     - One NEW and one DUPLICATE.
     - Without the same-cycle correction, both copies are NEW.

Tests P5 to P7 also confirm the bypasses that the specification already states for copies in the same cycle and back to back.

What the models leave out
-------------------------

The protocol model leaves out:

* sessions, epochs and session changes, so adoption from a checked frame is modelled only at the join and two epochs draining at once are not modelled,
* end of session, leave, reset, build T and the registers,
* time, which is abstracted into the order of steps, so the gap wait, the skew window, deadlines, backoff and the six-cycle frame resolution are not modelled,
* the token bucket, several servers and failover, which are abstracted into two tries per request, and a retry re-sends the span from its first to its last listed sequence rather than one request per part,
* responses that arrive after their request timed out,
* a full spill ring, DRAM errors, spill block publishing and the frame-boundary condition for leaving SPILLING,
* messages of more than one size, and a heartbeat with a corrupted field,
* output back-pressure, other than a drain that waits behind other steps,
* duplicates and reordering within one line.

The pipeline model leaves out:

* hold, the spill ring and the merge, which are reduced to ``next`` stepping on as soon as it is claimed and one LOSS step per run,
* the split of 64-bit compares and adds over two stages, since each stage-1 compare is kept as its result,
* the entry addressing of the gap table, since stage 2 updates the table as it stands,
* replay presenting any listed sequence other than the lowest, and more than one replay message in flight,
* lines more than two sequences apart, more than one failed frame, and sequences above 4,
* refusals of line fills, refusals while a frame is open or being sent, a refusal and a LOSS step in one run, more than one refusal per run, and relists later than one cycle after the refusal,
* gap ages and request state.

The refusals are limited to keep the pipeline model within about twice its earlier size. A version that let a store refuse any committed fill not yet sent, while a frame was open too, explored 760,392 states in 708 s on the shared host under a load of about 60, and a version limited to the time between frames still held about 620,000 states after ten minutes.
