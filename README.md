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
- Speculative release before a frame ends, with COMMIT and RETRACT records and refill from the other line when a frame fails its FCS or UDP checksum, or carries a corrupted sequence. A speculative record that leaves hold while its frame fails ends at the frame's cut with the aborted flag, and `next` returns to the sequencer at once while the RETRACT follows the record.
- Gap recovery. Copies are looked up in the gap table inside a sequence window of two aligned 4,096-sequence blocks around `next`, and a copy outside it is classified against `next` and the head alone. The gap table offers each gap once it is due, answers retries with the parts still listed, relists what the stores refuse and what a DRAM error loses, and hands every lost range to the merge. The merge delivers what hold or spill has, waits for a fill that a line holds claimed anywhere in its buffer, and sends LOSS for the rest.
- Late join from any sequence, with the live feed spilled to DRAM, paced replay, the drain of the spill and the switch to cut-through at the live head.
- Requests with a token bucket, deadlines that stop only for the block's own refusals as the specification gives them, backoff that doubles with each attempt, failover through the servers for exactly the unfilled range, and loss once every usable server has used its attempts. The retry work that holds N is sent before any part above it, and a fill inside any earlier request also pushes the deadline of the request that covers N, since every answer shares the one replay port. A replay copy that a full gap table drops as a split counts as an answer of its server, so it uses up no attempt. Each request asks for no more messages than hold can store in any order of arrival, and each part of a range counts its own timeouts.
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
| Live latency of 8 to 512-byte messages after runs of 1 to 5-byte messages, line B 1 to 40 cycles behind | 10 cycles plus the decoder and arbiter waits that Arbitration and Short messages allow | none over, no margin on 2, 3,656 messages | `top_u.latency_short_runs` |
| Live latency after an output stall, full-size frames | 10 cycles | 7 cycles worst | `top_u.r1_stall_full_frames` |
| Front end (gfh_rx and gfh_dgram), line beat to message beat | 4 cycles of the budget | 4 cycles worst | `gfh_frontend` |
| Gap request, message lost on both lines, both lines past the gap | gap wait + 16 = 1,216 cycles | 34 cycles | `top_u.gap_request` |
| Gap request, line B 3,000 cycles behind | gap wait + 16 = 1,216 cycles | 1,213 cycles | `top_u.gap_request_lagging` |
| Catch-up from a 10,000-message backlog, live 2/us, pace 6/us, 20 us round trip, from the JOIN write taken at the register port to the first cut-through record seen at the output | 1.1 x backlog/(pace - live) + one round trip = 2,770 us | 1,712 us (LIVE_SINCE less JOIN_TIME within one cycle of it) | `top_u.catchup` |
| Drain of 64-byte messages from DRAM at 120-cycle latency | 90 percent data beats | 92.6 percent | `top_u.drain` |
| Offer to first request byte in gfh_rcv and gfh_rply_u | 10 cycles with gfh_seq | 6 cycles | `gfh_rcv` |
| Catch-up of 464-byte messages, each answer sent whole in shuffled order, from the JOIN to cut-through | 1.1 x backlog/(pace - live) + one round trip = 1,662,000 cycles | 1,326,623 cycles (build U), 1,444,526 cycles (build T) | `shuffled_answers_pace` |
| The same case with the answers in order | 1,662,000 cycles | 1,452,926 cycles (build U), 1,485,922 cycles (build T) | `ordered_answers_pace` |
| Catch-up behind 2,500 messages of 100 to 1,450 bytes, each answer sent whole in shuffled order | 826,200 cycles | 435,622 cycles (build U), 700,825 cycles (build T) | `catchup_shuffled_answers` |
| Build T live latency, line A | 10 cycles | 10 cycles worst, 7 mean, 1,366 messages | `top_t.latency_line_a` |
| Build T gap request, session logged in at the join | gap wait + 16 = 1,216 cycles | 34 cycles | `top_t.gap_request` |
| Build T catch-up, the same case as build U | 2,770 us | 1,728 us | `top_t.catchup` |
| Build T drain | 90 percent data beats | 93.2 percent | `top_t.drain` |

Line and branch coverage of the RTL over the runs of `make test`, as `make coverage` reports it:

| scope | lines | branches |
|---|---|---|
| build U, every top-level run | 97.0 percent (1,419 of 1,463) | 97.4 percent (2,822 of 2,896) |
| build T, every top-level run | 96.4 percent (1,472 of 1,527) | 96.2 percent (2,918 of 3,032) |
| total, with the unit testbenches | 97.3 percent (1,509 of 1,551) | 98.0 percent (2,996 of 3,056) |

No line or branch is excluded. Every cover point of the test plan is hit except the bin of a commit riding on a message, which is an ignore bin because the block never sends one. A run of a listed known failure leaves no coverage data and is not counted.

The proofs of `make formal`, at an 8-bit sequence with the formal sizes of the package, with the times of a run alone on the host:

| property | proof | units | result |
|---|---|---|---|
| 1, output order between recovery records | `merge_order` | gfh_merge | proved, k-induction at depth 12, 9 s |
| 2, every accepted message delivered once or dropped as a copy | `seq_once` | gfh_seq | proved, k-induction at depth 6, 122 s |
| 3, token bucket, tick period and requests in flight (R9, R14) | `rcv_bucket` | gfh_rcv, at the full sequence width | proved, 226 s |
| 4, gap requested within GAP_WAIT + 16 cycles | `seq_request` | gfh_seq_offer, and gfh_seq with it | the offer bound of 4 quiet cycles proved, and on gfh_seq a due gap offered within 8 cycles whatever the table edits, proved by k-induction at depth 6, 215 s |
| 5, switch to cut-through | `merge_switch` | gfh_merge | proved, 4 s |

## Timing

Every figure in this section comes from the OpenROAD flow at the slow corner (ASAP7, 600 MHz, 1,667 ps). A unit run synthesizes the package, the common modules and the unit's files, which `syn/units.mk` lists for each unit (gfh_spill with gfh_axi, gfh_rply_u with gfh_rply_release, and gfh_rply_t with a copy of the gfh_dgram files). You synthesize a unit with `make synth DESIGN_NAME=<unit>`. An input or output of a unit run carries 30 percent of the period as external delay, counted from the clock at the unit's registers. A port on a path kept between units carries the other unit's share of the period instead, as the timing section of the specification gives it. The clock carries 50 ps of setup and 20 ps of hold uncertainty. The gfh_seq_table row was measured before the setup uncertainty was added and would lose about 50 ps under it. The rows are of full-size units.

| unit | worst setup slack | cells | area (um2) | macros | worst path |
|---|---|---|---|---|---|
| gfh_seq | +23.0 ps | 190,178 | 22,484 | 0 | between registers, from the port valid registers (`held_q`) through the decision of the ports into the entries of the gap table, 37 cells deep. Under the splits of the timing section of the specification, the results meet by 26.4 ps and the edits to gfh_seq_offer by 73.4 ps, from the mark through the place of the marked entry |
| gfh_seq_table | +103.4 ps, before the setup uncertainty | 110,316 | 13,216 | 0 | the 128 full-width compares of the entries, in a run before the refusal of splits in a full table |
| gfh_seq_lost | +261.4 ps | 33,727 | 4,015 | 0 | from the cursor into the run length, 26 cells deep |
| gfh_seq_offer | +52.1 ps, before the mark met the join input in one gate | 11,987 | 1,767 | 0 | from the join input (`init_i`) to the mark valid, 3 cells deep, within the 700 ps share of the mark. The edits of gfh_seq go straight into registers |
| gfh_merge | +77.5 ps (+88.1 ps internal) | 42,141 | 5,697 | 0 | from hold's busy flag (`hold_busy_i`) 23 cells deep into the byte count of the output channel, and internally from the live lane position 33 cells deep to the same register. The replay beat passes a register stage ahead of its lane, so no path runs from `replay_i` to an output. The worst path between ports runs from the live message (`live_i`) to the head named to hold (`hold_live_ahead_o`) with +161.9 ps |
| gfh_hold | +44.8 ps after sizing | 77,998 | 48,301 | 64 | from `replay_i` 8 cells deep to the live write ready (`live_ready_o`) (`make synth DESIGN_NAME=gfh_hold` with the files above). The write readies meet their share by 44.8 ps and the refusals theirs by 57.9 ps. `drain_ready_i` meets its share by 69.6 ps, 9 cells deep into the free cell count, because the drain keeps the beat after the head in a register and only selects between registers with the pop |
| gfh_arb | +48.3 ps after sizing (`make synth DESIGN_NAME=gfh_arb`) | 180,752 | 58,744 | 128 | from the classification result (`result_i`), which the result row of the timing section of the specification lets arrive at 1,167 ps, 10 cells deep into the head of line B's claim queue. Each outcome of the answer is prepared from registers, and the answer only picks among them. Before sizing the worst path reads -299.8 ps, on the unbuffered nets from a line reader's push flag to the read enables of the beat buffer macros. The replay fill to gfh_rcv (`replay_fill_valid_o`) leaves a register, and gfh_rcv takes it straight into its deadlines |
| gfh_dgram | +61.3 ps after sizing (`make synth DESIGN_NAME=gfh_dgram`) | 35,084 | 7,806 | 12 | from the tkeep of the arriving beat through the parser into the framing flag of a datagram record, 25 cells deep |
| gfh_rcv | +52.5 ps (`make synth DESIGN_NAME=gfh_rcv`) | 132,468 | 17,142 | 0 | from the slot that the issue pipeline holds (`hold_slot_o`) through the entry select and a 32-bit compare into the lowest unasked sequence of a parked entry (`unasked_first_q`), which decides whether a request counts as a retry |
| gfh_spill with gfh_axi | +39.5 ps (`make synth DESIGN_NAME=gfh_spill`) | 102,473 | 22,584 | 29 | from the writer's published count into the last sequence register of the spill front end, 31 cells deep |
| gfh_rply_u | +580.3 ps | 21,560 | 4,694 | 6 | from `replay_ready_i` to `refusing_o` |
| gfh_rply_t | +10.7 ps (`make synth DESIGN_NAME=gfh_rply_t`) | 64,623 | 13,558 | 18 | inside its decoder, from the current parse state (`u_dgram/current`) 28 to 29 cells deep into the queue total and start. The decoder is a copy of gfh_dgram, unchanged, but its mapping moves with every change to the session client, and its slack has ranged from -37.9 to +90.1 ps |
| gfh_rply_release | +519.2 ps | 18,045 | 4,241 | 6 | from the read pointer to `space_o` |
| gfh_control | +176.2 ps (`make synth DESIGN_NAME=gfh_control`) | 3,743 | 474.3 | 0 | from the replay drop count of gfh_rply_u (`replay_drops_i`) 10 cells deep into the events for gfh_csr (`events_o`), between ports |
| gfh_seq_relist | not reported, because `syn/sta.tcl` stops with a crash of OpenROAD (see Known issues) | 7,415 | 1,085.0 | 0 | |
| gfh_csr, gfh_rx, gfh_out | see Layout | | | | |

Plain `make synth` takes both builds whole, side by side, each within the budget of 1,800 s (`SYNTH_LIMIT`) for synthesis, setup timing and reset timing together. Yosys and ABC run single-threaded, so a whole block is mapped in pieces, `SYNTH_JOBS` (default 4) at a time: each unit of the `SYNTH_PARTS` list of `syn/units.mk` alone with the parameters that its instance has, and the rest with those units as black boxes. The netlists are then joined through the flow's `SYNTH_NETLIST_FILES` and timed as one block by `syn/sta.tcl`, and `syn/reset.tcl` times the reset release after gain buffering. The run checks that the joined netlist links, that its cell count is the sum of the pieces, and fails on a negative setup slack after sizing or a negative release slack. The setup and reset timing each hold about 5 GB, and `SYNTH_TIMING_JOBS=1` runs them one after the other.

Build U of the present RTL (`make synth DESIGN_NAME=gfh_top_u SYNTH_JOBS=4 SYNTH_TIMING_JOBS=1`, on a host loaded to 6 by layouts) maps to 954,402 cells with 268 macros. Its pieces took 991 s, the longest being the compare stage of gfh_seq at 670 s, and the joined netlist was written after 1,063 s. The budget then ended in setup timing, so the run failed (see Known issues). The scripts run alone on the joined netlist of an earlier run of the same RTL (955,673 cells, 218,389 um2) gave:

- setup timing (`syn/sta.tcl`) in 535 s: -299.1 ps before sizing on 740 endpoints, all of the worst in gfh_arb, from a line's push flag 16 cells deep into the read enables of its beat buffer macros, and +20.3 ps after sizing, inside the replay decoder of build U (`u_dgram_replay/current` to `start`, 27 cells deep), then +39.5 ps in gfh_spill (`u_write/published_o` to `u_front/prev_seq_q`, 31 cells deep),
- reset timing (`syn/reset.tcl`) in 950 s, of which gain buffering of the whole block took 777 s: the release meets recovery and removal by +1,372.0 ps at the slow corner and +9.3 ps at the fast corner.

Build T has not been synthesized whole in this form. `make gate` passed on netlists of an earlier RTL of both builds: from unknown state every control output is known after reset, and the register accesses read back as the register map gives them.

For the gate-level runs in Verilator, Yosys builds each ASAP7 cell from the Liberty files that synthesis used. `make gate_top` checks all 192 of these cells against the PDK Verilog models in Icarus (53,853 known outputs, no difference). `make gate_unit` ran the netlists of gfh_out (5,262 cells) and gfh_csr (20,226 cells) in lockstep with their RTL for 20,000 cycles of random inputs with no output different. `make gate_top` has not run on a whole-block netlist.

Every array over 4,096 bits sits behind a RAM wrapper (`rtl/common/gfh_ram_1p.sv`, `gfh_ram_1r1w.sv`), which tiles one-port arrays from `fakeram7_256x256` and two-port arrays from `fakeregfile_128x64` (64 bits by 128 words). Build U holds 268 macros:

| RAM | unit | words x bits | macros |
|---|---|---|---|
| hold data, 8 banks | gfh_hold | 256 x 256 each | 8 of `fakeram7_256x256` |
| hold map, links and free lists, one of each per write port | gfh_hold | 512 x 165, 1,024 x 10, 1,024 x 10 | 56 |
| line buffer beats and entries, one of each per line | gfh_arb | 1,024 x 135, 1,024 x 300 | 128 |
| decoder beat buffer, message queue and datagram records, three decoders | gfh_dgram | 4 x 128 x 64, 4 x 128 x 56, 32 x 230 | 36 |
| output FIFO | gfh_out | 128 x 285 | 5 |
| spill write buffer, block table, index entries and unpack data | gfh_spill | 256 x 128, 32 x 256, 16 x 257, 256 x 128 | 17 |
| DRAM read reorder buffer | gfh_axi | 512 x 129 | 12 |
| replay release buffer | gfh_rply_release | 256 x 142 | 6 |

## Layout

The whole block maps to about 955,000 cells, far more than the OpenROAD flow can route on a 24 GB host, so layout is made unit by unit, each with its own RAM macros, from the same `syn/config.mk` and `syn/constraint.sdc` that synthesis uses, at 600 MHz with the slow (WC) and fast (BC) corners. In a unit run every port budget counts from the clock as it reaches the unit's registers, because the units hang off one balanced tree. An output must not change before the 20 ps hold uncertainty has passed and an input is credited with that earliest arrival, so hold between units is met when each unit meets it in its own run. `rst_ni` of a unit run stands for a branch of the reset synchronizer and is timed as an input, so the release of the unit's reset tree is checked for recovery and removal. `gfh_core`, `gfh_arb_seq`, `gfh_merge_store` and the two tops only connect units. Their logic lies in `gfh_control` (the reset synchronizer of every unit, session records, join and leave state, the DRAM bursts open, the gap count and the status and events for `gfh_csr`) and `gfh_seq_relist` (the run of refused sequences), which are laid out like any other unit.

Plain `make pnr` lays out every unit of `PNR_UNITS` in `syn/units.mk`, `PNR_JOBS` (default 1) at a time on `PNR_CORES` cores each (by default the host's cores shared among the jobs), each with the settings that `syn/units.mk` gives it, and fails if any unit misses. `make pnr DESIGN_NAME=<unit>` lays out one unit with the same settings. Each run goes through the flow to its final report, then `syn/signoff.tcl` on the routed design with extracted parasitics, then `syn/pnr_check.sh`, which fails on any miss or on any report section it cannot find. A unit passes when every net is routed, the router reports no DRC violation, no setup, hold, recovery or removal slack is negative at either corner, and the flow ends within `PNR_LIMIT` (7,200 s). A detailed router held about 16 GB for a unit of 45,000 cells here, so on a 24 GB host you run one unit at a time.

A unit past 40,000 cells is laid out at reduced sizes, set by `-D GFH_REDUCED` (the reduced branch of the sizes in `rtl/gfh_pkg.sv`) and by parameters of the unit's top. Only counts and depths shrink. Every width, pipeline stage and port keeps its full-size form, and the worst full-size path of each unit is still present at the reduced size.

| unit | cells at full size | reduced sizes | cells reduced | worst setup slack reduced (`make synth` with the unit's settings) |
|---|---|---|---|---|
| gfh_seq | 190,178 | gap table of 4 entries, 2 fill runs | 50,018 | +122.2 ps |
| gfh_arb | 180,752 | line buffers of 256 beats, 256 entries and 8 frames | 127,916 | +20.9 ps |
| gfh_rcv | 132,468 | 2 request entries, hold window 128 | 45,870 (at a hold window of 256) | +119.0 ps |
| gfh_spill with gfh_axi | 102,473 | 128-word write buffer, 64-word unpack buffer, 2 index reads, 8 DRAM reads and 4 writes in flight | 89,104 | +69.6 ps |
| gfh_hold | 77,998 | hold window 128, 512 cells, 2 banks, 4 drain entries | 31,603 | +49.6 ps |
| gfh_rply_t | 64,623 | 2 datagrams in release, 2 recent decoder beats, 4 decoder queue entries | 45,307 | +18.4 ps |

The table below gives the last layout of each unit. Cells leave out fillers, decaps and tap cells, and slack is the worst over every timed path, ports included. No ECO or metal change was made to any layout, so the tree holds no such script.

| unit | cells | area (um2) | macros | utilization | WC setup | WC hold | BC setup | BC hold | DRC | flow time | result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| gfh_rx | 4,896 | 631.1 | 0 | 44.4 % | +80.9 ps | +13.0 ps | +705.2 ps | +7.5 ps | 0 | 544 s | passed, not run again since |
| gfh_out | 8,839 | 2,504.3 | 5 | 43.4 % | +223.5 ps | +34.5 ps | +543.6 ps | +11.3 ps | 0 | 1,418 s | passed, not run again since |
| gfh_csr | 27,651 | 3,808.4 | 0 | 46.4 % | +81.5 ps | +25.1 ps | +596.2 ps | +7.6 ps | 0 | 3,068 s | passed, not run again since |
| gfh_dgram | 39,911 | 8,265.2 | 12 | 42.5 % | +14.9 ps | +69.9 ps | +569.1 ps | +8.4 ps | 0 | 4,445 s | passed, not run again since |
| gfh_merge | 47,324 | 6,175.5 | 0 | 43.9 % | +9.8 ps | +42.3 ps | +174.6 ps | +22.1 ps | 0 | 5,909 s | passed, not run again since |
| gfh_rply_u | 24,408 | 5,033.8 | 6 | 42.2 % | +253.2 ps | +49.1 ps | +530.1 ps | +13.4 ps | 0 | 2,449 s | passed, not run again since |
| gfh_seq_offer | 13,763 | 1,923.0 | 0 | 22.5 % | +14.9 ps | +23.5 ps | +87.5 ps | +8.7 ps | 0 | 2,814 s | passed |
| gfh_seq_relist | 7,737 | 1,140.5 | 0 | 42.3 % | +378.9 ps | +51.6 ps | +579.4 ps | +24.8 ps | 0 | 5,163 s on one core | passed |
| gfh_control | 5,715 | 628.4 | 0 | 53.8 % | +81.6 ps | +48.2 ps | +368.2 ps | +23.1 ps | 0 | 2,545 s on two cores | passed |
| gfh_hold, reduced | | | 26 | | | | | | | | failed in clock tree synthesis, see below |
| gfh_rply_t, reduced | 45,307 at synthesis | | 18 | | | | | | | stopped in detailed routing at 6,756 s | failed |
| gfh_seq, reduced | 50,018 at synthesis | | 0 | | | | | | | stopped in detailed routing at 7,200 s | failed |
| gfh_rcv, reduced | 45,870 at synthesis | | 0 | | | | | | | stopped in detailed routing at 7,200 s | failed |
| gfh_seq_lost | 33,543 | 4,140.6 | 0 | 41.4 % | -0.1 ps | +68.3 ps | +518.1 ps | +23.9 ps | 0 | 4,394 s | failed |
| gfh_arb, reduced | 127,916 at synthesis | | 32 | | | | | | | | not run |
| gfh_spill with gfh_axi, reduced | 89,104 at synthesis | | 16 | | | | | | | | not run |

"Not run again since" marks a layout made before the last change to the flow settings or to the unit. None of those changes reaches these units' netlists or settings, except that gfh_dgram gained two parameters whose defaults keep its logic, and `make pnr` now gives each unit the hold repair margin it passed with. Recovery and removal of the reset release are met at both corners in every finished run. These runs shared the host with simulations and other layouts, at loads of 4 to 11 on 8 cores.

gfh_dgram, gfh_merge, gfh_rply_u and every unit laid out after them except gfh_seq_offer repair hold to 25 ps (`HOLD_SLACK_MARGIN=25`), because repair sees global-route parasitics and the extracted fast corner landed a few picoseconds below them with the default 10 ps on macro inputs whose clock pins see the clock late.

gfh_seq_offer has 5,966 ports, which M4 and M5 alone can only place around a die that its cells fill to 9 percent. With pins on M4 and M5 only, its layouts missed setup from the join input (`init_i`) to the mark valid (`mark_valid_o`), a path between ports with 150 ps between the port budgets of the mark, of which the buffer that drives the join input to its many loads across the wide die took 116 ps (-167.8 ps with the two pins placed together, -24.2 ps without). The mark now meets the join input in a single gate, and the pins also use M6 and M7, which lets the die be filled to 20 percent. With hold repaired to 25 ps, that layout met the path but missed setup at the slow corner by 2.0 ps from an edit input (`joined_i`), which the timing section lets arrive at 1,450 ps, straight into its register behind four hold buffers, because the input is credited with the earliest arrival of 20 ps. gfh_seq_offer therefore repairs hold to the flow's 10 ps, and its layout (`make pnr DESIGN_NAME=gfh_seq_offer`) passes at both corners.

gfh_hold at its reduced size missed hold in clock tree synthesis: the repair stopped at its buffer limit after 7,785 hold buffers, at -36.8 ps into the write data of a bank RAM macro. Its large macros shared a clock leaf four at a time, up to 300 um down their clock wires, and were about 160 ps late for hold. With two macros to a leaf the repair meets hold at 25 ps with 5,555 buffers, but leaves -60.8 ps of setup at the live refusal (`live_refuse_o`) after clock tree synthesis. That layout was stopped in its first pass of detailed routing, which after 37 minutes held 18.4 GB with 6,564 violations still open.

The detailed routers of gfh_rply_t, gfh_seq and gfh_rcv were held back at times so that only one ran at once within the host's memory, and the flow's limit ended each of them in detailed routing. gfh_arb and gfh_spill are past what the host can route even at their reduced sizes, by the memory and time seen on the units above.

gfh_seq_lost (`make pnr DESIGN_NAME=gfh_seq_lost`) routes cleanly and meets hold, but misses setup at the slow corner by 0.1 ps on one internal path, from the cursor 26 cells deep into the run bits (`cursor_q` to `bits_q`), which synthesis met by 261.4 ps before placement buffered it. A second run that repaired setup to a 20 ps margin (`SETUP_SLACK_MARGIN=20`), on two cores beside other work, was ended by the flow's limit in its final report.

## Known issues

The block is not ready for a release. Recovery still crawls and miscounts under random traffic and with hold full of live messages, two live latency cases with both lines carrying every datagram miss the 10-cycle target, and neither `make synth` nor `make pnr` passes. The tests that fail on the design as it stands are listed in `dv/known_failures.txt` with their reasons, and the items below give what is known of each cause, then the limits that no test shows.

- A sweep of `random` and `random_all` on seeds 21 to 35 outside the suite, 59 runs over both builds, failed on 12, none in a LOSS that the reference model rejects. The causes of seven are mended. In build U on seed 35 the part at N went to a silent server again and again (F49), in build T on seed 34 the output waited inside a speculative run for good (F51), in build T on seeds 26 and 33 replay FRAMES and REQUESTS were one off at a connection failure (F52, F53), and the DUPLICATES bounds of build U `random` on seeds 33 and 35 and build T `random_all` on seed 30 were too tight in the counter model. On the present tree `top_u.random_all.35` fails `OneOwner` (F50, listed), and `random_all` of build U on seed 30 and of build T on seed 28 pass without a change traced to them. `random_all` of build T on seed 22 (to 713 of 3,047), of build U on seed 28 (to 1,722 of 2,847) and of build T on seed 32 (to 1,214 of 3,408, where an earlier tree failed `OneOwner`) crawl until the test's budget ends, with causes not traced. In the suite, `top_u.random_all.13` and `top_t.random.12` crawl because the gap table is full of gaps above the catch-up gap and each shuffled answer that would split the catch-up gap is dropped (Full gap table, F48), and are listed.
- A replay copy that a full gap table drops as a split pushes the deadlines and spares the timeout of its request as a refused answer does (Gaps and requests), so `split_answers_full_table` of both builds, in which the answers inside the catch-up gap are dropped that way, delivers everything with no FAILOVER, and `top_u.relist_beside_flight_full` and `top_u.full_table_shuffled_answers` pass. The timeout of a request from whose range a store refused a message while it lay above N counts no attempt. The refusal that marks the request also covers a line copy that hold refused, so a request can be spared in that way although its server never answered. Keeping a relisted range out of requested entries, with the gap wait held for it, stopped `blocked_parts_gap_at_next` of both builds, so the gap table still joins such a range to a touching requested entry.
- `reordered_answers_attempts` (both servers answer every request with each answer datagram delayed by up to 3,000 cycles in shuffled order, ATTEMPTS 3) passes in both builds, build U on seeds 1 and 3. A timeout counts no attempt once N has reached a sequence that a store refused from its answer (see Gaps and requests).
- The gap table merges a range listed again after a refused fill with a touching entry that is already requested, clears its requested mark and offers the merged range again at once. gfh_rcv therefore gives each sequence one owner among its entries (see Gaps and requests). A part stops below another entry's range, a fresh part that starts inside another entry's retry work, next level or lost range moves past it, and a fresh part that another entry's range cuts short is not parked, so the offer behind it waits until the part is sent. `OneOwner` (`dv/sva/gfh_sva_owner.svh`) checks in every top-level run of both builds that no two entries hold overlapping ranges. Only `top_u.random_all.35` and `next_level_two_owners` of both builds fail it (see the item on next levels below). In a full table an entry's next level still joins its retry work into one range, and that range also spans the sequences between the two, which another entry may have taken since. Both top-level testbenches fail a request that asks again for a sequence while an earlier request covering it is within its REQUEST_TIMEOUT (`top_t.random.16`, outside the suite, failed that check on an earlier RTL). A new gap at the head that meets a full table merges into the top entry in the same way.
- A request asks for no more messages than hold can store in any order of arrival, each sized by the largest message seen lately (Gaps and requests). With it, the catch-up case of the performance targets with each answer sent whole in shuffled order reaches cut-through within its bound in both builds (`shuffled_answers_pace`). Sizing every message by the largest one lately seen makes requests small when message sizes vary widely. The room also counts answers that arrive in order and go straight to the output, so with hold full of live messages each round trip asks for one message at N, and `catchup_hold_full` of both builds (a late join behind 500 messages with hold full and DRAM errors) crawls far past its bound (F55, listed). `ordered_answers_large` (the catch-up case with 482-byte messages in ordered answers, where the room caps the messages in flight at 128) meets its target of 1,662,000 cycles in both builds.
- A timeout is spared as no attempt when any cycle of its deadline ran while hold had no cell and no request in flight covered N. A dead server can then be asked again without limit while hold stays full in that way. `dead_server_hold_full` of both builds, in which the other server is alive, passes.
- A full line buffer loses a copy with its frame, counted under DROP_BUFFER_FULL of its line. A line message that reaches the merge at or below the last spilled sequence and finds no cell in hold is dropped and listed again, and no counter counts it (Joining a session). This happens to a first copy that waited in a full line buffer while the other line's fills of the gap above it were spilled, so `first_copy_slow_dram` bounds DROP_BUFFER_FULL from below only by the frames whose missing messages all came through replay. On seeds outside the suite the bound fails: on seeds 2 and 6 of build T and 6 of build U, a line B frame that passed delivers all its messages but the first, which line A's copy supplies about 700 cycles later with no request, and on seed 4 of build T line B DUPLICATES reads 1 against 0, nine cycles after line A's copy of a frame that line B's buffer lost. Neither case is traced.
- RETRIES counts a request that asks again for part of an earlier request's range. A parked fresh part keeps its lowest unasked sequence, so a request sent from it counts only when it starts below that sequence. RETRIES can read low: a part at N sent again from a free entry or a borrowed slot after its request timed out, and a gap listed again and then asked for as a fresh part, are not counted. The counter model's bounds allow both.
- The ports show neither which copies hold refused nor which answers a full gap table dropped as splits, so the reference model judges a LOSS conservatively. A sequence counts as having arrived only through a good line copy that came as NEW or AHEAD, which needs no listed gap and is always stored. A server that answers every request counts as able to supply a sequence only until it has been asked for it ATTEMPTS times since the join, because a refusal inside the request that covers N still counts an attempt. A LOSS of a sequence that a refused replay copy or line fill had brought is therefore accepted. `random_all` checks no LOSS only against the answers that the reliable servers really sent. A LOSS counts against it only while some reliable server has fewer than ATTEMPTS requests for the range that brought back no good datagram of it.
- A merged entry of a full gap table lists sequences that were already accepted. A line copy of such a sequence that the table refuses as a split counts under GAP_SPLITS_REFUSED and not under DUPLICATES (Counters), so the counter check of the random tests lowers each receiver's low bound of DUPLICATES by GAP_SPLITS_REFUSED. A copy of such a sequence at one end of a merged entry, or inside one once the table has room, is taken as a fill and counted under neither, and the check allows for it only as far as GAP_SPLITS_REFUSED gives room.
- `latency_two_lines` of both builds meets the live latency target with line B 5 to 1,500 cycles behind, but with line B 2 cycles behind, 13 of 751 messages of 17 bytes take 11 to 22 cycles. Line B's copy of the datagram 262 to 265 is stamped a cycle before line A's and wins it, but its frame ends 12 cycles after line A's. Its frame result reaches the arbiter 6 cycles after its tlast, and the tracker answers line A's next datagram PENDING until line B's frame resolves, as Speculation and failed frames requires, so 266 is classified 11 cycles after that result. The arbiter alone cannot meet the target here. Only line B's run may be on the output until its COMMIT, which leaves the output 3 cycles after its frame event leaves the arbiter, and that event leaves a register a cycle after the frame result at the earliest. Line A's 267 has its last byte 3 cycles after line B's tlast, so behind the COMMIT and the two beats of 266 it leaves 11 cycles after its last byte at best, even if the tracker classified line A's next datagram while line B's frame is open. In runs of the same test outside the suite with line B 1 to 4 cycles behind, line A's messages complete up to 24 cycles before line B's winning frame of the previous datagram ends and take up to 47 cycles.
- `latency_close_lines` of both builds (both lines carry every datagram, line B 1 to 5 cycles behind, messages of 8 to 40 bytes, the framing of each line drawn apart) misses the live latency target: five of the first 4,111 records take 12 to 29 cycles, because a message waits in the arbiter behind the other line's frame of the datagram before it until that frame resolves (Speculation and failed frames). At record 4,344 the run stops on a copy of line A that wins where the reference model expects line B's copy, whose first 16 bytes were stamped a cycle earlier. Neither cause is mended (F56, listed).
- LINE_SKEW is measured from the copies as the decoders pass them on. A copy lost on the other line holds the measurement open for 65,535 cycles, as Status gives it, so after a loss on one line LINE_SKEW can keep its last value for that long. `line_skew_phases` of both builds checks the skew in 12 phases from -40 to 20 cycles.
- `latency_short_runs` of both builds (runs of 1 to 5-byte messages on line A, line B 1 to 40 cycles behind) passes, but with no margin on two messages on seed 1. Its bound adds to the 10 cycles the decoder and arbiter waits that the Arbitration and Short messages sections allow, including the wait behind the other line's copies of a datagram already delivered while that line has taken a later datagram, so it does not show the miss of `latency_two_lines`. The ports do not show when a copy leaves a line buffer, so the test stands in the other line's next header step for it.
- The claim-once proof of property 2 assumes two rules of the neighbours. A retract reaches the sequencer within 4 cycles of the failure, and a line that asks without the speculative mark while its frame is open then commits that frame. `NextBack` and `PassedFrameCommits` in `gfh_sva_once` check both in every top-level run.
- The gap request proof of property 4 on gfh_seq runs inside the claim-once harness of property 2 and takes its rules, so every message carries stamp 0 and a gap listed by a message is first seen at stamp 0. It also keeps every entry younger than half the 8-bit stamp range (the table compares ages only within that range) and GAP_WAIT below 64. The request window starts at the lowest next of the last three cycles, since the offer unit judges an entry against next as it stood two cycles earlier. The count of the bound starts again while a merge of several entries holds the widened entry over the ones it has yet to take in, and it pauses in a cycle in which a lower part of a gap split by a fill is offered.
- A run of sequences stored nowhere can get two LOSS records when the bucket cuts a request short and the parts of one lost datagram are declared lost separately. `top_u.many_lost_ranges` therefore loses datagrams of one message each.
- The request lane at `next` (see Gaps and requests) lets `blocked_parts_gap_at_next` pass in both builds on its suite seed and on seeds 2 and 3.
- A fresh part that has waited more than 16 cycles since its offer is checked against the gap table before it is sent. `top_u.random_all.7` asked for 937 to 945 at cycle 135,000 from an offer that gfh_seq had made at cycle 1,143, which waited behind the join backlog while line A filled those sequences. A part sent within 16 cycles of its offer is not checked.
- gfh_rply_release writes its buffer from a register stage and waits a cycle to read a beat still in that stage. The decoder never sends a beat and its datagram's end in one cycle, so no test reaches the wait.
- `make synth DESIGN_NAME=gfh_seq_relist` fails. OpenROAD crashes (signal 11, in its path expansion) while `syn/sta.tcl` looks for the worst internal path, after it has counted no failing endpoint, so the script reports no slack for this unit. Its layout times it (see Layout).
- Some signals pass between two units through gates of `gfh_control` or `gfh_seq_relist` with no flop on either side: the status and events into gfh_csr, the gating of offers, the join and session changes, the end of a session, the seen flags of the decoders, the output stall and the state of the session client, and the restart and hurry of the offer and loss units. These gates sat in `gfh_core` and `gfh_arb_seq` before. The Timing between units section of the specification has no row for these paths, so each unit run gives them its default port budget of 500 ps and nothing checks the sum. Only whole-block synthesis times them end to end.
- Plain `make synth` fails. A whole block needs more than its budget of 1,800 s: build U of the present RTL took 1,063 s to its joined netlist, then 535 s of setup timing and 950 s of reset timing measured alone, about 2,550 s in all one after the other. Gain buffering of the whole block for the reset release takes 777 s of that. Build T was not run whole. The joined netlist of build U meets setup after sizing by 20.3 ps (see Timing).
- The unit runs meet 600 MHz, several with thin margins for a layout, which lost 67.7 ps against synthesis on gfh_merge: gfh_seq by 23.0 ps, gfh_rcv by 52.5 ps, gfh_arb by 48.3 ps after sizing, gfh_rply_t by 10.7 ps, gfh_hold by 44.8 ps and gfh_merge by 77.5 ps. gfh_seq meets at its ports only under the splits that the timing section lists for next, the results and the edits between gfh_seq and gfh_seq_offer, and its port margins of 26 to 76 ps are thin for a layout. The worst paths of gfh_rply_t lie inside its decoder, a copy of gfh_dgram, whose mapping moves with any change to the session client: with the decoder unchanged, its slack has ranged from -37.9 to +90.1 ps.
- Plain `make pnr` fails. Layout passes on gfh_rx, gfh_out, gfh_csr, gfh_dgram, gfh_merge, gfh_rply_u, gfh_seq_offer, gfh_seq_relist and gfh_control only (see Layout). gfh_seq_lost misses setup at the slow corner by 0.1 ps on an internal path. gfh_hold at its reduced size failed hold repair in clock tree synthesis with four macros to a clock leaf, and with two to a leaf leaves -60.8 ps of setup at `live_refuse_o` after it and was stopped in detailed routing. gfh_rply_t, gfh_seq and gfh_rcv at their reduced sizes were stopped by the time limit in detailed routing, and gfh_arb (127,916 cells) and gfh_spill (89,104 cells) stay past what a 24 GB host routes at their reduced sizes. gfh_merge passes with 9.8 ps of setup slack at the slow corner, between two ports. The hold budget of the ports is paid in hold buffers, which the flow's repair inserted 1,706 times in gfh_out and 1,987 times in gfh_csr.
- `gfh_merge.sv` (about 1,220 lines), `gfh_rcv.sv` (817), `gfh_arb_line.sv` (1,140) and `gfh_rcv_table.sv` (813) stay past the house size, mostly in ports, declarations and instance connections, and in gfh_arb_line the outcomes of the classification answer that it prepares from registers. `gfh_rcv_issue.sv` (1,166) holds the whole request issue pipeline with its checks against the other entries.
- The pipeline model of gfh_seq with the relist of refused fills ran past five minutes (851 s loaded, 2,999 s on two threads with the hold of rule 17), so `make model` cuts it.
- Each part of a next level counts its own timeouts, and in a full table a part that times out joins its entry's level, which keeps the lower count (Gaps and requests). `next_level_part_attempts` shows the parts keeping their counts. `silent_server_part_at_next` reaches the full table in which the part at N joins a level with another count, and the part at N keeps its own count there. A part above N that joins its entry's level across sequences that another entry took from it gives them two owners, which `top_u.random_all.35` and the directed `next_level_two_owners` of both builds show (known failures).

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
| `make synth` | the OpenROAD flow synthesizes both builds whole, in pieces side by side (or one top or unit with `DESIGN_NAME`), reports cells, area, macros and the ten worst paths at the slow corner, times the reset release of a whole block, and fails past 1,800 s or on a negative slack (outside CI) |
| `make pnr` | the OpenROAD flow lays out every unit of `syn/units.mk` (or one with `DESIGN_NAME`) to a routed design, times each with extracted parasitics at both corners, and fails on any miss that `syn/pnr_check.sh` reads in the reports (outside CI) |
| `make gate` | the synthesized netlist in Icarus Verilog from unknown state, with the ASAP7 cell models and `dv/macros/` (outside CI) |
| `make gate_unit` | the netlist of one unit from `make synth` (`DESIGN_NAME` and `UNIT_FILES`) in lockstep with its RTL in Verilator, on random inputs for 20,000 cycles after reset with every output compared each cycle (`GATE_QUALIFY` compares a data output only while its valid is set) (outside CI) |
| `make gate_top` | one build U top-level test (`GATE_TEST`, by default `gap_request`) on the synthesized netlist in Verilator, after the cell models that Yosys builds from the Liberty files of the synthesis have been checked against the PDK cell models in Icarus (outside CI) |
| `make model` | the Murphi models in `dv/murphi/` with rumur (outside CI) |

A test that fails on the design as it stands is listed in `dv/known_failures.txt` with its reason. It still runs and its failure is reported, but it is not counted. A surviving mutant listed there as `mutant.MNN` and a failing proof listed as `formal.<proof>` are reported the same way.

The mutants are deliberate test bugs, each planted alone in a copy of the tree. Every row is killed by the test named in it or proved equivalent to the design, the six rows of the top-level tests (M01, M02, M11, M16, M25 and M30) each by its own top-level test. M07, M19 and M23 are proved by SymbiYosys proofs that the changed reset value is never read before a write, and M08 and M24 by eqy, each with its proof in `dv/mutants/equiv/`. M05 is waived with its reason in `dv/mutants/waived.txt`.

The tools are Verilator 5.052, slang, Yosys with `read_slang`, eqy and SymbiYosys, Icarus Verilog, gcc for the register header check, the OpenROAD flow and Verible for formatting. `.ci/run` installs tshark (Debian package `tshark`) for the request decode and ccache, which shares compiled testbench objects between `make test` and `make mutants`. It then runs the test command, `make coverage`, with `make formal` and `make mutants` beside them, and fails if any of the four fails. Each proof has a limit of 600 s, and the gap request proof 1,200 s. In a clean clone with an empty HOME, `.ci/run` of the present RTL with `JOBS=6` took 2,450 s on an 8-core host that also ran two small layouts: 298 tests passed and the 11 listed known failures ran, 30 mutant rows were killed, proved equivalent or waived, every proof passed (the gap request proof in 361 s beside the tests) and `make coverage` passed. An earlier tree took 1,860 s on a quiet host with every core. `make model` uses rumur (Debian package `rumur`).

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
