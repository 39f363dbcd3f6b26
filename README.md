# Guadalupe-FH

Guadalupe-FH is a dual-line market-data feed handler for a network ASIC. It takes one sequenced UDP multicast feed on two 25 Gb/s lines, arbitrates them message by message so that the first copy of each message wins, and delivers every message once and in order on a 128-bit message-aligned stream, cut through before its frame has ended. Messages lost on both lines are recovered from replay servers while a DRAM spill ring holds the live feed. The block runs on one 600 MHz clock and is written in SystemVerilog for ASAP7.

It ships as build U, which recovers over unicast UDP requests, and build T, which recovers over a TCP replay session. Both builds run end to end at the top level with the same reference model and the same kinds of tests.

## Block diagram

```
line A -> gfh_rx -> gfh_dgram --\                         /-> gfh_hold --\
                                 gfh_arb <-> gfh_seq --> gfh_merge -------- gfh_out -> output
line B -> gfh_rx -> gfh_dgram --/        ^               \-> gfh_spill <-> gfh_axi <-> DRAM
                                         |
replay RX -> gfh_rx -> gfh_dgram -> gfh_rply_u (check, release)          build U
gfh_rcv -> gfh_rply_u -> replay TX
TCP engine -> gfh_rply_t (session client) -> gfh_dgram -> release       build T
gfh_rcv -> gfh_rply_t -> TCP engine            gfh_csr: commands, status, counters, irq
```

`gfh_top_u` and `gfh_top_t` wrap `gfh_core` with the replay port of their build. `gfh_core` holds every unit that both builds share.

## What works today

Every unit of both builds is written and wired into `gfh_top_u` and `gfh_top_t`, and the block runs end to end at the top level:

- Ethernet, 802.1Q, IPv4 (with options) and UDP parsing on both lines, with group, port and VLAN filters and the IPv4 header checksum checked before any payload passes.
- House datagram decoding into 128-bit message-aligned beats, heartbeats and end of session. A message whose length prefix overruns its datagram leaves with the bytes that are there and the aborted flag on every beat. A message whose frame ends before its UDP length closes with the bytes received and the aborted flag on its closing beat, or is dropped if none of it has left, and a zero length prefix fails its datagram. Each decoder queues up to 520 parsed messages and the 512 line beats behind them in RAM, and keeps 32 datagram records, so a full-size datagram of one-byte messages is taken whole.
- First-copy-wins arbitration with 16 KiB line buffers, the skew window, PENDING copies, duplicate drop and whole-frame skip. The line whose copy of a datagram's first message came first delivers the whole datagram, also when its copies wait behind a held message or for room to leave while the other line's later copies arrive. Line A wins on equal arrival stamps whatever the framing of the two lines, because a first message that leaves its decoder a cycle late is stamped with the cycle of its line beat.
- Speculative release before a frame ends, with COMMIT and RETRACT records and refill from the other line when a frame fails its FCS or UDP checksum, or carries a corrupted sequence.
- Gap recovery. Copies are looked up in the gap table inside a sequence window of two aligned 4,096-sequence blocks around `next`, and a copy outside it is classified against `next` and the head alone. The gap table offers each gap once it is due, answers retries with the parts still listed, relists what the stores refuse and what a DRAM error loses, and hands every lost range to the merge. The merge delivers what hold or spill has, waits for a fill that a line holds claimed anywhere in its buffer, and sends LOSS for the rest.
- Late join from any sequence, with the live feed spilled to DRAM, paced replay, the drain of the spill and the switch to cut-through at the live head.
- Requests with a token bucket, deadlines that stop only for the block's own refusals as the specification gives them, backoff that doubles with each attempt, failover through the servers for exactly the unfilled range, and loss once every usable server has used its attempts.
- A full spill ring reported as LOSS from the first dropped sequence.
- A session change drains the old session, with its stored messages delivered and LOSS for the rest, while the new session is tracked and spilled. The new session is adopted only from a frame that passed every check, once every line that is up has shown it or the skew window has passed. A further session that appears during the drain is dropped and counted until the drain ends.
- END_OF_SESSION with the time and line of the datagram that fixed the end, and the return to IDLE after it. LEAVE stops the output at a record boundary and discards the spill ring by reading it back, and STATE and LEAVING hold until the output is empty and the DRAM has answered every burst.
- The register file over AXI4-Lite with the map of the interface specification: live status, every counter of the specification, and the interrupts with enable and write-one-to-clear. The register header `sw/gfh_regs.h` is checked against the specification's tables in `make test`.

Build T has its session client (`gfh_rply_t`), which logs in at the join and stays logged in, builds Login, Request and Logout, parses the server's messages at any byte offset and back-pressures the TCP engine. A refused login, a malformed reply (including a length that does not fit its type), a status error or a closed connection times out and counts every request on the connection, and the client closes (with Logout only on a connection that has not failed) and connects to the server that `gfh_rcv` names for exactly the unfilled range. Both builds release a replayed datagram's messages through one module (`gfh_rply_release`) only after the datagram has passed every check.

## Measured results

Each figure below comes from `make test`, which fails when a target is missed, unless another target is named.

| figure | target | measured | test |
|---|---|---|---|
| Live latency, line A, 8 to 512-byte messages over every payload offset | 10 cycles | 10 cycles worst, 7 mean, 1,366 messages | `top_u.latency_line_a` |
| Live latency, line B | 10 cycles | 10 cycles worst, 7 mean, 1,366 messages | `top_u.latency_line_b` |
| Live latency with line B 10 cycles behind and a frame lost on line A | 10 cycles | 9 cycles worst, 5,600 messages | `top_u.r10_skew_loss_latency` |
| Live latency, both lines carrying every datagram, line B 2 to 1,500 cycles behind | 10 cycles | 22 cycles worst, 13 of 10,108 messages over 10, all with line B 2 cycles behind (not met) | `top_u.latency_two_lines` |
| Live latency, both lines back to back, line B 2 to 1,500 cycles behind | 10 cycles | 9 cycles worst, 593 messages | `top_u.latency_lagging_copies` |
| Live latency after an output stall, full-size frames | 10 cycles | 7 cycles worst | `top_u.r1_stall_full_frames` |
| Front end (gfh_rx and gfh_dgram), line beat to message beat | 4 cycles of the budget | 4 cycles worst | `gfh_frontend` |
| Gap request, message lost on both lines, both lines past the gap | gap wait + 16 = 1,216 cycles | 34 cycles | `top_u.gap_request` |
| Gap request, line B 3,000 cycles behind | gap wait + 16 = 1,216 cycles | 1,213 cycles | `top_u.gap_request_lagging` |
| Catch-up from a 10,000-message backlog, live 2/us, pace 6/us, 20 us round trip, from the JOIN write taken at the register port to the first cut-through record seen at the output | 1.1 x backlog/(pace - live) + one round trip = 2,770 us | 1,726 us (LIVE_SINCE less JOIN_TIME within one cycle of it) | `top_u.catchup` |
| Drain of 64-byte messages from DRAM at 120-cycle latency | 90 percent data beats | 92.6 percent | `top_u.drain` |
| Offer to first request byte in gfh_rcv and gfh_rply_u | 10 cycles with gfh_seq | 6 cycles | `gfh_rcv` |
| Build T live latency, line A | 10 cycles | 10 cycles worst, 7 mean, 1,366 messages | `top_t.latency_line_a` |
| Build T gap request, session logged in at the join | gap wait + 16 = 1,216 cycles | 34 cycles | `top_t.gap_request` |
| Build T catch-up, the same case as build U | 2,770 us | 1,727 us | `top_t.catchup` |
| Build T drain | 90 percent data beats | 93.2 percent | `top_t.drain` |

Line and branch coverage of the RTL over the runs of `make test`, as `make coverage` reports it:

| scope | lines | branches |
|---|---|---|
| build U, every top-level run | 96.5 percent (1,281 of 1,327) | 96.9 percent (2,406 of 2,482) |
| build T, every top-level run | 94.5 percent (1,314 of 1,391) | 94.8 percent (2,482 of 2,618) |
| total, with the unit testbenches | 97.0 percent (1,373 of 1,415) | 97.7 percent (2,581 of 2,642) |

No line or branch is excluded. Every cover point of the test plan is hit except the bin of a commit riding on a message, which is an ignore bin because the block never sends one. A run of a listed known failure leaves no coverage data and is not counted.

The proofs of `make formal`, at an 8-bit sequence with the formal sizes of the package:

| property | proof | units | result |
|---|---|---|---|
| 1, output order between recovery records | `merge_order` | gfh_merge | proved, k-induction at depth 12, 44 s |
| 2, every accepted message delivered once or dropped as a copy | `seq_once` | gfh_seq | proved, k-induction at depth 6, 99 s |
| 3, token bucket, tick period and requests in flight (R9, R14) | `rcv_bucket` | gfh_rcv, at the full sequence width | proved, 152 s |
| 4, gap requested within GAP_WAIT + 16 cycles | `seq_request` | gfh_seq_offer, and gfh_seq with it | the offer bound of 4 quiet cycles proved, and on gfh_seq a due gap offered within 8 cycles whatever the table edits, checked for 11 cycles from reset |
| 5, switch to cut-through | `merge_switch` | gfh_merge | proved, 9 s |

Synthesis figures are from the OpenROAD flow at the slow corner after synthesis. Unit runs use `make synth DESIGN_NAME=<unit> UNIT_FILES=...`, and an input or output path of a unit run carries 30 percent of the period as external delay. A port on a path kept between units carries instead the other unit's share of the period, as the timing section of the specification gives it. Unit runs made on this machine while it was heavily loaded took far longer than their cell counts suggest, so their run times are not comparable. The constraints now add 50 ps of setup uncertainty, give every unit output a minimum delay of 100 ps that every input is credited with, time `rst_ni` of a unit run as a synchronous input, and give the hold write, its answer and the heads named ahead their shares of the period. The gfh_hold and gfh_merge rows were measured under them. The other unit rows are of the earlier constraints, and each would lose about 50 ps under the current ones.

| unit or block | run | worst setup slack | notes |
|---|---|---|---|
| gfh_top_u, whole block | `make synth SYNTH_LIMIT=9000 SYNTH_CORES=2` | -632.6 ps, no failing path from the reset | 797,461 cells, 199,199 um2, 268 macros, 8,226 failing endpoints, 1,920 s to the netlist and 2,572 s in all, on a host at a load of 5 to 10, of the RTL as it stands. The worst path per unit: gfh_merge -632.6 ps (from the count of cells not yet handed out by the free lists of gfh_hold into the merge's count of open spill blocks, 39 cells deep, a path between units that the timing section of the specification does not list), gfh_seq_offer -607.0 ps (from the port of the last decision of gfh_seq into the offer's ready flags, 49 deep), gfh_seq -540.9 ps (into the gap table entries), gfh_arb -445.7 ps (from the registered `next` of gfh_seq through the tracker's answer into a line's claim flag), gfh_hold -286.9 ps (from the same count into a free FIFO's read pointer), gfh_rcv -16.3 ps (from the table's ages into the issue's write slot) and gfh_dgram -1.9 ps. gfh_spill, gfh_axi, gfh_out, gfh_csr, gfh_rx and gfh_rply_u have no failing endpoint. The run before it, of the RTL before the changes to gfh_arb, gfh_dgram, gfh_hold and gfh_spill, gave 794,829 cells and -573.8 ps on logic paths, and -15,501.9 ps raw from the reset synchronizer, which 522 flops of gfh_seq took as data because a process with an asynchronous reset wrote them without resetting them (they are now reset) |
| gfh_top_u, reset release | `make synth` (`syn/reset.tcl`) | +1,415.4 ps slow, +29.3 ps fast | recovery and removal from each branch of the reset synchronizer, after gain buffering, on the same netlist |
| gfh_top_t, whole block | `make synth DESIGN_NAME=gfh_top_t RTL_LIST=rtl/gfh_t.f SYNTH_LIMIT=9000 SYNTH_CORES=2` (`RTL_LIST` as an absolute path) | -573.5 ps, no failing path from the reset | 800,079 cells, 199,428 um2, 268 macros, 7,602 failing endpoints, 1,912 s to the netlist and 2,603 s in all, on a host at a load of 4 to 7, of the RTL before the changes to the merge, the recovery engine, the decoder, the arbiter and the constraints listed in the known issues. The worst path runs from the port of the last decision of gfh_seq (`last_port_q`) 50 cells deep into the ready flags of gfh_seq_offer. Reset release after gain buffering: +1,415.4 ps slow, +29.3 ps fast. |
| gfh_seq | unit, `make synth DESIGN_NAME=gfh_seq UNIT_FILES="rtl/gfh_seq_pkg.sv rtl/gfh_seq_table_entries.sv rtl/gfh_seq_table_compare.sv rtl/gfh_seq_table_steps.sv rtl/gfh_seq_table_query.sv rtl/gfh_seq_table.sv rtl/gfh_seq_compare.sv rtl/gfh_seq_decide.sv rtl/gfh_seq.sv"` | -769.0 ps, -550.1 ps internal | 186,598 cells, 22,124 um2, 5,452 failing endpoints, 1,996 s, with the decision reading `next` only as the compare stage registered it and `next_i` of the cycle only holding the ports and cancelling the cycle's writes. The worst paths run from the kind of the last decision (`last_kind_q`) 44 cells deep out on the mark range to the offer (`mark_range_o`), and internally 50 cells deep into the gap table entries. Two earlier runs of this design stopped at their limits (1,800 s and 5,400 s) on a loaded host. The design before it gave -512.9 ps (-231.8 ps internal) with 176,277 cells, with every one of its ten worst paths from `next_i` through a 64-bit equality into the gap table's edit |
| gfh_seq_table | unit | +103.4 ps, +138.1 ps internal | 110,316 cells, 13,216 um2, after the split and the shorter edit paths. The same run on the table before gave -145.2 ps and 107,442 cells. The 128 full-width compares of the entries remain, because a query needs both bounds of its lowest hit in the cycle that finds it |
| gfh_merge | unit, `make synth DESIGN_NAME=gfh_merge UNIT_FILES="rtl/gfh_merge_drain.sv rtl/gfh_merge_lane.sv rtl/gfh_merge_next.sv rtl/gfh_merge_output.sv rtl/gfh_merge_record.sv rtl/gfh_merge_steer.sv rtl/gfh_merge_store.sv rtl/gfh_merge.sv" SYNTH_CORES=1 SYNTH_LIMIT=1800` | -30.8 ps, +77.5 ps internal | 39,162 cells, 5,209 um2, 241 failing endpoints, 108 s, with hold's refusal picked from decisions made a cycle ahead and the spill count compared with the low-water mark a cycle early. The worst path runs from `hold_live_ready_i`, which arrives at 870 ps, 19 cells deep into the record unit's first spilled sequence (`spill_first_q`). Every other path of the hold write meets its share: `hold_replay_valid_o` by 43.2 ps (from the replay lane's position), the heads named ahead by 46.8 ps (from `replay_i`), and the refusals, taken into the spill count, by 77.5 ps. `frame_i` to `hold_load_o`, on the step and load of N, misses by 22.2 ps. With the readies at 700 ps this design met every hold-write path and missed only on `hold_load_o`, and with the readies at 1,000 ps it gave -160.8 ps on the same path as now. A run with the write valids and windows in the first 500 ps gave -306.8 ps, from the replay lane's position to `hold_replay_valid_o`, 15 deep. The run before these changes gave -369.1 ps with 311 failing endpoints, from `spill_low_water_i` to `hold_live_valid_o`, and -315.8 ps from `hold_live_refuse_i` into `spill_held_q`. Under the constraints before the clock uncertainty and the hold-write round trip the merge gave +34.2 ps with 37,894 cells. Earlier: 36,872 cells, 4,970 um2, no failing endpoints, 558 s. The start, the record, the skip and the drain test the arrival of a frame event without its frame compare, which only matters while a resolve is pending, and they wait for that anyway. The run before that change missed by 84.9 ps (+140.2 ps internal, 83 failing endpoints) from bit 6 of `frame_i`, the upper bit of its source, through the frame event take and the drain's rejoin into the start and out on `hold_step_o`. Earlier, the start was weighed against the records without the candidates, the loss jump was left out of the live, hold and replay starts, the room of a message was tested against its length, the steering took the one-hot start, and the credit of each possible start was worked out in gfh_merge and only picked in the output unit (-595.0 ps before those changes) |
| gfh_arb | unit, `make synth DESIGN_NAME=gfh_arb UNIT_FILES="rtl/gfh_arb_slots.sv rtl/gfh_arb_intake.sv rtl/gfh_arb_buffer.sv rtl/gfh_arb_claims.sv rtl/gfh_arb_release.sv rtl/gfh_arb_beats.sv rtl/gfh_arb_skew.sv rtl/gfh_arb_line.sv rtl/gfh_arb_replay.sv rtl/gfh_arb.sv" SYNTH_CORES=1 SYNTH_LIMIT=3600` | -18.7 ps after sizing, with the delivered-datagram view, the decoder-wait stamps and the late resolution of a failed frame | The worst path after sizing runs from line A's intake into `learn_o`, 21 cells deep. Runs of this unit on the same RTL differ by about 100 ps, and the same flow on the RTL before these changes gave -141.0 ps that day. The last change, which resolves a failed frame that sent messages only once its queued entries and claims have left the line, was not synthesized. Earlier: 253 to 272 s a run. With each line showing the other its oldest unanswered entry and the lines held four cycles past an adoption, the worst path after sizing runs into the learned session (`learn_o`), and the view of the intake is now compared with the sessions before it is chosen. Just before the late-session fix the unit gave -430.5 ps raw and +1.3 ps after sizing, with 145,987 cells, 54,929 um2 and 128 macros in 261 s, with the order stamps of the lines compared from registers on their low 18 bits, so that the entry pushed in a cycle only picks among results made ahead. The decoder's entry of the cycle is chosen by the kind of its step, the output queue counts its room without the merge's ready of the cycle, the learned session is matched before the choice of the stored view, and a started message reaches the line's progress a cycle late. After sizing the worst paths run from the output queue's head (`out_head_q`) to `live_o`, 6 cells deep, within the 350 ps share of the period that the timing section of the specification gives that port. The raw worst paths are the entry address counters of the intake, which sizing repairs. The design before gave -422.3 ps after sizing and 143,098 cells, with its worst path from line A's message input (`line_a_msg_i`) through the order stamp of the pushed entry and its full-width compare with the other line's oldest waiting entry into line A's next-entry pointer (34 cells deep). With the compare from registers alone it gave -237.7 ps, from `live_ready_i` into line B's progress, once the port splits of the specification applied. A run of the same design with the pushed entry's order chosen before its compares, and without the late progress, gave -40.0 ps from the tracker's answer (`result_i`) into line B's progress, 28 cells deep, so the margin of this figure is small |
| gfh_dgram | unit, `make synth DESIGN_NAME=gfh_dgram UNIT_FILES="rtl/gfh_dgram_parse.sv rtl/gfh_dgram_queue.sv rtl/gfh_dgram_buffer.sv rtl/gfh_dgram.sv" SYNTH_CORES=1 SYNTH_LIMIT=2400` | +38.2 ps, +134.8 ps internal | 34,536 cells, 7,579 um2, 12 macros, no failing endpoint, 103 s, with the message queue of 520 places, the buffer of 512 beats and 32 datagram records. The decoder takes ready, which the arriving beat decides, last into its emit and pop, and fails a datagram with an empty message when the message reaches the head of the queue, which keeps that check out of the parser's prefix walk. The queue keeps its oldest two messages in flops of their own, loaded from the entries that come first in the next cycle, and adds the pushes of a cycle to its pointers and counts in the next one, so the late push count and pop only select. The decoder loads the start of a first step from the head of the next cycle, the beat buffer forms the bank addresses of each fetch candidate before the late pick, and the header to send is chosen from registers. The worst path runs from the tkeep of the arriving beat (`beat_i`) into the front entries of the queue, 26 cells deep, and the worst internal path from the beat number into the start of the next step. The head registers alone gave +17.6 ps, the design before them -75.1 ps, from the queue's front read pointer 37 cells deep into its total and front counts, and the decoder before the queue and buffer +90.2 ps |
| gfh_rcv | unit, `make synth DESIGN_NAME=gfh_rcv UNIT_FILES="rtl/gfh_rcv_tokens.sv rtl/gfh_rcv_deadline.sv rtl/gfh_rcv_timeout.sv rtl/gfh_rcv_table.sv rtl/gfh_rcv_reserve.sv rtl/gfh_rcv_query.sv rtl/gfh_rcv_issue.sv rtl/gfh_rcv.sv" SYNTH_CORES=1` | -3.2 ps, +49.8 ps internal | 72,530 cells, 9,653 um2, one failing endpoint, 131 s to the netlist, with the request at `next` and the sweep of the request table for the owner of `next`. The worst path runs from `learn_valid_i` through the cancel into a retire-check flag of the table, 13 cells deep, and the worst internal path from the retry order offsets into the pipeline's slot. The lane takes the cancel a cycle late and the turn pointer moves at a pick whatever the cancel, since the cancel into the wait count gave -461.0 ps and into the turn pointer -47.7 ps. The run before the lane gave +4.0 ps with 62,631 cells, 8,528 um2 and 267 s to the netlist. The level start reads the spent backoff and the held entry from flops of their own and leaves out the timeout, which lands only on an entry in flight. The lowest timeout and the entry to split are picked without a carry chain, and the next level is aged before the split pick. An opening of a split or parked entry and the load of the pipeline's fields at a pick leave out the cancel, and the offer handshake leaves out the learn, so the learn input ends at the pipeline's state. The worst paths now run from the retry order offsets through the pick of the oldest retry work into the pipeline's source, slot and attempts. Two runs of the same day on earlier steps gave -163.0 ps (from `learn_valid_i` through the cancel into the openings of the table) and -8.9 ps (from `learn_valid_i` into the pipeline's fields). The last netlist before these changes gave -153.4 ps from `next_i` into the retry order offsets and -138 ps from the issue pipeline's held entry through the table's level start, in OpenSTA with the unit SDC |
| gfh_rply_t | unit | +325 ps | with gfh_dgram and the shared release, before the late first-beat mark |
| gfh_spill with gfh_axi | unit, `make synth DESIGN_NAME=gfh_spill UNIT_FILES="rtl/gfh_axi.sv rtl/gfh_spill_entry.sv rtl/gfh_spill_front.sv rtl/gfh_spill_pack.sv rtl/gfh_spill_span.sv rtl/gfh_spill_read.sv rtl/gfh_spill_unpack.sv rtl/gfh_spill_write.sv rtl/gfh_spill.sv" SYNTH_CORES=1 SYNTH_LIMIT=2400` | +55.3 ps | 101,919 cells, 22,498 um2, 29 macros, no failing endpoint, 284 s, with a run of drops started at the first drop of each new epoch. The worst paths run 28 and 29 cells deep from the writer's published count (`published_o`), the worst through a chain of 13 fanout buffers, into the index ring count (`index_low_q`) and the frame checkpoint of the front. The same run on the design before that change gave +44.8 ps with 101,285 cells, from the same start into the front's last message registers |
| gfh_csr | unit | +460 ps | |
| gfh_hold | unit, `make synth DESIGN_NAME=gfh_hold UNIT_FILES="rtl/gfh_hold_banks.sv rtl/gfh_hold_discard.sv rtl/gfh_hold_drain.sv rtl/gfh_hold_free.sv rtl/gfh_hold_write.sv rtl/gfh_hold.sv" SYNTH_CORES=1` | -294.6 ps, -166.5 ps after sizing | 75,912 cells, 47,942 um2, 64 macros, 721 failing endpoints, 145 s, with the admission of each head that the merge can offer decided a cycle ahead into registers and only picked by the moved flag. The refusal and stored answers are not among the ten worst paths after sizing, which reach down to -110.9 ps. The worst path after sizing runs from `drain_ready_i` 11 cells deep into the write pointer of a free list FIFO. `live_valid_i`, which arrives at 850 ps, misses by 138.9 ps through the cell take into a read pointer, and `live_ready_o` by 132.7 ps from the count of a free list FIFO's output buffer through the cell offer and the bank slot of the offered cell, 16 deep. The worst raw path (-263.3 ps) runs from the same FIFO count through the offer and the take into the FIFO's read pointer, 31 deep. With the readies due at 700 ps the same netlist gave -302.7 ps after sizing on `live_ready_o`. Three runs on the way gave -301.2 ps after sizing with the lookups registered and the pick of the cycle made through the index of the write (`live_i` to `live_ready_o`, and `live_moved_i` to `live_refuse_o` by 208.3 ps), -274.1 ps with the decision per head picked from registered lookups (`live_moved_i` to `live_stored_o`, 11 deep), and -281.6 ps with the decisions registered and the write valids at 500 ps (the cell offer to `replay_ready_o`). The design before these changes gave -285.8 ps and -243.6 ps after sizing, with `live_refuse_o` 178.7 ps and `replay_refuse_o` 138.4 ps past a 1,000 ps share, because the lookup of 1,024 slot bits by an index that arrives at 500 ps did not fit in the 500 ps left |
| gfh_rx | unit | +415 ps | |

`make gate` passed on both whole-block netlists above (225 cycles with every control output known and none unknown, 0 failed register checks, each time): from unknown state every control output is known after reset, and the register accesses read back as the register map gives them.

For the gate-level runs in Verilator, Yosys builds each ASAP7 cell from the function and flip-flop groups of the Liberty files that synthesis used, because Verilator does not take the UDPs of the PDK cell models. `make gate_top` first checks all 192 of these cells against the PDK Verilog models in Icarus, every input value of a combinational cell and 2,000 random steps of a sequential one, and found no difference in 53,853 known outputs (7 s). `make gate_unit` then ran each unit netlist below in lockstep with its RTL for 20,000 cycles of random inputs with no output different. Each of three gfh_out models with one AND gate changed to an OR at a random place failed the same check.

| unit | netlist | gate-level model | options | time | peak memory of one process |
|---|---|---|---|---|---|
| gfh_out | 5,262 cells, 5 macros | 7,773 gates and flops | `GATE_QUALIFY` of the four data outputs by `out_tvalid_o` | 62 s | 313 MB |
| gfh_csr | 20,226 cells | 51,155 gates and flops | `GATE_MASK="awaddr_i='h7fc araddr_i='h7fc"` to reach the register map | 167 s | 370 MB |

`make gate_top` has not yet run on a whole-block netlist, because none of the current RTL had been written.

Every array over 4,096 bits sits behind a RAM wrapper (`rtl/common/gfh_ram_1p.sv`, `gfh_ram_1r1w.sv`), which tiles one-port arrays from `fakeram7_256x256` and two-port arrays from `fakeregfile_128x64` (64 bits by 128 words) in synthesis. The table gives each RAM of build U as the design elaborates it, with the three decoders (line A, line B and replay) counted together. Build T has the same RAMs, with its release buffer in `gfh_rply_t`.

| RAM | unit | words x bits | macro | macros | bits used of bits occupied |
|---|---|---|---|---|---|
| hold data, 8 banks | gfh_hold | 256 x 256 each | fakeram7_256x256 | 8 | 524,288 of 524,288 |
| hold map, one per write port | gfh_hold | 512 x 165, two | fakeregfile_128x64 | 24 | 168,960 of 196,608 |
| hold cell links, one per write port | gfh_hold | 1,024 x 10, two | fakeregfile_128x64 | 16 | 20,480 of 131,072 |
| hold free lists | gfh_hold | 1,024 x 10, two | fakeregfile_128x64 | 16 | 20,480 of 131,072 |
| line buffer beats, one per line | gfh_arb | 1,024 x 135, two | fakeregfile_128x64 | 48 | 276,480 of 393,216 |
| line buffer entries, one per line | gfh_arb | 1,024 x 300, two | fakeregfile_128x64 | 80 | 614,400 of 655,360 |
| decoder beat buffer, 4 banks, one buffer per decoder | gfh_dgram | 128 x 64 each | fakeregfile_128x64 | 12 | 98,304 of 98,304 |
| decoder message queue, 4 banks, one queue per decoder | gfh_dgram | 128 x 56 each | fakeregfile_128x64 | 12 | 86,016 of 98,304 |
| decoder datagram records, one per decoder | gfh_dgram | 32 x 230 | fakeregfile_128x64 | 12 | 22,080 of 98,304 |
| output FIFO | gfh_out | 128 x 285 | fakeregfile_128x64 | 5 | 36,480 of 40,960 |
| spill write buffer | gfh_spill | 256 x 128 | fakeregfile_128x64 | 4 | 32,768 of 32,768 |
| spill block table | gfh_spill | 32 x 256 | fakeregfile_128x64 | 4 | 8,192 of 32,768 |
| spill index entries | gfh_spill | 16 x 257 | fakeregfile_128x64 | 5 | 4,112 of 40,960 |
| spill unpack data | gfh_spill | 256 x 128 | fakeregfile_128x64 | 4 | 32,768 of 32,768 |
| DRAM read reorder buffer | gfh_axi | 512 x 129 | fakeregfile_128x64 | 12 | 66,048 of 98,304 |
| replay release buffer | gfh_rply_release | 256 x 142 | fakeregfile_128x64 | 6 | 36,352 of 49,152 |

A line buffer takes 64 regfile macros for its 16 KiB of data. The beat RAM holds the 128 data bits with the first, last and aborted flags and the low four bits of the length the decoder gave the beat, which take a third 64-bit column, so 24 macros. The entry RAM holds one 300-bit entry per message, because each entry carries the 80-bit session, the 64-bit ingress time and the 16-bit count of its datagram, so 40 macros. Moving the flags into the entry RAM and keeping session, time and count once per frame slot (32 slots) would bring a line buffer to about 40 macros. That change is not made. The hold links and free lists use 16 percent of their macros, because the macro is 64 bits wide.

## Layout

The whole block maps to about 740,000 cells, far more than the OpenROAD flow can route on a 24 GB host (about 60,000 ASAP7 cells), so layout is made unit by unit. Each unit is placed and routed with its own RAM macros from the same `syn/config.mk` and `syn/constraint.sdc` that synthesis uses, at 600 MHz with the slow (WC) and fast (BC) corners. Every port has its own minimum and maximum external delay. An input arrives at most 500 ps (30 percent of the period) and at least 100 ps after the clock edge. An output must leave 500 ps of the period to the logic outside and must not change before 100 ps after the clock edge, so the earliest arrival that an input relies on is checked at the output that drives it, and hold between units is met when each unit meets it in its own run. The maximum delay of a port on a path kept between units is the other unit's share of the period instead, set only in the run of the unit that owns the port. The clock carries 50 ps of uncertainty for setup and 20 ps for hold. In a unit run `rst_ni` stands for a branch of the reset synchronizer and is timed as an input with the same budgets, so the release of the unit's reset tree is checked for recovery and removal. Only the whole block, where `rst_ni` enters the synchronizers, leaves the port untimed.

You lay out one unit with `make pnr DESIGN_NAME=<unit> UNIT_FILES="<files>"`, for example:

```
make pnr DESIGN_NAME=gfh_out UNIT_FILES=rtl/gfh_out.sv
```

The target runs the flow to its final report, then `syn/signoff.tcl` on the routed design with extracted parasitics, then `syn/pnr_check.sh`, which reads the flow's reports and fails on any miss or on any report section it cannot find. A run passes when every net is routed, the router reports no DRC violation and no setup, hold, recovery or removal slack is negative at either corner. The target refuses a run without `DESIGN_NAME` and `UNIT_FILES`, so the whole block is never started. `PNR_CORES` (default 2) and `PNR_LIMIT` (default 7,200 s) set the cores and the time limit of a run.

| unit | cells | area (um2) | macros | utilization | WC setup | WC hold | BC setup | BC hold | DRC | run time | result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| gfh_out | 6,050 | 2,198.0 | 5 | 41.5 % | +427.3 ps | +91.4 ps | +542.9 ps | +8.9 ps | 0 | 5,183 s | passed |
| gfh_rx | 4,836 | 631.1 | 0 | 44.0 % | +271.4 ps | +81.3 ps | +868.2 ps | +35.9 ps | 0 | 1,983 s | passed |

Both runs were made with the constraints before the present ones, with inputs credited with 333 ps, outputs free to change at the clock edge, no clock uncertainty and `rst_ni` untimed, so they do not show that either unit meets the present ones. Slack is the worst slack over every timed path of the unit, ports included, after extraction. Cells leave out fillers, decaps and tap cells. Area is the standard cell and macro area, and utilization is that area over the core area. Run time is the flow's own elapsed time summed over its steps. Both runs shared the host with several other jobs (a load average of 20 to 40 on 8 cores), so their run times say little about the design. Detailed routing took 71 minutes of the gfh_out run and 23 minutes of the gfh_rx run, and pin access took about 4 to 6.5 minutes each time global and detailed routing started.

The other units that meet 600 MHz in unit synthesis have not been laid out yet. gfh_csr was tried twice and missed both times. The first run was stopped in global routing, where it had 25,382 placed instances (tap cells included) and the flow's estimate gave +272.8 ps of setup slack with no setup or hold violation. The second ran past the 7,200-second limit of `make pnr` in detailed routing, on a host under a load average of 10 to 35, so it gives no signed-off figure. It is left at that, with its best figure the placement estimate above. gfh_rply_release and gfh_spill with gfh_axi were each started once, side by side on two cores each, on a host under a load average of 15 to 30, and both ran past the 9,000-second limit they were given (`PNR_LIMIT=9000`). gfh_rply_release stopped in detailed routing, at 60 percent with 1,619 violations open, after a global routing estimate of +177.5 ps setup slack at 4,153 um2 and 40 percent utilization. gfh_spill stopped in detailed placement, after a placement estimate of +74.2 ps at 22,793 um2 and 41 percent. Neither gives a signed-off figure. The runs are:

| unit | run |
|---|---|
| gfh_rply_release | `make pnr DESIGN_NAME=gfh_rply_release UNIT_FILES=rtl/gfh_rply_release.sv` |
| gfh_rply_u | `make pnr DESIGN_NAME=gfh_rply_u UNIT_FILES="rtl/gfh_rply_release.sv rtl/gfh_rply_u.sv"` |
| gfh_csr | `make pnr DESIGN_NAME=gfh_csr UNIT_FILES=rtl/gfh_csr.sv` |
| gfh_dgram | `make pnr DESIGN_NAME=gfh_dgram UNIT_FILES="rtl/gfh_dgram_parse.sv rtl/gfh_dgram_queue.sv rtl/gfh_dgram_buffer.sv rtl/gfh_dgram.sv"` |
| gfh_rply_t | `make pnr DESIGN_NAME=gfh_rply_t UNIT_FILES="rtl/gfh_dgram_parse.sv rtl/gfh_dgram_queue.sv rtl/gfh_dgram_buffer.sv rtl/gfh_dgram.sv rtl/gfh_rply_release.sv rtl/gfh_rply_t_rx.sv rtl/gfh_rply_t.sv"` |
| gfh_spill with gfh_axi | `make pnr DESIGN_NAME=gfh_spill UNIT_FILES="rtl/gfh_axi.sv rtl/gfh_spill_entry.sv rtl/gfh_spill_front.sv rtl/gfh_spill_pack.sv rtl/gfh_spill_span.sv rtl/gfh_spill_read.sv rtl/gfh_spill_unpack.sv rtl/gfh_spill_write.sv rtl/gfh_spill.sv"` |
| gfh_hold, reduced | `make pnr DESIGN_NAME=gfh_hold UNIT_DEFINES="-D GFH_HOLD_REDUCED" UNIT_FILES="rtl/gfh_hold_banks.sv rtl/gfh_hold_discard.sv rtl/gfh_hold_drain.sv rtl/gfh_hold_free.sv rtl/gfh_hold_write.sv rtl/gfh_hold.sv"` |

gfh_hold carries 64 macros at full size (8 of `fakeram7_256x256` and 56 of `fakeregfile_128x64`). For its layout you set a reduced hold of 256 sequences and 256 cells with `UNIT_DEFINES="-D GFH_HOLD_REDUCED"`, which leaves 14 macros (8 of `fakeram7_64x256` and 6 of `fakeregfile_128x64`). That layout has not been run.

## Known issues

The tests that fail on the design as it stands are listed in `dv/known_failures.txt` with their reasons. Two of them end in a LOSS of data that a server could still supply (`top_u.random.3`, `refused_time_no_attempt` in both builds), so the block is not ready for a release. The items below give the causes that are known, then the limits and misses that no test shows.

- `top_u.random.3` ends in a LOSS of 928 to 952 that the reference model rejects. The three changes it meets (the refusal of a fill that would split an entry of a full gap table, the request lane at `next`, and the rule that time in which hold has no cell counts no attempt) each pass the run alone, and the cause of the LOSS with all three is not traced. `top_u.full_table_spilled_copies` shows the full-table rule itself: a copy whose fill would split an entry of a full table claims nothing, counts under GAP_SPLITS_REFUSED and leaves its sequence listed, and a refused replay copy does not push the deadline of the request that covers it.
- `refused_time_no_attempt` of both builds (a late join in which no server sends sequence 5, so hold fills and refuses the answers above it) ends with a LOSS of sequences that the servers sent, after the LOSS of 5 (28 to 31 in build U, 161 in build T). A deadline that runs while hold has no cell and no request in flight covers N is re-sent to the same server after its backoff and counts no attempt, but an entry that carried the used-up servers of the range 1 to 40 still declares part of it lost, for a cause not found.
- `top_t.random.3` reads line B DUPLICATES 1,174 against the counter model's 1,178 to 1,202. The gap table neither merges nor refuses a split in that run, and the cause is not found.
- `latency_two_lines` of both builds meets the live latency target with line B 5 to 1,500 cycles behind, where line B's copies of delivered datagrams no longer hold line A's messages back, but with line B 2 cycles behind 13 of 751 messages of 17 bytes take 11 to 22 cycles. Line A's entries after a datagram that line B won by one cycle are not presented to classification until line B's frame has committed. Where that happens is not traced. While a decoder is behind on messages of under 6 bytes, the other line's live messages can also wait up to 15 cycles behind its floor, which no latency test covers.
- The arbiter stamps a first message that waited in its decoder with the cycle of its line beat from `msg_wait_o`, counted up to 15 cycles as the Arbitration section states. The gfh_arb unit testbench ties `msg_wait_i` to 0, so the stamps and the decoder floor are covered by the top-level tests only (`late_stamp_winner`, `late_stamp_short_burst`, `late_first_message_stamp`).
- The claim-once proof of property 2 (`make formal`, on gfh_seq) assumes two rules of the neighbours that nothing in the merge or the arbiter enforces. A retract must reach the sequencer within 4 cycles of the failure, before the gap table trims below `next` again. A line reports a failed frame that sent messages only once its queued entries and claims have left it, so the retract follows in 2 to 3 cycles, and `NextBack` in `gfh_sva_once` checks the bound in every top-level run (`retract_both_lines_late`, `retract_both_checksum` and `decoder_overflow_run` reach it). A line that asks without the speculative mark while its frame is open must then commit that frame, which holds because such a message belongs to the open frame after it passed. `PassedFrameCommits` in `gfh_sva_once` checks it.
- The gap request check of property 4 on gfh_seq is a bounded check of 11 cycles from reset, not a proof for every state. It counts the cycles in which the watched gap is due, no offer waits for gfh_rcv and no lower gap is due, since gaps are requested lowest first, and fails at 8. A merge into a due gap no longer renews its age or the offer's verdict on it, which was the counterexample of the earlier induction (relists every four cycles into the due gap), and a gfh_seq unit case relists into a due gap every few cycles and checks the offer. The check starts at sequence 0 without a join, where a relist from 0 inserts a second, overlapping entry, which the block never does because sequences start at 1. Two attempts at k-induction failed. PDR (`abc pdr`) on the check was stopped undecided after about four minutes. k-induction at depth 12, on a copy of the check that joins at sequence 1 in its first cycle and adds the table invariants of property 2, passed its base case to depth 12 and failed its induction step in 467 s. The counterexample starts with the count at 7 while an offer waits for gfh_rcv and a relist keeps the table busy, and counts the cycle after gfh_rcv takes the offer, before the offer unit has marked the due entry, so the induction needs an invariant that ties the count to the offer unit's state, which is not written. It leaves out joins and failed frames, whose waits the concurrent checker of the offer still reports at the end of every top-level run.
- The gap table of gfh_seq merges a range listed again after a refused fill with a touching entry that is already requested, clears the merged entry's requested mark and keeps the touching entry's immediate mark, so it offers the merged range again at once. In the build U random test on seed 3 (REQUEST_TIMEOUT 6,000, GAP_WAIT 1,200) a refusal of 246 brought back 246 to 1,328 while 247+6 was in flight, and the range was asked again within a few cycles (246+4, then 246+3). The specification allows neither the re-ask nor the missed GAP_WAIT. gfh_rcv therefore holds back a part that starts inside a request in flight until that request has ended, and ends any other part below the next request in flight. Both top-level testbenches now fail a request that asks again for a sequence of which no copy has arrived while an earlier request covering it is still within its REQUEST_TIMEOUT, in build T only while that request's connection stays up. A merged range is still asked again once the earlier request's deadline has passed, while that request's own retry asks for it too, and the merge itself is left to gfh_seq. Keeping a relisted range that only touches a requested entry in an entry of its own while the table has room removes the re-ask in that case, and the sequencer testbench passes with its model following it, but it is not in the design. In the build U random test on seed 3 the run then takes another course into a full table, where relisted ranges are still merged and offered again whole, and ends in a LOSS of 629 to 710 that the reference model rejects (see the next item).
- gfh_rcv can hold one range as retry work in two entries, when the gap table offers a merged range again whole while an entry still retries it. Each entry counts its own attempts, so one can use up every server and declare the range lost while the other still asks for it. It was seen only with the separate entry of the item above, in `top_u.random.3` at 633 us. One entry had used up its attempts on both servers on the range from 583 to 710 and declared 629 to 710 lost, while the other had just asked for 629+82.
- `top_u.r5_first_response_lost` once ended in a LOSS of 111 to 120 when the request stream moved by one cycle. The store never holds the replay stream back for hold cells. A replay message above `next` that hold has no cell for is dropped, counted under REPLAY_REFUSALS and listed again, so the answer at `next` never waits behind it, and the store testbench checks this with hold out of cells. Variants of the test with the live lines, the server answers or the requests moved by one and two cycles pass, and so does a random run with the first answer of each burst lost in both builds. The learned session stays combinational from gfh_arb into gfh_rcv, as a path kept between units with its split of the period in the timing section of the specification.
- The Counters section counts each message of a replay datagram that the release buffer cannot take, and each replay copy that arrives after a refused copy of its sequence and before the sequence is listed again, under REPLAY_REFUSALS, and the counter model follows both. A Data message that a close cuts short counts in no counter, and build T takes whole Data messages until the close that follows a Logout.
- A refused fill is listed again some cycles after the refusal, and touching gap entries are separate parts of a retry, as the specification and the protocol model now say. A request can therefore retire before its refused sequence is listed again, and the sequence is then requested as a new gap. The pipeline model with the relist took 851 s on a loaded machine, and 2,999 s on two threads with the hold of rule 17 as well, past the five-minute limit both times, and was not run on a quiet one.
- The block remembers the three sessions adopted before the current one in a join. A late datagram of a session adopted four or more changes earlier starts a session change again, as the specification states.
- The block never sends a COMMIT riding on a message record; every commit is a record of its own, which the specification allows. The cover point of a riding commit is an ignore bin for that reason.
- gfh_hold looks up the slot at `next` for the following cycle, where `next` stays and one further on, and registers the result, so `hold_has_next_i` enters gfh_merge from a flop and is no path between units. After a load of `next` (a join, a rejoin, a retract or the jump over a LOSS range) it reads as held for one cycle, which only delays the start that follows. The live message, the hold drain, the readies and the step and load of `next` stay listed in the timing section of the specification with their split of the period.
- A spill-loss run is parked once `next` has passed every sequence sent to the spill ring, and restarts at the next message sent there, because within a session the ring reports one run until it stores a message again. A message that hold delivers inside a run does not end it. Inside a run, a gap of the lines that lies below the last sequence sent to the ring is still stepped over as part of the run, with no request, if a later message waits.
- `gfh_merge.sv` (about 1,030 lines, 370 of them logic statements and the rest ports, declarations and instance connections), `gfh_rcv.sv` (685 lines, about 300 of them instance connections) and `gfh_arb_line.sv` (669 lines, 100 of them ports) stay past the house size although each has been split into units of one job.
- A run of sequences stored nowhere can still get two LOSS records. When the bucket cuts a request short, the parts of one lost datagram are requested and declared lost separately, and if the output reaches the first part before the second is declared, the merge sends its LOSS and then waits. The reference model reports it as a second LOSS record for one run. `top_u.many_lost_ranges` therefore loses datagrams of one message each, and with lost datagrams of 3 to 6 messages at the default pacing the model stops at the first such pair.
- With hold out of cells, parts that cells block can fill every request entry and the fresh part of the issue stage, so an offer behind them that holds a gap listed again at `next` is never taken, and a next level over `next` can wait behind the rest of its own entry, each part of which times out. gfh_rcv therefore requests the part at `next` through a lane of its own. Once `next` has stood GAP_WAIT and 1,024 cycles with no request in flight over it, the request table, which checks one entry a cycle, tells whether a retry range, a next level in its backoff or a range being declared lost holds `next`. A next level over `next` whose backoff is spent is moved into a free entry and retried there at once. Otherwise the lane asks the gap table for the listed parts from `next`, and a part at `next` found twice, a wait apart, is sent from a free entry, or from the slot of an entry with no request in flight. That request owns nothing, so its timeout only ends it. It counts no attempt and its range is asked again by the lane after the same wait rather than after BACKOFF, as the Gaps and requests section states. With a full table the move of a next level waits for a free entry. `top_u.refusal_in_flight` and `blocked_parts_gap_at_next` (build U) pass with it. On seeds 2 and 3, which the suite does not run, `blocked_parts_gap_at_next` still stops or crawls: on seed 2 the output waits at sequence 69, which the gap table does not list again after a refusal, and on seed 3 it reaches 238 of 501 within the limit.
- Timing at 600 MHz is not met. gfh_hold misses by 166.5 ps after sizing and gfh_merge by 30.8 ps. The refusal of a hold write is decided a cycle ahead and meets its share on both sides, but the write readies of gfh_hold still come from the cell offer of its free lists in the cycle of the write, so the ready round trip misses by about 160 ps, split between the two units. A ready worked out a cycle ahead needs the cell offer of the next cycle, which the takes of the cycle decide late. gfh_hold also misses from `drain_ready_i` and the write valids into its free lists, and gfh_merge by 22.2 ps from `frame_i` to `hold_load_o`. Under the earlier constraints gfh_arb misses by 18.7 ps, gfh_rcv by 3.2 ps on one endpoint and gfh_seq by 769.0 ps (-550.1 ps internal) on the full-width compares of its gap table, whose change to window offsets is not made. gfh_seq_lost now keeps every lost sequence as a bit in 64 words of 32 bits and was not synthesized. The whole-block runs of the RTL before these changes miss by 632.6 ps (build U) and 573.5 ps (build T), and both took longer than the 30 minutes budgeted for `make synth` to reach the netlist (1,920 s and 1,912 s).
- Layout (`make pnr`) has passed on two units only, gfh_out and gfh_rx, both under the earlier constraints, so both need it again. gfh_csr missed twice, and gfh_rply_release and gfh_spill ran past their time limit once each on a loaded host (see Layout). gfh_seq, gfh_arb, gfh_dgram, gfh_merge, gfh_rcv and gfh_hold have not been laid out. `make gate_top` is built and checked on unit netlists but has not run on a whole-block netlist.
- `top_u.random_all.7` passes, but the fault it showed earlier (a request for a range that a line filled after the offer was made) has no check of the new part against the gap table, so it may return on another seed.
- A timeout is spared as no attempt when any cycle of its deadline ran while hold had no cell and no request in flight covered N, not only when that time made it expire. A dead server is then asked again without limit for as long as hold stays full in that way, which no test shows ending.
- Build T has no test of REPLAY_DROPS for an old session's replay, which build U's `old_session_replay_drops` covers.

## Running the checks

The test command is:

```
make lint test elab
```

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on builds U and T, with the waivers and their reasons in `rtl/lint.vlt` |
| `make test` | every unit testbench in `dv/unit/` and every top-level test in `dv/top/tests.txt` (build U) and `dv/top_t/tests.txt` (build T) on its fixed seed, with assertions on, the concurrent checkers of `dv/sva/` bound in, random initial state and line and branch coverage recorded, then the tshark decode of every request datagram that build U sent |
| `make elab` | Yosys reads the whole of builds U and T and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make coverage` | merges the coverage of the last `make test` runs with `verilator_coverage` and fails below 90 percent of lines or branches per build and in total, on an unhit cover point or a failed run |
| `make formal` | the SymbiYosys proofs of `dv/formal/`, one pass or fail line per property |
| `make mutants` | each row of `dv/mutants/mutants.tsv`, planted in a copy of the tree and run against the test named in its row, rows side by side |
| `make synth` | the OpenROAD flow synthesizes `gfh_top_u` (or one unit with `DESIGN_NAME` and `UNIT_FILES`) and reports cells, area, macros and the ten worst paths at the slow corner (outside CI) |
| `make pnr` | the OpenROAD flow lays out one unit (`DESIGN_NAME` and `UNIT_FILES`) to a routed design, times it with extracted parasitics at both corners, and fails on any miss that `syn/pnr_check.sh` reads in the reports (outside CI) |
| `make gate` | the synthesized netlist in Icarus Verilog from unknown state, with the ASAP7 cell models and `dv/macros/` (outside CI) |
| `make gate_unit` | the netlist of one unit from `make synth` (`DESIGN_NAME` and `UNIT_FILES`) in lockstep with its RTL in Verilator, on random inputs for 20,000 cycles after reset with every output compared each cycle (`GATE_QUALIFY` compares a data output only while its valid is set) (outside CI) |
| `make gate_top` | one build U top-level test (`GATE_TEST`, by default `gap_request`) on the synthesized netlist in Verilator, after the cell models that Yosys builds from the Liberty files of the synthesis have been checked against the PDK cell models in Icarus (outside CI) |
| `make model` | the Murphi models in `dv/murphi/` with rumur (outside CI) |

A test that fails on the design as it stands is listed in `dv/known_failures.txt` with its reason. It still runs and its failure is reported, but it is not counted. A surviving mutant listed there as `mutant.MNN` and a failing proof listed as `formal.<proof>` are reported the same way.

The mutants are deliberate test bugs, each planted alone in a copy of the tree. Every row is killed by the test named in it or proved equivalent to the design, the six rows of the top-level tests (M01, M02, M11, M16, M25 and M30) each by its own top-level test. M07, M19 and M23 are proved by SymbiYosys proofs that the changed reset value is never read before a write, and M08 and M24 by eqy, each with its proof in `dv/mutants/equiv/`. M05 is waived with its reason in `dv/mutants/waived.txt`.

The tools are Verilator 5.052, slang, Yosys with `read_slang`, eqy and SymbiYosys, Icarus Verilog, gcc for the register header check, the OpenROAD flow and Verible for formatting. `.ci/run` installs tshark (Debian package `tshark`) for the request decode and ccache, which shares compiled testbench objects between `make test` and `make mutants`. It then runs the test command, `make coverage` and `make formal`, with `make mutants` beside them, and fails if any of the four fails. In a clean clone with an empty HOME on 8 cores, `.ci/run` took 1,073 s, within its half-hour aim, on a host shared with other builds (a load of 4 to 9), with 217 tests passed, 6 listed known failures run, every proof passed and 30 mutant rows killed, proved equivalent or waived. `make model` uses rumur (Debian package `rumur`).

## Repository

| path | contents |
|---|---|
| `rtl/` | the RTL, one module per file, with the file lists `gfh_u.f` and `gfh_t.f` |
| `rtl/common/` | FIFO, skid buffer, reset synchronizer and RAM wrappers |
| `dv/unit/` | unit testbenches of the hardest units and of the common modules |
| `dv/top/`, `dv/top_t/`, `dv/models/`, `dv/refmodel/` | the top-level testbenches of builds U and T, their behavioural models (with the TCP engine of build T) and the transaction-level reference model |
| `dv/gate/` | the gate-level reset check, the Yosys scripts that build the cell models and the flat gate-level model, and the generators of the cell check and the unit lockstep testbenches |
| `dv/murphi/` | protocol and pipeline models |
| `dv/mutants/` | the mutant table and its scripts |
| `dv/macros/` | simulation models of the ASAP7 memory macros |
| `doc/` | the interface specification, the design review, the test plan and the protocol model report |
| `sw/gfh_regs.h` | register offsets and fields for software |
| `syn/` | synthesis configuration and timing scripts for the OpenROAD flow |
