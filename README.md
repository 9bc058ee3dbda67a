# Hibbing-FH

Hibbing-FH is a market-data feed handler block for a low-latency trading NIC ASIC. It receives four 25GbE ports, arbitrates the A and B lines of 64 sequenced multicast channels, recovers lost messages, reorders them in a shared buffer and writes them as records into 16 host rings over a 512-bit AXI4 master. The whole block runs on one 320 MHz core clock and targets ASAP7.

```
 MAC 0..3 ----> rx_parse x4 --> frame x4 --+
                                           +--> seq x2 <--> gap x2 <--> buf
 recovery ----> recov --------> frame4 ----+        |
 stream           |                                 v
                  |                              fanout --> sched --> ring --> AXI4 master, 512 bit
                  |                                                    ^  |
                  +------------- request records ----------------------+  +--> irq[16:0]

 AXI4-Lite ---> regs (configuration, tables, statistics)
```

## Features

The block is designed with these features:

- four 128-bit AXI4-Stream receive ports parsing Ethernet with one 802.1Q tag, IPv4 with header checksum and UDP, and a 256-entry four-way group table with a stash per port
- 64 sequenced channels, each with one of eight framing profiles and sequence numbers that count messages or packets
- A/B first-arrival arbitration at message granularity, or A only or B only per channel
- up to four open gaps per channel, a gap window for the other line, and recovery by retransmission request (64 contexts with timeout and retry) or by snapshot
- a 1 MiB reorder buffer of 16,384 cells of 64 bytes, with a reserved minimum and a capped share per channel
- 16 host rings and one request ring, served by deficit weighted round robin with a guaranteed minimum per ring and an urgent class
- low-latency or write-combining mode per ring, up to 256 outstanding AXI4 write bursts of at most four beats and 512 beats in all, publish on timer, free-space threshold or urgent record, and one interrupt per ring
- AXI4-Lite registers for configuration, tables and statistics

## Status

The top level hfh is built with every unit and runs end to end: a message travels from a MAC port through hfh_rx_parse, hfh_frame, the lane arbiter and pipeline of hfh_seq, the provisional run and drain of hfh_gap over hfh_buf, and hfh_delivery (hfh_fanout, hfh_sched, hfh_ring) to its record in a host ring, configured through hfh_regs with the customer's calls. Lost messages are requested through the request ring by hfh_recov, and the answers on the recovery stream pass the fifth hfh_frame into their lane as line R, by retransmission or by snapshot. make lint and make elab pass with hfh as the only top of both shipped builds.

| unit | tests in make test | state |
| --- | --- | --- |
| hfh_ram_1r1w, hfh_ram_sp, hfh_reset_sync | ram_1r1w, ram_sp, reset_sync | pass |
| hfh_rx_parse | rx_parse, rx_parse_smoke | pass |
| hfh_frame | frame, frame_smoke | pass |
| hfh_seq | seq_judge, seq_session, seq_smoke | pass |
| hfh_gap, hfh_buf | gap_smoke, buf_smoke, buf | gap_smoke and buf_smoke pass, buf is listed as known failing |
| hfh_recov | recov_smoke | pass |
| hfh_regs | regs_smoke | pass |
| hfh_fanout | fanout, fanout_smoke | pass |
| hfh_sched | sched, sched_smoke | pass |
| hfh_ring | ring, ring_smoke | ring_smoke passes, ring is listed as known failing |
| hfh_delivery | delivery_cut_packet, delivery_publish_urgent, delivery_space_credit, delivery_threshold_floor, delivery_fairness, delivery_perf | delivery_perf is listed as known failing, the others pass |
| hfh (whole block) | top_smoke, top_multi, top_ab_split, top_heartbeat_gap, top_ring_end, top_reset, top_session, top_packet_seq, top_random, top_recovery, recov_retry, recov_snapshot, recov_lanes, recov_session, gap_ab_loss, gap_review, top_latency, top_isolation, top_session_hold, gap_exhaust | the last four are listed as known failing, the others pass |

The tests named after a unit or after the block alone (and the delivery_, recov_ and gap_ tests) are written from the specification against the ports, with expected values from the C reference model in dv/ref (ingress, sequencing, fanout and ring writer, and the end-to-end glue of hfh_ref_top.c) or, for the recovery tests, from the publisher history kept by the recovery server model (dv/tb/hfh_tb_recov_pkg.sv). The `_smoke` tests carry a model of their own inside the testbench and check the RTL against its designer's reading of the specification. dv/known_failing.txt gives the reason of each known failing test.

The protocol models of sequencing and recovery (dv/model) pass `make model`, with the state counts and run times in doc/protocol.rst. The recovery model was run again with the lagging-line rule, the pipeline model was not. The documents are doc/interface.rst (ports, registers, record formats), doc/architecture.rst (the units), doc/protocol.rst (the models), doc/verification.rst (the test plan) and doc/design_review.rst (the review table). The register header is include/hfh_regs.h.

## Build and test

CI runs `.ci/run`, which installs the system packages and calls the test command below, followed by `make mutants-ci`. Verilator 5.052, slang, Yosys with read_slang and Verible must be on PATH.

```
make lint test elab
```

| target | what it does |
| --- | --- |
| lint | Verible format check, then slang with `-Wextra` and Verilator with `-Wall` on rtl/hfh_full.f and rtl/hfh_pnr.f, with warnings as errors (Verilator runs once per top module that slang finds) |
| test | builds and runs every test under dv/unit and dv/top in parallel |
| elab | Yosys read_slang on each shipped build, failing on a latch, a logic loop, an undriven net or a multiply driven net |
| format | formats every SystemVerilog file under rtl and dv in place |
| mutants | runs every row of the mutant table |
| mutants-ci | runs the rows of the units listed in dv/mutants/units_ready.txt |
| model | runs the protocol models in dv/model (outside CI) |
| counterexample | replays the recorded counterexamples of the protocol models |
| synth | synthesizes and times every unit top of rtl/hfh_full.f with the OpenROAD flow on ASAP7 (outside CI) |
| synth-unit | the same for one module, `UNIT=<module>` |
| synth-check | checks the macro tiling of the RAM wrappers against models of the macros |
| clean | removes build/ |

The shipped builds are rtl/hfh_full.f (the full configuration) and rtl/hfh_pnr.f (16 channels, 4 rings and 1,024 cells, selected by `HFH_PNR`). Both include the shared list rtl/hfh.f. A module that nothing instantiates is linted and elaborated as a top of its own, so every unit is checked before the top level exists.

Verilator lint waivers are kept in syn/lint_waivers.vlt, each with its reason, and syn/slang.f holds the slang options. A latch is accepted only in a module named in syn/latch_waivers.txt, one module and its reason per line. That file does not exist, because no latch is intended. Note that read_slang turns an incomplete assignment in `always_comb` into a logic loop, so Yosys reports it as a loop and not as a latch. An undriven variable is read as a constant x, and elab reports it by the name of the variable.

## Tests

A unit test is a folder dv/unit/NAME holding `files.f` and a testbench whose top module is `tb_NAME`. The list `files.f` gives one path per line relative to the repository root, RTL first, then testbench files, then any DPI C or C++ files. The test is built by Verilator with `--binary --timing --assert --x-assign unique --x-initial unique` into build/test/NAME and run with `+verilator+seed+1 +verilator+rand+reset+2 +seed=1` (`make test SEED=N` runs another seed). A top-level test is a folder dv/top/NAME holding the test module `tb_NAME`. The top-level tests share one build, tb_top of dv/top/files.f with every test module, because the whole block takes several minutes to build, and each runs as `Vtb_top +test=NAME`. A test passes only when the simulation exits with status 0 and its last line is `TEST PASSED`. The lines that Verilator itself prints, which begin with `- `, are not counted. Every testbench has a cycle watchdog, and a failing check calls `$fatal`.

A test that fails and cannot be fixed at once is listed in dv/known_failing.txt, one test name and its reason per line. It still runs and is reported as known failing, but it does not fail `make test`.

## Mutants

dv/mutants/mutants.tsv holds one-line faults that are deliberately planted in a copy of the RTL, never in the design. Each unit has a share of three rows, drawn once with `dv/mutants/draw.sh UNIT COUNT SEED` when the unit's own tests first pass and it is added to dv/mutants/units_ready.txt (unit name and catching test per line). Later draws only add rows. `dv/mutants/run.sh` first checks that each catching test passes on the design, then copies rtl/ for each row into build/mutants/ID, applies the row and runs its catching test. A row is killed when the test fails, including by its cycle watchdog. A row that does not build, runs into the wall-clock time-out or no longer finds its line counts as a failure and not as a kill. A survivor needs a new test or an equivalence proof, and at most two rows may be waived, each with its reason in the status column.

## Known issues

Features not complete:

- The session change of hfh_seq has no second bank of gap slots and never sends GAP_BANK_SWAP. The port whose packet starts the hold waits, so a long hold makes the leading line lose first arrival to the other line and can back its frames up in hfh_frame (top_session_hold).
- Committed channel settings and subscriptions are held in flops in hfh_regs (about 15 kbit at full size) and distributed as arrays, and hfh_recov keeps its context fields in flop arrays (4,544 bits in all, one array per field, the largest 1,024 bits). Both break the rule that an array over 4,096 bits sits behind a RAM wrapper, taken as the sum of a unit's arrays.
- rtl/hfh_recov_ctx.sv is about 880 lines, above the split at about 600 lines of logic.
- `make coverage`, `make formal` and `make pnr` do not exist yet.

Failing tests, listed in dv/known_failing.txt (they run in `make test` and do not fail it):

- ring: the test's publish monitor, now written to the Publish rules, stops seed 1 in random traffic at a writeback it ties to no rule (cycle 64,470). Before the last change of hfh_ring_pop (the read pointer clear, which stopped a re-enabled ring returning space it did not have) it stopped earlier, on a due writeback waiting for the previous writeback's response, and runs without that check stopped in the write-error and mass-disable phases on hfh_ring assertions or on an AW three cycles after a write error. Not yet narrowed between testbench and design.
- buf: the testbench's model follows the same-cycle quota rule that the reworked hfh_buf replaced, in which frees and commits count from the second cycle after them.
- gap_exhaust: every quota figure it reads matches the specification, but the checker's top-level rule in dv/ref/hfh_ref_top.c expects a MESSAGE at three positions that the quota refused, where the sequencing model has the GAP record.
- top_session_hold: the missing second bank, above.
- delivery_perf, top_latency and top_isolation: the misses below.

Missed targets and open design points:

- Latency: top_latency misses 48 cycles at 80% load (seed 1: p50 22, p99.9 576, max 825 cycles over 16 rings; p50 22, p99.9 336, max 649 over 4 rings) with up to 249 of the 256 bursts outstanding, because at 1 us a write slot turns over only every 320 cycles and records mostly travel alone in their bursts. The delivery path alone (delivery_perf) keeps p99.9 at 14 cycles over 4 rings and reaches 34 cycles over 16 rings against the 19 of its budget rows.
- Isolation: top_isolation grows the p99.9 latency of the unaffected channel and ring pairs from 374 to 386 cycles (12 against 8) with one channel holding a 20,000-message gap and one ring stopped; no other pair drops anything.
- Sustained write rate: 64 outstanding four-beat bursts at 1 us write latency give 51.12 bytes per cycle (130.9 Gb/s) against 131 Gb/s when the host accepts 64 bursts (delivery_perf), and 50.93 with WRITE_LIMIT at 64 bursts. The fairness fix lowers the rate of 300-byte records at full load on 16 rings from 57.0 to 51.9 bytes per cycle, because a ring's run in its turn is limited by its own staging blocks.
- Timing before placement at 320 MHz (make synth-unit): hfh_recov missed by 215 ps on a frame 4 handshake path (frame_desc_valid_i to frame_desc_ready_o) before its readies were decoupled from the valids, which was not timed again; the reworked hfh_buf quota and bank choice and hfh_gap were not timed (the runs did not finish); hfh_seq's classify stage holds the 64-bit compares against four gaps, the forwarding mux and the quota round trip in one cycle and is expected to miss; hfh_fanout and the whole block were not synthesized. A whole-block `make synth` at full size was stopped after 47 minutes, still in coarse synthesis with 7 GB resident, to keep memory for the test builds. The same-cycle quota answer (quota_i to quota_grant_o) and the hfh_gap link path are input-to-output paths, which the constraints cannot meet when each unit is timed alone.
- hfh_recov: a request takes every buffer unit its lane can give, so at most two requests per lane are outstanding; responses of messages under 24 bytes can fill a lane buffer and end the frame as RESPONSE_OVERRUN; a frame dropped for its session still takes its bytes from the credit; an empty response frame flagged LAST waits for its timeout; after RECOV_LOST a context stays allocated until the lost gap reaches the head; the 32 buffer units kept for frames in flight are argued from frame 4's pipeline and checked by assertions, not proven.
- The lagging-line rule (doc/protocol.rst, rule 13) is model-checked, but its exception for a down partner line is outside the model and adopts whichever session arrives first.
- At a snapshot end, a held run that straddles q + 1 is discarded and its part from q + 1 becomes a GAP record, because hfh_gap cannot cut a run at a position, and hfh_recov can then see RECOV_CLOSED twice for that slot. A SNAP_BEGIN for a draining channel holds the lane's recovery input until the drain ends.
- Packet sequencing in hfh_seq differs from the reference model in two corners that seq_judge seeds 1 to 14 and 16 do not reach: a message that reaches E with a higher index while E has no gap is dropped as a duplicate, and a run whose packet has become partly delivered is resolved only at its close. At seed 15 the reference model itself stalls a channel on a later message of a provisional packet.
- The quota of hfh_buf is conservative for a cycle (frees and commits count from the second cycle after them, and lane 1 counts lane 0's whole request), and a lowered reserve or cap takes effect when a scan of one channel per cycle reaches a channel with no request and no pending event, which is unbounded for a channel that asks at every visit.
- The drain pause looks at a ring's backlog over both lane queues, and a drain pauses without limit while a subscribed ring stays backlogged and keeps writing records.
- A window expiry already offered by hfh_gap cannot be withdrawn; hfh_seq drops a late expiry only within the tick in which the slot's gap opened.
- A packet's unused reservation in hfh_fanout is returned at the channel's next item or a ring disable, not at a channel disable (found by reading, not tested).
- delivery_publish_urgent passes with no margin (656 against 656 cycles), because a ring's next writeback waits for the previous writeback's response.
- The link-write queue of hfh_buf relies on its overflow assertion, not on a proven bound.
- hfh_regs is large (201,280 cells before placement at full size), because each channel counter bank is kept in two RAM copies so that register reads never wait.
- hfh_frame delays a payload beat by 4 to 6 cycles depending on how the payload falls across beats, so first arrival between two copies completing within two cycles of each other is decided inside the block and not by the MAC cycle alone. hfh_frame busy_o, and so COMMIT.PENDING, can stay high across packets while messages under 16 bytes keep its input buffer backed up.
- The largest record a ring takes is half its size less 32 bytes, and a packet whose flit bound exceeds it is dropped whole, so a 4 KiB ring drops packets of more than 31 flits.
- top_recovery takes about 400 s of its 600 s run limit at 100,000 messages on a loaded machine. The recovery server model can drop, delay, duplicate and reorder answers, but no test uses those options yet, and no top-level test runs the corrupted-session-frame or straddle-start counterexamples of the recovery model.
- Mutants: the three rows of hfh_gap (M16 to M18) survive gap_smoke, so hfh_gap is not in dv/mutants/units_ready.txt; M10 of hfh_fanout survives and is not decided, so hfh_fanout is not in it either. M06 (hfh_frame) and M19 (hfh_regs) are waived with their reasons in the table, argued from the code; both waivers allowed are used. M15 (hfh_sched) is proven equivalent with Yosys.
- `.ci/run` took 37 minutes on this machine's 8 cores, over the ten-minute aim, because the shared top-level build with every test module takes about 15 minutes and top_recovery, top_isolation and top_latency each simulate for several minutes.
- rtl/hfh.sv gates the AXI valid and ready outputs and irq_o with the reset, because unit flops held in reset from time zero take their reset value only at the first edge.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency, last byte on the winning line to the record's write address, 80% load, low-latency mode | at most 48 cycles | missed: p50 22, p99.9 576, max 825 cycles over 16 rings; p50 22, p99.9 336, max 649 over 4 rings (top_latency, seed 1) | test |
| fairness, 16 saturated rings weighted 1 to 8, every 200,000-cycle window | within 3% of the weighted share | worst deviation 0.32% through hfh_delivery at seeds 1 to 3 (delivery_fairness); 0.33% for hfh_sched alone (sched) | test |
| isolation, one channel with a 20,000-message gap and one ring stopped | no drop elsewhere, 99.9th-percentile latency grows by at most 8 cycles | missed: no drop elsewhere, p99.9 of the other pairs 374 cycles without the fault and 386 with it (12 cycles), 50,400 records each at about 58% load (top_isolation, seed 1) | test |
| recovery, 1% independent packet loss per line | every message exactly once, in order, no gap record | met: 100,000 messages over 32 channels, 430 packets lost, 59 requests, every message delivered once and in order, no GAP record (top_recovery, seed 1) | test |
| sustained write rate, 64 outstanding four-beat bursts at 1 us write latency | 131 Gb/s (51.2 bytes per cycle) | missed: 51.12 bytes per cycle (130.9 Gb/s); 60.23 bytes per cycle without the host's limit (delivery_perf) | test |
| delivery path latency, lane input to AW handshake, 80% load of 48-byte records | 19 cycles of budget rows plus queueing | p50 7, p99.9 14 over 4 rings; p50 8, p99.9 34 over 16 rings (delivery_perf, seed 1) | test |
| end to end, one port, one channel, one ring | every record as the model predicts | 1,519 records compared byte for byte with two wraps (top_smoke) | test |
| protocol models | every state explored, no error, within 300 s each | recovery 638,757 states in 85 s with the lagging-line rule; pipeline 631,135 states in 95 s (not rerun) | model |
| mutants killed | 30 of 30, at most two waived | 18 rows drawn for 6 units; in mutants-ci (hfh_rx_parse, hfh_frame, hfh_regs, hfh_sched) 9 killed, M15 proven equivalent, M06 and M19 waived; outside it M10 (hfh_fanout) undecided, M11 and M12 killed, M16 to M18 (hfh_gap) survive gap_smoke | mutants-ci |
| line and branch coverage | 90% | not measured (make coverage does not exist yet) | coverage |
| timing at 320 MHz, ASAP7, each unit alone before placement | no negative slack | worst setup slack hfh_rx_parse +1,302 ps, hfh_frame +487 ps (both before their last change), hfh_regs +1,093 ps, hfh_sched +31 ps, hfh_ring +378 ps (before its last publish change), hfh_recov -215 ps (before its handshake change); hfh_buf -4,823 ps before the quota rework, not timed after it; hfh_seq, hfh_gap, hfh_fanout and the whole block not measured | synth-unit |
| reduced-size layout, ASAP7 | routed, no DRC violation, no negative setup or hold slack | not run (make pnr does not exist yet) | pnr |
