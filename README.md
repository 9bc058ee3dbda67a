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
- low-latency or write-combining mode per ring, up to 64 outstanding four-beat AXI4 write bursts, publish on timer, free-space threshold or urgent record, and one interrupt per ring
- AXI4-Lite registers for configuration, tables and statistics

## Status

Built so far: the package (rtl/hfh_pkg.sv), the RAM wrappers and reset synchronizer, the ingress units hfh_rx_parse and hfh_frame, and the delivery units hfh_fanout, hfh_sched and hfh_ring. Each is lint-clean under both shipped builds and elaborates in Yosys with no latch, loop, undriven or multiply driven net. The sequencing units (hfh_seq, hfh_gap, hfh_buf, hfh_recov), the register block hfh_regs and the top level hfh are specified in doc/ but not built, so no message yet travels from a MAC port to a host ring, and none of the customer's four targets has been measured end to end.

| unit | tests in make test | state |
| --- | --- | --- |
| hfh_ram_1r1w, hfh_ram_sp, hfh_reset_sync | ram_1r1w, ram_sp, reset_sync | pass |
| hfh_rx_parse | rx_parse (scapy-built pcap feeds, C reference model), rx_parse_smoke | pass |
| hfh_frame | frame (C reference model), frame_smoke | pass |
| hfh_fanout | fanout, fanout_smoke | fanout_smoke passes, fanout is listed as known failing |
| hfh_sched | sched, sched_smoke | pass |
| hfh_ring | ring, ring_smoke | ring_smoke passes, ring is listed as known failing |
| hfh_fanout, hfh_sched and hfh_ring together | delivery_perf | listed as known failing |

The tests named after a unit alone (rx_parse, frame, fanout, sched, ring, delivery_perf) are written from the specification against the unit's ports, with expected values from the C reference model in dv/ref. The `_smoke` tests carry a model of their own inside the testbench.

The protocol models of sequencing and recovery (dv/model) pass `make model`, with the state counts and run times in doc/protocol.rst. The documents are doc/interface.rst (ports, registers, record formats), doc/architecture.rst (the units), doc/protocol.rst (the models), doc/verification.rst (the test plan) and doc/design_review.rst (the review table). The register header is include/hfh_regs.h.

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

A test is a folder dv/unit/NAME (or dv/top/NAME) holding `files.f` and a testbench whose top module is `tb_NAME`. The list `files.f` gives one path per line relative to the repository root, RTL first, then testbench files, then any DPI C or C++ files. The test is built by Verilator with `--binary --timing --assert --x-assign unique --x-initial unique` into build/test/NAME and run with `+verilator+seed+1 +verilator+rand+reset+2 +seed=1` (`make test SEED=N` runs another seed). It passes only when the simulation exits with status 0 and its last line is `TEST PASSED`. The lines that Verilator itself prints, which begin with `- `, are not counted. Every testbench has a cycle watchdog, and a failing check calls `$fatal`.

A test that fails and cannot be fixed at once is listed in dv/known_failing.txt, one test name and its reason per line. It still runs and is reported as known failing, but it does not fail `make test`.

## Mutants

dv/mutants/mutants.tsv holds one-line faults that are deliberately planted in a copy of the RTL, never in the design. Each unit has a share of three rows, drawn once with `dv/mutants/draw.sh UNIT COUNT SEED` when the unit's own tests first pass and it is added to dv/mutants/units_ready.txt (unit name and catching test per line). Later draws only add rows. `dv/mutants/run.sh` first checks that each catching test passes on the design, then copies rtl/ for each row into build/mutants/ID, applies the row and runs its catching test. A row is killed when the test fails, including by its cycle watchdog. A row that does not build, runs into the wall-clock time-out or no longer finds its line counts as a failure and not as a kill. A survivor needs a new test or an equivalence proof, and at most two rows may be waived, each with its reason in the status column.

## Known issues

Features not built yet:

- hfh_seq, hfh_gap, hfh_buf, hfh_recov, hfh_regs and the top level hfh. Until they exist there is no end-to-end path, no top-level test, no `make pnr`, and `make synth` synthesizes each built unit on its own instead of the whole block.
- `make coverage` and `make formal` do not exist yet, and the mutant table holds only the rows of hfh_rx_parse and hfh_frame.

Failing tests, listed in dv/known_failing.txt (they run in `make test` and do not fail it):

- fanout: its model still reserves a queue flit for a GAP record made by delivery and sets that record's packet flag, which the specification no longer does, so the model is to be brought up to the specification. Its random packet-mode traffic also shows a packet of a packet-sequenced channel reaching a ring in part, and a packet dropped whole although its ring had room (seen in a scratch run past the first failure).
- ring: `b_ready` is low in the first cycle out of reset, where the specification keeps it high, and a ring stopped by a write error can still raise its interrupt.
- delivery_perf: the write-rate and delivery-latency misses below.

Open design points:

- A publish that is due while the previous writeback waits for its response is merged into it and moves to the newest pointer, so under steady writes the writeback can be postponed without bound (delivery_perf needed a publish timer of 4 ticks to avoid it). A ring with no publish timer can also stop for good when its unpublished records leave free space above the threshold while the next record does not fit. Both need a rule in the specification.

- A channel that synchronizes while its two lines straddle a session change can adopt the older session and then drop the newer one as stale. The recovery model reproduces it (`make counterexample`), and the specification has no rule for it yet (doc/protocol.rst). Its directed test, seq_start_across_session_change, waits for hfh_seq.
- hfh_ring has a combinational path from hfh_fanout's queue status to its pop request, which fails the unit's input-to-output timing budget in `make synth-unit UNIT=hfh_ring` (register-to-register paths meet 320 MHz). It must be registered before the units are joined at the top.
- The delivery path does not keep up with 80% load of 48-byte records spread over 4 or 16 low-latency rings: delivery_perf measures about 36 to 37 bytes per cycle with drops, and record latency far above the 48-cycle budget. One grant serves one ring at a time, and grants must be pipelined to reach about 0.6 records per cycle.
- The sustained write rate with 64 outstanding four-beat bursts at 1 us write latency is 50.6 to 51.1 bytes per cycle (129.6 to 130.8 Gb/s) against the 131 Gb/s figure, because a slot takes two cycles to turn around after its write response (ring_smoke and delivery_perf).
- hfh_fanout keeps whole packets per ring by reserving 64 flits at a packet's first message, so a packet longer than 64 flits can still arrive in part when the queue fills past the reservation.
- The 256-beat limit on outstanding writes binds before the 256 bursts when short records go out alone, so records must share bursts to meet the latency target (doc/architecture.rst, Budgets).
- hfh_rx_parse delays a payload beat by 4 to 6 cycles depending on how the payload falls across beats, so first arrival between two copies completing within two cycles of each other is decided inside the block and not by the MAC cycle alone.
- Committed channel settings and subscriptions are planned as flop arrays of about 15 kbit, above the 4,096-bit limit for arrays outside the RAM wrappers. This is open for hfh_regs.
- The range assertions of hfh_ram_1r1w are not gated by reset, so a unit must keep the read and write enables of a RAM with a depth that is not a power of two low in reset.
- Mutants M06 (a reset value of a data register in hfh_frame) and M08 (a narrower cast of a clamped deficit in hfh_sched) survive and are waived with their reasons in the table. Both are argued equivalent from the code and not proved with eqy or mcy, and they use up the two waivers allowed.
- The `_smoke` tests were written by the designers of their units, so they check the RTL against the designer's own reading of the specification.

## Measured results

The four targets of the customer are measured end to end, which needs the top level, so none of them has a figure yet. The figures below are measured at unit level.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency, last byte on the winning line to the record's write address, 80% load, low-latency mode | at most 48 cycles | not measured (needs the top level) | test |
| fairness, 16 saturated rings weighted 1 to 8, every 200,000-cycle window | within 3% of the weighted share | worst 0.47% in sched, 0.39% through hfh_fanout, hfh_sched and hfh_ring in delivery_perf (2 windows each) | test |
| isolation, one channel with a 20,000-message gap and one ring stopped | no drop elsewhere, 99.9th-percentile latency grows by at most 8 cycles | not measured (needs the top level) | test |
| recovery, 1% independent packet loss per line | every message exactly once, in order, no gap record | not measured (needs the top level) | test |
| sustained write rate, 64 outstanding four-beat bursts at 1 us write latency | 131 Gb/s (51.2 bytes per cycle) | 50.62 bytes per cycle (129.6 Gb/s) in delivery_perf, missed | test |
| delivery path latency, lane input to AW handshake, 80% load of 48-byte records on 4 rings | 9 cycles plus slot wait (budget of doc/architecture.rst) | p50 729, p99.9 790 cycles, missed with drops | test |
| protocol models | every state explored, no error, within 300 s each | recovery 459,096 states in 42 s, pipeline 631,135 states in 95 s | model |
| mutants killed | 30 of 30, at most two waived | 9 drawn for hfh_rx_parse, hfh_frame and hfh_sched: 7 killed, 2 survive and are waived (M06, M08), see dv/mutants/mutants.tsv | mutants-ci |
| line and branch coverage | 90% | not measured (make coverage does not exist yet) | coverage |
| full-size timing at 320 MHz, ASAP7, each unit alone before placement | no negative slack | worst setup slack hfh_rx_parse +1,302 ps, hfh_frame +487 ps, hfh_sched +57 ps, hfh_ring -1,261 ps (input to output, register to register +908 ps); hfh_fanout had not finished; the whole block not measured (no top level) | synth-unit |
| reduced-size layout, ASAP7 | routed, no DRC violation, no negative setup or hold slack | not run (make pnr does not exist yet) | pnr |
