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

The top level hfh is built and runs end to end: a message travels from a MAC port through hfh_rx_parse, hfh_frame, the lane arbiter and pipeline of hfh_seq, the provisional run and drain of hfh_gap over hfh_buf, and hfh_delivery (hfh_fanout, hfh_sched, hfh_ring) to its record in a host ring, configured through hfh_regs with the customer's calls. hfh_recov and the fifth hfh_frame on the recovery stream are not built, so recovery mode NONE is the only one that works end to end. make lint and make elab pass with hfh as the only top of both shipped builds.

| unit | tests in make test | state |
| --- | --- | --- |
| hfh_ram_1r1w, hfh_ram_sp, hfh_reset_sync | ram_1r1w, ram_sp, reset_sync | pass |
| hfh_rx_parse | rx_parse, rx_parse_smoke | pass |
| hfh_frame | frame, frame_smoke | pass |
| hfh_seq | seq_judge, seq_session, seq_smoke | seq_smoke and seq_session pass, seq_judge is listed as known failing |
| hfh_gap, hfh_buf | gap_smoke, buf_smoke | pass |
| hfh_regs | regs_smoke | pass |
| hfh_fanout | fanout, fanout_smoke | fanout_smoke passes, fanout is listed as known failing |
| hfh_sched | sched, sched_smoke | pass |
| hfh_ring | ring, ring_smoke | ring_smoke passes, ring is listed as known failing |
| hfh_delivery | delivery_cut_packet, delivery_publish_urgent, delivery_space_credit, delivery_threshold_floor, delivery_perf, delivery_fairness | the first four pass, delivery_perf and delivery_fairness are listed as known failing |
| hfh (whole block) | top_smoke, top_multi, top_ab_split, top_heartbeat_gap, top_ring_end, top_reset, top_latency | top_latency is listed as known failing |

The tests named after a unit or after the block alone (and the delivery_ tests) are written from the specification against the ports, with expected values from the C reference model in dv/ref (ingress, sequencing, fanout and ring writer, and the end-to-end glue of hfh_ref_top.c). The `_smoke` tests carry a model of their own inside the testbench and check the RTL against its designer's reading of the specification. dv/known_failing.txt gives the reason of each known failing test.

The protocol models of sequencing and recovery (dv/model) pass `make model`, with the state counts and run times in doc/protocol.rst (the models are unchanged and were not run again). The documents are doc/interface.rst (ports, registers, record formats), doc/architecture.rst (the units), doc/protocol.rst (the models), doc/verification.rst (the test plan) and doc/design_review.rst (the review table). The register header is include/hfh_regs.h.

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

Features not built yet:

- hfh_recov and the fifth hfh_frame on the recovery stream. The recovery stream is accepted and discarded, the recovery inputs of both hfh_seq, the request ring input and the recovery counters are tied idle, and a gap in REQUEST or SNAPSHOT mode never closes. Snapshots are not built in hfh_seq either.
- Packet sequencing in hfh_seq (positions per packet and E with the index), so packet-sequenced channels are misjudged (seq_judge stops at its packet-sequencing channel).
- The session change of hfh_seq is a reduced form without the pending bank of gap slots: the port whose packet starts the hold waits, and a long hold can back its frames up into an OVERRUN in hfh_frame; a heartbeat of a new session id is dropped; GAP_BANK_SWAP is never sent.
- The drain pause of hfh_gap releases a ring that makes no progress only at the 2,048-cycle limit of a pause, not by a no-progress detection per ring.
- Committed channel settings and subscriptions are held in flops in hfh_regs (about 15 kbit at full size) and distributed as arrays, above the 4,096-bit limit for arrays outside the RAM wrappers.
- `make coverage`, `make formal` and `make pnr` do not exist yet, and the mutant table holds only the rows of hfh_rx_parse and hfh_frame.

Failing tests, listed in dv/known_failing.txt (they run in `make test` and do not fail it):

- seq_judge: packet sequencing is not built.
- ring: in random traffic at seed 1 the test's publish monitor ties a writeback to no publish rule (cycle 26,001); not yet narrowed down between the monitor, which does not yet model a timer rule carried into the next publish, and hfh_ring.
- fanout: the test's model lacks the rule that drops a packet whole at its first message when its flit bound exceeds the ring's record limit, and random traffic shows a ring queue two items above the model.
- delivery_perf and delivery_fairness, and top_latency: the misses listed below.

Missed targets and open design points:

- Latency: top_latency misses 48 cycles at 80% load (seed 1: p50 23, p99.9 495, max 1,122 cycles over 16 rings; p50 22, p99.9 293, max 647 over 4 rings) with up to 249 of the 256 bursts outstanding. The delivery path alone (delivery_perf) keeps p99.9 at 14 cycles over 4 rings and reaches 29 cycles over 16 rings against the 19 of its budget rows.
- Fairness: delivery_fairness gives 16 saturated rings weighted 1 to 8 the same bytes (worst deviation 349% in a 200,000-cycle window), because hfh_sched chooses records faster than the write side drains them, so the write slots and not the weights set the share. hfh_sched alone holds the shares within 0.33% (sched).
- Sustained write rate: 64 outstanding four-beat bursts at 1 us write latency give 51.12 bytes per cycle (130.9 Gb/s) against 131 Gb/s when the host accepts 64 bursts (delivery_perf), 50.94 with WRITE_LIMIT at 64 bursts, and 48.2 when a writeback every tick takes host slots.
- Timing before placement at 320 MHz (make synth-unit): hfh_buf misses by 4,823 ps on the same-cycle quota answer (quota_i through the 64-channel lookup, lane 0 then lane 1); hfh_ring misses by 1,208 ps (ring_cfg_i to space_return_o, the size masks are not registered) and by 108 ps from quiesce_i to hold_o; hfh_sched missed by 33 ps from queue_items_i before its inputs became one-bit flags, which was not measured again; hfh_seq's classify stage holds the 64-bit compares against four gaps, the forwarding mux and the quota round trip in one cycle and is expected to miss (its synthesis finished, its timing analysis did not); hfh_fanout, hfh_gap and the whole block were not synthesized.
- top_latency with random initial state 3 once read DUP_B one short on one channel with every record correct; not reproduced and not explained.
- A channel that synchronizes while its two lines straddle a session change can adopt the older session and then drop the newer one as stale. The recovery model reproduces it (`make counterexample`), and the specification has no rule for it yet.
- A window expiry already offered by hfh_gap cannot be withdrawn, so a slot stopped and restarted before hfh_seq takes the event can end its new window early.
- A packet close in hfh_seq runs as one follow-up event per piece, and both ports' descriptors of the channel wait meanwhile; a close that found duplicates counts them one per cycle before its port moves on.
- hfh_frame busy_o, and so COMMIT.PENDING, can stay high across packets while messages under 16 bytes keep its input buffer backed up.
- The largest record a ring takes is half its size less 32 bytes, and a packet whose flit bound exceeds it is dropped whole, so a 4 KiB ring drops packets of more than 31 flits.
- hfh_regs is large (201,280 cells before placement at full size), because each channel counter bank is kept in two RAM copies so that register reads never wait.
- The link-write and free staging queues of hfh_buf and the link queue of hfh_gap rely on assertions, not on a proven bound.
- hfh_frame delays a payload beat by 4 to 6 cycles depending on how the payload falls across beats, so first arrival between two copies completing within two cycles of each other is decided inside the block and not by the MAC cycle alone.
- Mutant M06 (a reset value of a data register in hfh_frame) survives and is waived with its reason in the table, argued equivalent from the code and not proved with eqy or mcy. The rows of hfh_sched were retired when the rework removed their lines, and its new share is not drawn yet although sched passes again.
- The testbench can inject MAC errors, back-to-back frames, write errors and a stopped consumer, but no top-level test uses them yet.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency, last byte on the winning line to the record's write address, 80% load, low-latency mode | at most 48 cycles | missed: p50 23, p99.9 495, max 1,122 cycles over 16 rings; p50 22, p99.9 293, max 647 over 4 rings (top_latency, seed 1) | test |
| fairness, 16 saturated rings weighted 1 to 8, every 200,000-cycle window | within 3% of the weighted share | missed through hfh_delivery: worst deviation 349% (delivery_fairness); 0.33% for hfh_sched alone over two windows (sched) | test |
| isolation, one channel with a 20,000-message gap and one ring stopped | no drop elsewhere, 99.9th-percentile latency grows by at most 8 cycles | not measured (needs hfh_recov and top_isolation) | test |
| recovery, 1% independent packet loss per line | every message exactly once, in order, no gap record | not measured (needs hfh_recov) | test |
| sustained write rate, 64 outstanding four-beat bursts at 1 us write latency | 131 Gb/s (51.2 bytes per cycle) | missed: 51.12 bytes per cycle (130.9 Gb/s); 60.24 bytes per cycle without the host's limit (delivery_perf) | test |
| delivery path latency, lane input to AW handshake, 80% load of 48-byte records | 19 cycles of budget rows plus queueing | p50 7, p99.9 14 over 4 rings; p50 8, p99.9 29 over 16 rings (delivery_perf) | test |
| end to end, one port, one channel, one ring | every record as the model predicts | 1,519 records compared byte for byte with two wraps (top_smoke) | test |
| protocol models | every state explored, no error, within 300 s each | recovery 459,096 states in 42 s, pipeline 631,135 states in 95 s (not rerun) | model |
| mutants killed | 30 of 30, at most two waived | 6 rows for hfh_rx_parse and hfh_frame: 5 killed, M06 survives and is waived | mutants-ci |
| line and branch coverage | 90% | not measured (make coverage does not exist yet) | coverage |
| timing at 320 MHz, ASAP7, each unit alone before placement | no negative slack | worst setup slack hfh_regs +1,093 ps, hfh_rx_parse +1,302 ps, hfh_frame +487 ps (both before their last change), hfh_sched -33 ps, hfh_ring -1,208 ps, hfh_buf -4,823 ps; hfh_seq, hfh_gap, hfh_fanout and the whole block not measured | synth-unit |
| reduced-size layout, ASAP7 | routed, no DRC violation, no negative setup or hold slack | not run (make pnr does not exist yet) | pnr |
