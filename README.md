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

The package (rtl/hfh_pkg.sv), the two RAM wrappers (hfh_ram_1r1w, hfh_ram_sp) and the reset synchronizer (hfh_reset_sync) exist. Each wrapper has its own unit test, and `make lint`, `make test` and `make elab` pass on them. `make mutants-ci` runs and reports that no unit is ready yet.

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
| model | runs the protocol models in dv/model |
| clean | removes build/ |

The shipped builds are rtl/hfh_full.f (the full configuration) and rtl/hfh_pnr.f (16 channels, 4 rings and 1,024 cells, selected by `HFH_PNR`). Both include the shared list rtl/hfh.f. A module that nothing instantiates is linted and elaborated as a top of its own, so every unit is checked before the top level exists.

Verilator lint waivers are kept in syn/lint_waivers.vlt, each with its reason, and syn/slang.f holds the slang options. A latch is accepted only in a module named in syn/latch_waivers.txt, one module and its reason per line. That file does not exist, because no latch is intended. Note that read_slang turns an incomplete assignment in `always_comb` into a logic loop, so Yosys reports it as a loop and not as a latch. An undriven variable is read as a constant x, and elab reports it by the name of the variable.

## Tests

A test is a folder dv/unit/NAME (or dv/top/NAME) holding `files.f` and a testbench whose top module is `tb_NAME`. The list `files.f` gives one path per line relative to the repository root, RTL first, then testbench files, then any DPI C or C++ files. The test is built by Verilator with `--binary --timing --assert --x-assign unique --x-initial unique` into build/test/NAME and run with `+verilator+seed+1 +verilator+rand+reset+2 +seed=1` (`make test SEED=N` runs another seed). It passes only when the simulation exits with status 0 and its last line is `TEST PASSED`. The lines that Verilator itself prints, which begin with `- `, are not counted. Every testbench has a cycle watchdog, and a failing check calls `$fatal`.

A test that fails and cannot be fixed at once is listed in dv/known_failing.txt, one test name and its reason per line. It still runs and is reported as known failing, but it does not fail `make test`.

## Mutants

dv/mutants/mutants.tsv holds one-line faults that are deliberately planted in a copy of the RTL, never in the design. Each unit has a share of three rows, drawn once with `dv/mutants/draw.sh UNIT COUNT SEED` when the unit's own tests first pass and it is added to dv/mutants/units_ready.txt (unit name and catching test per line). Later draws only add rows. `dv/mutants/run.sh` first checks that each catching test passes on the design, then copies rtl/ for each row into build/mutants/ID, applies the row and runs its catching test. A row is killed when the test fails, including by its cycle watchdog. A row that does not build, runs into the wall-clock time-out or no longer finds its line counts as a failure and not as a kill. A survivor needs a new test or an equivalence proof, and at most two rows may be waived, each with its reason in the status column.

## Known issues

- The units hfh_rx_parse, hfh_frame, hfh_seq, hfh_gap, hfh_buf, hfh_recov, hfh_fanout, hfh_sched, hfh_ring and hfh_regs and the top level hfh are not written yet.
- `make synth` and `make pnr` do not exist yet, because there is no top level to synthesize.
- `make coverage` and `make formal` do not exist yet.
- `make model` fails, because dv/model does not exist yet.
- The mutant table has no rows yet, because no unit is ready.
- No figure in the table below has been measured.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency, last byte on the winning line to the record's write address, 80% load, low-latency mode | at most 48 cycles | not measured yet | test |
| fairness, 16 saturated rings weighted 1 to 8, every 200,000-cycle window | within 3% of the weighted share | not measured yet | test |
| isolation, one channel with a 20,000-message gap and one ring stopped | no drop elsewhere, 99.9th-percentile latency grows by at most 8 cycles | not measured yet | test |
| recovery, 1% independent packet loss per line | every message exactly once, in order, no gap record | not measured yet | test |
| line and branch coverage | 90% | not measured yet | coverage |
| mutants killed | 30 of 30, at most two waived | not measured yet | mutants-ci |
| full-size timing at 320 MHz, ASAP7 | no negative slack | not measured yet | synth |
| reduced-size layout, ASAP7 | routed, no DRC violation, no negative setup or hold slack | not measured yet | pnr |
