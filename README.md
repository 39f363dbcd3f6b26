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

Every unit of build U is written and wired into `gfh_top_u`, and the block runs end to end at the top level:

- Ethernet, 802.1Q, IPv4 (with options) and UDP parsing on both lines, with group, port and VLAN filters and the IPv4 header checksum checked before any payload passes.
- House datagram decoding into 128-bit message-aligned beats, heartbeats and end of session. A message whose length prefix overruns its datagram leaves with the bytes that are there and the aborted flag on every beat.
- First-copy-wins arbitration with 16 KiB line buffers, the skew window, PENDING copies, duplicate drop and whole-frame skip. Line A wins on equal arrival stamps.
- Speculative release before a frame ends, with COMMIT and RETRACT records and refill from the other line when a frame fails its FCS or UDP checksum, or carries a corrupted sequence.
- Gap recovery. The gap table offers each gap once it is due, answers retries with exactly the parts still listed, relists what the stores refuse and what a DRAM error loses, and hands every lost range to the merge, which delivers what hold or spill has and sends LOSS for the rest.
- Late join from any sequence, with the live feed spilled to DRAM, paced replay, the drain of the spill and the switch to cut-through at the live head.
- Requests with a token bucket, backoff that doubles with each attempt, failover through the servers for exactly the unfilled range, and loss once every usable server has used its attempts.
- A full spill ring reported as LOSS from the first dropped sequence.
- A session change drains the old session, with its stored messages delivered and LOSS for the rest, while the new session is tracked and spilled. The new session is adopted only from a frame that passed every check, once every line that is up has shown it or the skew window has passed.
- END_OF_SESSION with the time and line of its datagram, and the return to IDLE after it. LEAVE stops the output at a record boundary and discards the spill ring by reading it back.
- The register file over AXI4-Lite with the map of the interface specification: live status (state, `next`, live head, spilled, requests, retries, requests in flight, tokens, current server, cut-through-since, line skew), every counter of the specification, and the interrupts with enable and write-one-to-clear. The register header `sw/gfh_regs.h` is checked against the specification's tables in `make test`.

Build T has its session client (`gfh_rply_t`), which logs in at the join and stays logged in, builds Login, Request and Logout, parses the server's messages at any byte offset and back-pressures the TCP engine. `gfh_rcv` names the server. A refused login, a malformed reply, a status error or a closed connection times out every request on the connection, and the client logs out, closes and connects to the server that `gfh_rcv` names for exactly the unfilled range. Both builds release a replayed datagram's messages through one module (`gfh_rply_release`) only after the datagram has passed every check.

## Measured results

Each figure below comes from `make test`, which fails when a target is missed, unless another target is named.

| figure | target | measured | test |
|---|---|---|---|
| Live latency, line A, 8 to 512-byte messages over every payload offset | 10 cycles | 9 cycles worst, 7 mean, 1,366 messages | `top_u.latency_line_a` |
| Live latency, line B | 10 cycles | 9 cycles worst, 7 mean, 1,366 messages | `top_u.latency_line_b` |
| Live latency with line B 10 cycles behind and a frame lost on line A | 10 cycles | 8 cycles worst, 5,600 messages | `top_u.r10_skew_loss_latency` |
| Live latency after an output stall, full-size frames | 10 cycles | 7 cycles worst | `top_u.r1_stall_full_frames` |
| Front end (gfh_rx and gfh_dgram), line beat to message beat | 4 cycles of the budget | 4 cycles worst | `gfh_frontend` |
| Gap request, message lost on both lines, both lines past the gap | gap wait + 16 = 1,216 cycles | 35 cycles | `top_u.gap_request` |
| Gap request, line B 3,000 cycles behind | gap wait + 16 = 1,216 cycles | 1,213 cycles | `top_u.gap_request_lagging` |
| Catch-up from a 10,000-message backlog, live 2/us, pace 6/us, 20 us round trip | 1.1 x backlog/(pace - live) + one round trip = 2,770 us | 1,725 us | `top_u.catchup` |
| Drain of 64-byte messages from DRAM at 120-cycle latency | 90 percent data beats | 92.7 percent | `top_u.drain` |
| Offer to first request byte in gfh_rcv and gfh_rply_u | 10 cycles with gfh_seq | 6 cycles | `gfh_rcv` |
| Build T gap request, session logged in at the join | gap wait + 16 = 1,216 cycles | 35 cycles | `top_t.gap_request` |
| Build T catch-up, the same case as build U | 2,770 us | 1,724 us | `top_t.catchup` |

Synthesis figures are from the OpenROAD flow at the slow corner after synthesis. Unit runs use `make synth DESIGN_NAME=<unit> UNIT_FILES=...`. An input or output path of a unit run is left out where the whole block meets it.

| unit or block | run | worst setup slack | notes |
|---|---|---|---|
| gfh_top_u, whole block | `make synth` | -12,602 ps raw, -2,103 ps after `repair_design`, -1,107 ps on logic paths after sizing | 737,199 cells, 181,992 um2, 232 macros (8 fakeram7_256x256 in hold, 224 fakeregfile_128x64). 4,474 s to the netlist. The raw worst paths start at the reset branch of gfh_seq, where the reset was still used as data in two ports of the gap table (since removed). The worst logic path runs from a claim count of line B in gfh_arb into the hold drain fetch index, 61 cells deep |
| gfh_top_u, reset release | `make synth` (`syn/reset.tcl`) | +1,168 ps slow, +29 ps fast | recovery and removal from each branch of the reset synchronizer, after gain buffering |
| gfh_arb | unit | -499 ps raw, -418 ps after sizing | made before the queue and claim compares ran in parallel |
| gfh_merge | unit | -456 ps, -178 ps internal | the worst internal path runs from the spill lane into `spill_held_q` |
| gfh_seq | unit | -433 ps | every failing path starts at `next_i`; the worst internal path is -29 ps |
| gfh_rply_t | unit | +325 ps | with gfh_dgram and the shared release |
| gfh_rcv | unit | -94 ps | input paths from `next_i` into the per-entry offset subtract; the worst internal path is +174 ps. The run before the deadline push gave +93 ps on the same paths |
| gfh_spill with gfh_axi | unit | +94 ps | |
| gfh_csr | unit | +460 ps | |
| gfh_hold, gfh_dgram, gfh_rx | unit | +25, +44 and +415 ps | |

The whole-block run was made before the last changes to the gfh_arb claim queue, the hold map fetch and the reset ports of the gap table, and before the session change, counter and spill work. The gfh_seq unit run predates the session change. `make gate` passed on the whole-block netlist: from unknown state every control output is known after reset, and the register accesses read back as the register map gives them.

## Known issues

Every test of `make test` passes on the design as it stands except the random test of the recovery unit testbench (`gfh_rcv`), which `dv/known_failures.txt` lists with its reason. The issues below are known weaknesses and parts not yet built.

- A sequence that a store refuses is listed again a few cycles after the refusal rather than in the same cycle (protocol model rule 10), and `gfh_seq` answers adjacent gap entries as separate parts (rule 20). A same-cycle relist would put a path from hold into the gap table update, so it needs the fill to stay listed until a store takes it. Meanwhile a request can retire before its refused sequence is listed again, and the sequence is then requested as a new gap. A retry of the top part of a range never takes the last free request entry, so such a gap always finds one.
- The merge sees a fill claimed by a line only while it leads that line's claim queue. A fill queued behind another claim, or waiting for its beat, is not seen when the merge steps `next` over a declared loss. No test reaches this case.
- A new session that appears while an old session is still draining is not held back as the specification says. Its datagrams wait in the line buffers rather than being dropped and counted. No test covers it.
- When a repeated end-of-session datagram is decoded while the first one still waits in a line buffer, END_OF_SESSION takes the time of the repeat. No test covers it.
- STATE reads IDLE and IDLE is raised at the LEAVE command itself, while the specification has them wait until the output is empty and the DRAM has answered. LEAVING waits for the spill ring to be read back, so JOIN and the registers writable only while idle are refused until then.
- The design counts as DUPLICATES a replay copy at or above the live head and a late copy of a sequence already declared lost. The specification does not name either case, and no test checks them. In the random tests, which do not check counters, DUPLICATES of each line differ from the reference model's count where a frame waits in the skew window while the other line's copy is delivered.
- The TCP engine model cannot yet send a server message whose length does not fit its type, or Data before Login is accepted, so the top-level tests do not reach those two rules. The session client's unit testbench covers both.
- Timing at 600 MHz is not met, after two attempts. Whole-block synthesis (`make synth`) takes 4,474 s to the netlist against its 1,800-second budget, and the worst logic path misses by 1,107 ps after sizing. gfh_seq and its gap table hold 26 percent of the cells and take 38 percent of the technology-mapping time, and they need restructuring before the run can fit its budget. The unit runs of gfh_arb, gfh_merge, gfh_seq and gfh_rcv miss, as the table above gives.
- `gfh_merge.sv` holds about 1,340 lines, past the size at which the house splits a module.
- The first message of a datagram leaves `gfh_dgram` one cycle later when its length prefix ends in the line beat that completes its first 16 bytes. Two lines with different framing (an 802.1Q tag or IPv4 options on one line only) can therefore see line B win an equal stamp. No test covers such a pair.
- The line buffers use `gfh_ram_1r1w` (regfile macros, 64 per line buffer) rather than the planned one-port macros.
- The mutant rows of the top-level tests (M01, M02, M11, M16, M25 and M30) are held in `dv/mutants/pending.txt` and not run. The top-level suite now passes, but the mutant runner plays it one test after another for each row and for the unchanged design, so the rows wait for a runner that plays the suite in parallel.
- The coverage, formal and layout targets are not built.
- `.ci/run` aims at ten minutes and took 963 s (see "Running the checks").

## Running the checks

The test command is:

```
make lint test elab
```

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on builds U and T, with the waivers and their reasons in `rtl/lint.vlt` |
| `make test` | every unit testbench in `dv/unit/` and every top-level test in `dv/top/tests.txt` (build U) and `dv/top_t/tests.txt` (build T) on its fixed seed, with assertions on and random initial state, then the tshark decode of every request datagram that build U sent |
| `make elab` | Yosys reads the whole of builds U and T and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make mutants` | each row of `dv/mutants/mutants.tsv` whose test passes, planted in a copy of the tree and run against that test |
| `make synth` | the OpenROAD flow synthesizes `gfh_top_u` (or one unit with `DESIGN_NAME` and `UNIT_FILES`) and reports cells, area, macros and the ten worst paths at the slow corner (outside CI) |
| `make gate` | the synthesized netlist in Icarus Verilog from unknown state, with the ASAP7 cell models and `dv/macros/` (outside CI) |
| `make model` | the Murphi models in `dv/murphi/` with rumur (outside CI) |

A test that fails on the design as it stands is listed in `dv/known_failures.txt` with its reason. It still runs and its failure is reported, but it is not counted. A surviving mutant listed there as `mutant.MNN` is reported the same way.

The mutants are deliberate test bugs, each planted alone in a copy of the tree. Every row whose test has joined is killed by its test or proved equivalent to the design: M07, M19 and M23 by SymbiYosys proofs that the changed reset value is never read before a write, M08 and M24 by eqy, each with its proof in `dv/mutants/equiv/`. M05 is waived with its reason in `dv/mutants/waived.txt`.

The tools are Verilator 5.052, slang, Yosys with `read_slang`, eqy and SymbiYosys, Icarus Verilog, gcc for the register header check, the OpenROAD flow and Verible for formatting. `.ci/run` installs tshark (Debian package `tshark`) for the request decode and ccache, which shares compiled testbench objects between `make test` and `make mutants`. It then runs the test command and `make mutants`. In a clean clone with an empty HOME on 8 cores, `.ci/run` took 963 s, of which the test command took about ten minutes and the mutants and their proofs, which run beside it, the rest. `make model` uses rumur (Debian package `rumur`).

## Repository

| path | contents |
|---|---|
| `rtl/` | the RTL, one module per file, with the file lists `gfh_u.f` and `gfh_t.f` |
| `rtl/common/` | FIFO, skid buffer, reset synchronizer and RAM wrappers |
| `dv/unit/` | unit testbenches of the hardest units and of the common modules |
| `dv/top/`, `dv/top_t/`, `dv/models/`, `dv/refmodel/` | the top-level testbenches of builds U and T, their behavioural models (with the TCP engine of build T) and the transaction-level reference model |
| `dv/gate/` | the gate-level reset check of the synthesized netlist |
| `dv/murphi/` | protocol and pipeline models |
| `dv/mutants/` | the mutant table and its scripts |
| `dv/macros/` | simulation models of the ASAP7 memory macros |
| `doc/` | the interface specification, the design review, the test plan and the protocol model report |
| `sw/gfh_regs.h` | register offsets and fields for software |
| `syn/` | synthesis configuration and timing scripts for the OpenROAD flow |
