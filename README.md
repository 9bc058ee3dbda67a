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
| hfh_gap, hfh_buf | gap, gap_smoke, buf_smoke, buf | pass |
| hfh_recov | recov_smoke | pass |
| hfh_regs | regs_smoke | pass |
| hfh_fanout | fanout, fanout_smoke | pass |
| hfh_sched | sched, sched_smoke | pass |
| hfh_ring | ring, ring_smoke | pass |
| hfh_delivery | delivery_cut_packet, delivery_publish_urgent, delivery_space_credit, delivery_threshold_floor, delivery_fairness, delivery_perf | delivery_perf is listed as known failing, the others pass |
| hfh (whole block), traffic and delivery | top_smoke, top_multi, top_ab_split, top_heartbeat_gap, top_packet_seq, top_ring_end, top_random, top_reset, top_back_to_back, top_long_short, top_overload, top_urgent_overload, top_latency | top_latency is listed as known failing, the others pass |
| hfh, sequencing and sessions | top_session, top_session_hold, top_session_straddle, seq_corrupted_session_frame, seq_session_lagging_line, seq_start_across_session_change, seq_forward_write_back, seq_drain_stranded_append | pass |
| hfh, reorder buffer and gaps | gap_ab_loss, gap_exhaust, gap_review, gap_drain_report_after_output, top_drain_append, top_drain_pause, top_packet_mode, top_quota_change, top_reset_cells | pass |
| hfh, recovery | top_recovery, recov_retry, recov_snapshot, recov_lanes, recov_session, recov_server_faults, recov_grown_gap_rerequest, recov_late_response_after_reuse, top_isolation | top_isolation is listed as known failing, the others pass |

The tests named after a unit or after the block alone (and the delivery_, recov_ and gap_ tests) are written from the specification against the ports, with expected values from the C reference model in dv/ref (ingress, sequencing, fanout and ring writer, and the end-to-end glue of hfh_ref_top.c) or, for the recovery tests, from the publisher history kept by the recovery server model (dv/tb/hfh_tb_recov_pkg.sv). The `_smoke` tests carry a model of their own inside the testbench and check the RTL against its designer's reading of the specification. dv/known_failing.txt gives the reason of each known failing test.

The protocol models of sequencing and recovery (dv/model) pass `make model`, with the state counts and run times in doc/protocol.rst, and `make counterexample` finds all seven recorded counterexamples. The seq_ and recov_ tests named after a counterexample replay it at the top level. The documents are doc/interface.rst (ports, registers, record formats), doc/architecture.rst (the units), doc/protocol.rst (the models), doc/verification.rst (the test plan) and doc/design_review.rst (the review table). The register header is include/hfh_regs.h.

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
| synth | synthesizes and times every top of rtl/hfh_full.f, which is the whole block hfh alone, with the OpenROAD flow on ASAP7 (outside CI) |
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

- Committed channel settings and subscriptions are held in flops in hfh_regs (about 15 kbit at full size) and distributed as arrays, and hfh_recov keeps its context fields in flop arrays (4,544 bits in all, one array per field, the largest 1,024 bits). Both break the rule that an array over 4,096 bits sits behind a RAM wrapper, taken as the sum of a unit's arrays.
- rtl/hfh_seq_classify.sv is about 1,050 lines, above the split at about 600 lines of logic.
- `make coverage`, `make formal` and `make pnr` do not exist yet.

Failing tests, listed in dv/known_failing.txt (they run in `make test` and do not fail it):

- delivery_perf, top_latency and top_isolation: the misses below.

Missed targets and open design points:

- Latency: top_latency misses 48 cycles at 80% load (seed 1: p50 22, p99.9 389, max 784 cycles over 16 rings; p50 22, p99.9 343, max 678 over 4 rings). A probe bound to hfh_delivery in a scratch build (not committed) showed that the same records take p99.9 121 and max 162 cycles from the lane input to the AW issue at 16 rings, waiting in the hfh_fanout queues for hfh_sched, and p99.9 11 at 4 rings, so most of the tail is spent before hfh_delivery. Where it is spent upstream has not been traced. The delivery path alone (delivery_perf) keeps p99.9 at 13 cycles over 4 rings and reaches 23 cycles over 16 rings against the 19 of its budget rows.
- Isolation: top_isolation grows the p99.9 latency of the unaffected channel and ring pairs from 374 to 386 cycles (12 against 8) with one channel holding a 20,000-message gap and one ring stopped; no other pair drops anything. With the gap alone it is 387 and with the stopped ring alone 374 (scratch runs of the same test), so the growth follows the held messages of the gap channel.
- Sustained write rate: 64 outstanding four-beat bursts at 1 us write latency give 51.12 bytes per cycle (130.9 Gb/s) against 131 Gb/s when the host accepts 64 bursts (delivery_perf). No cycle is lost at write slot reuse. The shortfall is the 12 writebacks in the measuring window, each holding one of the host's 64 slots for a 320-cycle turn, because the threshold rule publishes again at every crossing until the host reads. The fairness fix lowers the rate of 300-byte records at full load on 16 rings from 57.0 to 51.9 bytes per cycle, because a ring's run in its turn is limited by its own staging blocks.
- Timing before placement at 320 MHz (make synth-unit, each unit alone with its ports given half the period): hfh_seq misses by 2,328 ps in its classify stage (known_c_q through classify into quota_valid_o and the follow-up queue, 84 to 110 logic levels), which needs a split of the stage; hfh_gap misses by 873 ps on the flush stop (gap_cmd_valid_i to the drain pick); hfh_fanout misses by 783 ps at 2,850 endpoints, all but two of them between flops (worst from a lane's decide_sop_q to a queue's next_bytes_o, 49 logic levels), in its first timing run; hfh_regs misses by 371 ps; hfh_buf at the pnr size misses by 1,638 ps on the same-cycle quota answer (quota_i to quota_grant_o, an input-to-output path that the default split of the period cannot meet) and by 936 ps inside the unit with the budget of doc/architecture.rst (hfh_buf) applied to its ports. The figures of hfh_gap and hfh_seq were taken before their last changes. A whole-block `make synth` at full size was killed for lack of memory after 61 minutes at 6.3 GB, still before cell mapping, while other builds shared the machine.
- The bank supply rule of hfh_buf refuses a hold, within its reservation too, when the free cells outside the fullest bank do not cover every granted and unwritten cell of both lanes. When nothing is read, the bank choice ties on write-queue length, so near the total the free cells can gather in one bank and only one lane at a time is granted.
- hfh_recov: a request takes every buffer unit its lane can give, so at most two requests per lane are outstanding (in recov_server_faults a gap waited 16,500 cycles for its request); responses of messages under 24 bytes can fill a lane buffer and end the frame as RESPONSE_OVERRUN; a frame dropped for its session still takes its bytes from the credit; an empty response frame flagged LAST waits for its timeout; after RECOV_LOST a context stays allocated until the lost gap reaches the head; the 32 buffer units kept for frames in flight are argued from frame 4's pipeline and checked by assertions, not proven.
- The lagging-line rule (doc/protocol.rst, rule 13) is model-checked, but its exception for a down partner line is outside the model and adopts whichever session arrives first.
- At a snapshot end, a held run that straddles q + 1 is discarded and its part from q + 1 becomes a GAP record, because hfh_gap cannot cut a run at a position, and hfh_recov can then see RECOV_CLOSED twice for that slot. If the slot takes a new gap between the two, the second RECOV_CLOSED would free the new gap's context (found by reading, not tested). A SNAP_BEGIN for a draining channel holds the lane's recovery input until the drain ends.
- A refused position above four open gaps waits for a later message or heartbeat to open its gap, as the interface specification allows, so a feed that ends while four gaps are open leaves its last positions unnamed until the next heartbeat.
- Packet sequencing in hfh_seq differs from the reference model in two corners that seq_judge does not reach: a message that reaches E with a higher index while E has no gap is dropped as a duplicate, and a run whose packet has become partly delivered is resolved only at its close.
- The quota of hfh_buf is conservative for a cycle (frees and commits count from the second cycle after them, and lane 1 counts lane 0's whole request), and a lowered reserve or cap takes effect when a scan of one channel per cycle reaches a channel with no request and no pending event, which is unbounded for a channel that asks at every visit.
- A window expiry already offered by hfh_gap cannot be withdrawn; hfh_seq drops a late expiry only within the tick in which the slot's gap opened.
- delivery_publish_urgent passes with no margin (656 against 656 cycles).
- The link-write queue of hfh_buf relies on its overflow assertion, not on a proven bound.
- hfh_regs is large (213,300 cells before placement at full size), because each channel counter bank is kept in two RAM copies so that register reads never wait.
- hfh_frame delays a payload beat by 4 to 6 cycles depending on how the payload falls across beats, so first arrival between two copies completing within two cycles of each other is decided inside the block and not by the MAC cycle alone. hfh_frame busy_o, and so COMMIT.PENDING, can stay high across packets while messages under 16 bytes keep its input buffer backed up.
- The largest record a ring takes is half its size less 32 bytes, and a packet whose flit bound exceeds it is dropped whole, so a 4 KiB ring drops packets of more than 31 flits.
- The testbench: the harness's wait for a quiet block can return before a short late burst is written when the last AW was long ago (the overload tests wait on the MACs instead); a relaxed ring accepts expected records still missing at the final check, so a test must send a later packet to catch a ring that stops; top_reset does not run a MAC reset alone or a recovery source reset alone, because the MAC model cannot cut a frame.
- Mutants: M16 of hfh_gap survives gap and gap_smoke, M23 of hfh_seq (a snapshot path, which seq_judge does not reach because it sends no line R items, while recov_snapshot at the top level kills M24) and M25 (a packet close inside a gap, not traced) survive seq_judge, and M31 of hfh_buf (which lane loses a read conflict in each turn) survives buf, so hfh_gap, hfh_seq and hfh_buf are not in dv/mutants/units_ready.txt. M30 is taken as equivalent from the widths of its constant, without a tool proof. M06 (hfh_frame) and M19 (hfh_regs) are waived with their reasons in the table, argued from the code; both waivers allowed are used. M15 (hfh_sched) and M10 (hfh_fanout) are proven equivalent with Yosys, M10 under the specification's rule that the next head's bytes are unknown while no head is valid.
- `.ci/run` took 18 minutes on a fresh clone on this machine's 8 cores with nothing else running (27 minutes in an earlier run beside other builds), over the ten-minute aim, because the shared top-level build with every test module takes about 15 minutes and top_recovery, top_isolation and top_latency each simulate for several minutes.
- rtl/hfh.sv gates the AXI valid and ready outputs and irq_o with the reset, because unit flops held in reset from time zero take their reset value only at the first edge.

## Measured results

Every figure below is from seed 1 unless it says otherwise.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency, last byte on the winning line to the record's write address, 80% load, low-latency mode | at most 48 cycles | missed: p50 22, p99.9 389, max 784 cycles over 16 rings; p50 22, p99.9 343, max 678 over 4 rings (top_latency) | test |
| fairness, 16 saturated rings weighted 1 to 8, every 200,000-cycle window | within 3% of the weighted share | worst deviation 0.28% through hfh_delivery (delivery_fairness); 0.33% for hfh_sched alone (sched) | test |
| isolation, one channel with a 20,000-message gap and one ring stopped | no drop elsewhere, 99.9th-percentile latency grows by at most 8 cycles | missed: no drop elsewhere, p99.9 of the other pairs 374 cycles without the fault and 386 with it (12 cycles), 50,400 records each at about 58% load (top_isolation) | test |
| recovery, 1% independent packet loss per line | every message exactly once, in order, no gap record | met: 100,000 messages over 32 channels, 199 packets lost on line A and 212 on line B, 44 requests, 194 messages recovered, every message delivered once and in order, no GAP record (top_recovery) | test |
| sustained write rate, 64 outstanding four-beat bursts at 1 us write latency | 131 Gb/s (51.2 bytes per cycle) | missed: 51.12 bytes per cycle (130.9 Gb/s) with the host accepting 64 bursts, 50.93 with WRITE_LIMIT at 64 bursts; 60.23 bytes per cycle (154.2 Gb/s) with no limit but the block's own (delivery_perf) | test |
| delivery path latency, lane input to AW handshake, 80% load of 48-byte records | 19 cycles of budget rows plus queueing | p50 7, p99.9 13 over 4 rings; p50 7, p99.9 23, max 30 over 16 rings (delivery_perf) | test |
| drain rate of a long held run while its port pair carries 24-byte messages | no figure set | 0.630 items per cycle (gap_review) | test |
| overload, four rings of one hot channel with WRITE_LIMIT at 64 bursts | load shed at delivery, no sequencing loss | 31.45 record bytes per cycle, every drop named by a delivery GAP record, REFUSED 0 (top_overload) | test |
| back-to-back frames at line rate on both lines of a pair | no drop | 240 frames of about 1,500 bytes per line with no drop (top_back_to_back) | test |
| end to end, one port, one channel, one ring | every record as the model predicts | 1,519 records compared byte for byte with two wraps (top_smoke) | test |
| protocol models | every state explored, no error, within 300 s each | recovery 638,757 states in 134 s, pipeline 631,135 states in 275 s, on a loaded machine | model |
| mutants killed | 30 of 30, at most two waived | 30 rows drawn for 10 units. In mutants-ci (hfh_rx_parse, hfh_frame, hfh_regs, hfh_sched, hfh_fanout, hfh_ring, hfh_recov) 17 killed, M10 and M15 proven equivalent, M06 and M19 waived. Outside it M17 and M18 are killed by gap, M24 by recov_snapshot and M29 by buf, M30 is equivalent, and M16 (hfh_gap), M23 and M25 (hfh_seq) and M31 (hfh_buf) survive | mutants-ci, mutants |
| line and branch coverage | 90% | not measured (make coverage does not exist yet) | coverage |
| timing at 320 MHz, ASAP7, each unit alone before placement | no negative slack | worst setup slack hfh_recov +345 ps, hfh_ring +45 ps, hfh_sched +1 ps; hfh_fanout -783 ps, hfh_regs -371 ps, hfh_gap -873 ps, hfh_seq -2,328 ps, hfh_buf at the pnr size -1,638 ps. hfh_rx_parse (+1,302 ps) and hfh_frame (+487 ps) are from before their last changes. hfh_gap and hfh_seq were timed before their last changes. The whole block did not finish (see Known issues) | synth-unit, synth |
| reduced-size layout, ASAP7 | routed, no DRC violation, no negative setup or hold slack | not run (make pnr does not exist yet) | pnr |
