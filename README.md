# Theremin-DPI

Theremin-DPI is an inline signature-matching engine for 100G Ethernet, written in
SystemVerilog. It sits on a MAC receive path, passes every frame through unchanged and
in order, and tags each frame with a 64-bit verdict on its last beat. The large build
takes 32-byte beats (108.8 Gb/s at 425 MHz) and the small build takes 16-byte beats for
50G ports. Both come from one source, and the small build is selected with the macro
`THR_SMALL`. The ports, registers and tables are specified in `doc/interface.rst`.

```
             +--------+  frame beats                      +---------------+
 ingress --->| parser |---------------------------------->| packet buffer |---> egress
 AXI4-S      |        |--+ payload  +---------+           | verdict FIFO  |     AXI4-S
             +--------+  +--------->| payload |           +---------------+    + verdict
               |   |                | queue   |                   ^
     header    |   | header,        +---------+                   | verdict
     record    |   | end record          |                        |
               v   v                     v                        |
   +------------+ +-----------+   +-----------+  candidates  +----------+
   | header     | | flow      |-->| window    |------------->| verifier |
   | classifier | | context   |   | matcher   |              | lanes    |
   +------------+ | manager   |<->|           |-----+        +----------+
         |        +-----------+   +-----------+     | short       | confirmed
         |             |  AXI4 context memory        | events      | events
         | class       v                             v             v
         | vector    memory                    +---------------------+
         +-------------------------------------->| rule correlator     |---> match stream
                                                 +---------------------+     AXI4-S
   AXI4-Lite ---> control: registers, table access, generation swap
```

## Features

| Unit | What it does |
| --- | --- |
| Parser | Ethernet with up to two VLAN tags, IPv4 with options, IPv6, TCP and UDP, every flag of the specification, a new frame every two beats, payload realigned to lane 0 with Ethernet padding removed |
| Header classifier | Address, port-range and class tables in two banks, source and destination fields compared in two steps with one compare bank, a header every two cycles, class vector into a 64-deep FIFO |
| Flow context manager | CRC-32 flow hash, fully associative context cache with a pipelined CAM and clock replacement, read slots with out-of-order returns, write-back buffer, the eight-row sequence table and one commit point per packet, read and write errors |
| Window matcher | Carried tail restored from the cache with forwarding of pending tail writes, short comparator with any four events of a packet a transfer, three Bloom classes with four H3 hashes on tables replicated per offset, tail hit vector, candidate builder that sends each class's candidates in rising start position |
| Candidate queue and verifier lanes | 64-deep lane-wide queue, lanes with their own displacement tables and signature stores of 256 (64) five-entry buckets per class, chains of up to eight buckets, a registered access per store slice, merge back to dispatch order with five event slots per lane |
| Rule correlator | Event filter on every lane's events each cycle, eight expanders over 16 rule-list banks, 32 rule-table and scoreboard banks with slot windows and the class check, verdict builder and match stream |
| Packet buffer and egress | 1,024 beats, 512 verdicts, frames released in order with the verdict on the last beat |
| Control | AXI4-Lite registers, indirect table access, generation swap with the pending rule, sticky errors, 23 64-bit counters read as snapshots |

Software sees the block through the C register header `sw/thr_regs.h`, which the
top-level testbench uses for every register access. The flow context protocol was
model-checked in Murphi before its RTL was written
(`make model`, `doc/flow_protocol.rst`). The design review and its covering tests are
in `doc/design_review.rst`, and the test plan with its cover points in
`doc/verification.rst`.

## Build and test

You need Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, g++,
Python 3, ccache and tshark. `.ci/run` installs the Debian and Python packages it needs
and runs these checks side by side:

```
make lint & make elab & make formal & make mutants & make test TEST_JOBS=4
```

Coverage runs outside CI with `make coverage`.

| Target | What it does |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint.vlt` |
| `elab` | Yosys reads every module of each build on its own, with the modules below it as black boxes, and fails on a latch, combinational loop, undriven or multiply driven net |
| `test` | Unit tests of every unit, the model and table-builder self-tests, the tshark cross-check, and the top-level tests in both builds (`TEST_JOBS` runs several at once) |
| `coverage` | The tests built with line, branch and user coverage, then `coverage-report`: 90% of lines and of branches and every cover point hit, exclusions in `dv/coverage/exclusions.vlt`, outside CI |
| `formal` | SymbiYosys proofs, listed below |
| `mutants` | The deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its unit's test, or proved equivalent by its Yosys equivalence script |
| `soak` | `random_soak`, 50,000 frames per build on the seeds in `SOAK_SEEDS`, outside CI |
| `synth` | Yosys and OpenSTA at 425 MHz on ASAP7, outside CI |
| `pnr` | The OpenROAD flow on ASAP7 for the units in `PNR_UNITS` of the builds in `PNR_BUILDS`, each as its own block, timed at the slow and fast corners, outside CI |
| `gate` | The small build's `rules_basic` with the parser, classifier, flow manager, egress and control as netlists of `make synth` (`GATE_NETLISTS`), and each of those netlists started from X in Icarus with every control output checked after reset, outside CI |
| `model` | Murphi models of the flow context protocol, outside CI (Debian package rumur) |
| `format` | Verible formatting of the SystemVerilog sources |

Tests compare the design with the C++ transaction-level model in `dv/model/`, which is
written from the specification. Traffic comes from pcap files that
`dv/tests/gen_cases.py` writes with scapy into `dv/tests/cases/`, and from frames
generated in the C++ testbenches. Tables come from the test-table builder in
`dv/tables/`. `dv/tests/known_failures.txt` lists the top-level tests that fail and the
CI checks that miss their target, with their figures. A listed test that passes fails
the run.

| Proof (`make formal`) | Kind |
| --- | --- |
| Candidate queue loses, duplicates and reorders nothing (flops and RAM) | unbounded |
| Egress releases frames in ingress order with exactly one verdict each, credits and buffer counts within their limits | unbounded |
| A held egress beat whose verdict is in leaves within three cycles while ready is low at most two cycles in a row | bounded, depth 18 |
| At most one cache entry per context index, no entry reassigned while pinned or filling, no memory read ahead of an unacknowledged write-back of the same index | unbounded |
| A read slot's data is written only into the entry that issued it, in order | unbounded |
| Match records leave in packet order | unbounded |

The proofs run at reduced sizes set by the define `THR_FORMAL` in `thr_pkg`. The
flow-cache, read-slot and match-stream proofs are k-inductions that hold with the
invariants in their bind files under `dv/formal/`, and each has a cover task that
reaches its key event (for example a read that completes while the other slot is
open). Each property is also a concurrent assertion in the RTL that runs in the
Verilator tests. `doc/verification.rst` lists the tasks and their depths.

## Measured results

Every figure below was measured on this release's RTL, the top-level ones by
`make test-top` at seed 1 in a run of `.ci/run`.

| Figure | Large | Small | Target |
| --- | --- | --- | --- |
| Back-to-back 64-byte frames, flow tracking off, no rules (`throughput_64`) | 1.000 beats per cycle | 1.000 | 1 |
| Ingress stall cycles, one 9,000-byte frame then 200 64-byte frames (`jumbo_then_small`) | 0 | 0 | 0 |
| 64-byte frame, first ingress beat to last egress beat (`latency_64`) | 44 cycles | 48 cycles | 48 |
| Full tables, 512 (128) flows, 64, 128, 256, 512, 1,514, 9,000-byte and random frames (`perf_full_tables`) | 1.000 beats per cycle each | 1.000 each | 1 |
| One-byte short table, 64, 128, 256, 512-byte frames (`perf_short_bytes`) | 1.000, 0.737, 0.922, 1.000 | 1.000 each | 1 |
| One-byte short table, 1,514, 9,000-byte and random frames (`perf_short_bytes`) | 1.000 | 1.000 | 1 |
| Every context missing at 100-cycle latency, 256-byte and random 256 to 9,000-byte frames (`perf_context_miss`) | 1.000, 1.000 | 1.000, 1.000 | 1 |
| Bloom candidates per offset, classes 0, 1, 2, over a million offsets each (`perf_bloom_rate`) | 1.72, 1.66, 1.61 x 10^-4 | 1.80, 2.15, 1.97 x 10^-4 | at most 3.66 x 10^-4 |
| Every offset hits, prefix groups of four (`perf_all_hits`) | 4.61% of line rate (23.6 cycles per beat) | 4.61% (23.6) | above 4% |
| Every offset hits, nested groups of five in one bucket (`perf_all_hits_nested`) | 4.61% (23.6) | 4.61% (23.6) | above 4% |
| Every offset hits, eight-bucket chains of 40 strings (`perf_all_hits_chain`) | 0.60% (180.4) | 0.61% (179.4) | above 4% |
| Every offset hits, a distinct prefix group at every offset, 256, 128, 1,500-byte frames (`review_all_hits_distinct`) | 0.68%, 1.44%, 2.83% | 4.48%, 2.77%, 4.45% | above 4% |
| Pure ACKs on 512 (128) flows whose tail windows all hit, after a swap (`review_pure_acks_after_swap`) | 0.126 beats per cycle, 67 cycles | 0.145, 86 cycles | 1, 48 cycles |
| Held ingress cycles after a swap under 512 (128) flows of 64-byte frames (`swap_all_flows`) | 427 (budget 1,024) | 0 (budget 384) | 2 (3) per flow |

| Unit figure | Large | Small | Target | Measured by |
| --- | --- | --- | --- | --- |
| Parser, back-to-back 64-byte frames | 1.000 beats per cycle | 1.000 | 1 | `make test-parser` |
| Classifier, header records per cycle | 0.500 | 0.500 | 0.5 | `make test-classifier` |
| Flow manager, 512 (128) flows all hitting, headers per cycle | 0.500 | 0.501 | 0.5 | `make test-flow` |
| Flow manager, every context missing at 100-cycle latency, 256-byte frames | 0.125 headers per cycle | 0.063 | 1/8, 1/16 | `make test-flow` |
| Matcher, full tables, random payload | 1.000 beats per cycle | 1.000 | 1 | `make test-matcher` |
| Matcher cycles per beat when every offset hits | 23.62 | 23.66 | at most 27 | `make test-matcher` |
| Verifier cycles per beat when every offset hits, groups of one, two, four, five and five nested | 24.09 | 24.05 | at most 27 | `make test-verifier` |
| Verifier cycles per beat, a class-2 prefix group of 32 strings | 167.47 | 119.62 | at most 27 | `make test-verifier` |
| Correlator cycles per packet, full tables, 64, 128, 256, 512, 1,514 and 9,000-byte frames | 1.91, 3.94, 7.50, 11.99, 15.77, 16.12 | 1.25, 1.84, 2.56, 3.56, 4.02, 4.38 | frame beats | `make test-correlator` |
| Correlator cycles per packet, one-byte short table, 64 to 512-byte frames | 2.63, 6.85, 12.51, 20.40 | met | frame beats | `make test-correlator` |

The correlator testbench feeds the short events four to a transfer, as the matcher
sends them, so its one-byte figures in the large build follow the short-event stream
(2.63 to 20.35 transfers a packet) rather than the correlator. The stage-by-stage
latency of a 64-byte frame is in the Performance section of `doc/interface.rst`.

## Synthesis

`make synth` runs Yosys with the ASAP7 cells and RAM macros and OpenSTA at 425 MHz at
the slow corner, unit by unit and for the whole small build, with the constraints in
`syn/thr_top.sdc`. The RAM wrappers pick the macro shape by total macro area, counting
the placement halo, and then by count. ABC maps the large matcher, the large correlator
and the whole builds with a shorter script (`SYNTH_ABC_FAST`), without its fraiging,
sequential sweep and choice passes, because the default script had not finished the
large correlator after 5,400 s. On the small control unit the shorter script gives
18,615 cells and +1,193 ps against 14,252 cells and +1,107 ps.

Every figure marked "this release" comes from a `make synth` run on this release's RTL.
The large parser, classifier, egress and control units are unchanged since their runs.
The large matcher and correlator figures are from the previous release's RTL, before the
matcher's packed short-event stream and ordered candidate builder and the correlator's
five event slots per lane, and have not been rerun because each run takes hours. The
small matcher was not rerun on its own either, but the whole small build holds it.

| Build | Unit | Cells | Macros | Worst setup slack | Worst hold slack | RTL |
| --- | --- | ---: | --- | ---: | ---: | --- |
| large | parser | 47,235 | 7 fakeregfile_32x46 | +530 ps | | unchanged |
| large | classifier | 348,557 | 7 fakeram7_128x64, 2 fakeram7_64x21, 4 fakeregfile_64x64 | +1,130 ps | | unchanged |
| large | flow | 175,677 | 64 fakeregfile_128x64, 8 fakeregfile_64x64 | +121.4 ps | +48.4 ps | this release |
| large | matcher | 1,546,130 | 768 fakeram7_256x32 | +50.5 ps | +75.4 ps | previous release |
| large | verifier | 266,873 | 240 fakeram7_128x64, 80 fakeram7_256x256, 168 fakeram7_256x32, 37 fakeregfile_64x64 | +144.7 ps | +47.3 ps | this release |
| large | correlator | 778,979 | 1,268 fakeregfile_128x64, 10 fakeregfile_32x46 | +160.7 ps | +47.8 ps | previous release |
| large | egress | 9,994 | 44 fakeregfile_128x64 | +731 ps | | unchanged |
| large | control | 14,325 | none | +1,117 ps | | unchanged |
| small | parser | 40,582 | 4 fakeregfile_32x46 | +665.7 ps | +36.1 ps | this release |
| small | classifier | 91,573 | 1 fakeram7_128x64, 9 fakeram7_64x21 | +1,141.3 ps | +48.5 ps | this release |
| small | flow | 74,166 | 16 fakeregfile_128x64, 8 fakeregfile_64x64 | +193.6 ps | +48.4 ps | this release |
| small | matcher | 708,437 | 768 fakeram7_64x21 | +290.9 ps | +75.4 ps | previous release |
| small | verifier | 167,775 | 110 fakeram7_128x64, 60 fakeram7_64x21, 19 fakeregfile_64x64 | +764.4 ps | +47.3 ps | this release |
| small | correlator | 259,491 | 222 fakeregfile_128x64, 64 fakeregfile_64x64, 6 fakeregfile_32x46 | +372.2 ps | +47.8 ps | this release |
| small | egress | 6,118 | 28 fakeregfile_128x64 | +794.4 ps | +68.1 ps | this release |
| small | control | 14,252 | none | +1,107.4 ps | +76.0 ps | this release |
| small | whole build | 1,524,918 | 111 fakeram7_128x64, 837 fakeram7_64x21, 272 fakeregfile_128x64, 91 fakeregfile_64x64, 10 fakeregfile_32x46 | +313.8 ps | +37.0 ps | this release |

A blank hold figure was not copied from its run. The whole small build's worst path had
been a ripple of about 60 XOR and select stages in a verifier lane's hash (-539.6 ps),
which the shorter ABC script keeps as written. Each hash bit is now the parity of the
input bits ANDed with one seed column. The whole small build now meets 425 MHz, and its worst path ends in the rule correlator's walker (`left_r`). The whole large build, about twice the
cells of the small one, has not been run.

## Layout

`make pnr` takes one unit of one build at a time through the stock OpenROAD flow on
ASAP7 (`syn/config.mk`, the SDC of `make synth` with the reset timed), then times the
routed design at the slow (WC) and fast (BC) corners and fails on an unrouted net, a
router DRC violation or a negative slack. Units are laid out whole, one a run. The
control units have no RAM macros.

| Build | Unit | Cells | Area | Macros | WC setup | WC hold | BC setup | BC hold | DRC | Flow time | RTL |
| --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| small | control | 21,153 | 2,764 um2 | 0 | +734 ps | +37 ps | +848 ps | +34 ps | 0 | 83 min | unchanged |
| large | control | 21,448 | 2,776 um2 | 0 | +771.6 ps | +34.4 ps | +868.4 ps | +34.9 ps | 0 | 115 min | unchanged |
The flow time is the sum of the stage times on a machine shared with other builds. A run
of the small parser unit was still in detailed routing when these figures were written. The
small egress unit did not finish: clock tree synthesis stopped at the resizer's buffer
limit after 2,431 hold buffers, with 1,770 write-data pins of the packet buffer's macros
at down to -301.8 ps of hold slack. Those pins are driven straight from input ports,
whose minimum delay (70 ps) is measured from the ideal clock edge, while the macros'
clock arrives after the clock tree's insertion delay.

## Gate level

`make gate` passed on this release's small build. `rules_basic` at seed 1 passed
(116,272 cycles) with the parser, classifier, flow manager, egress and control as
netlists of `make synth` and the matcher, verifier and correlator in RTL, and the five
netlists, started from X in Icarus, left reset with every control output known. The
large build and the other three units have not been run at gate level.

## Known issues

- With a short table of 64 one-byte strings the large build stalls ingress on 128 and
  256-byte frames (0.737 and 0.922 beats per cycle in `perf_short_bytes`). Random payload then brings 4.45
  short events a beat, more than the four a transfer that the short-event stream
  carries, and the correlator's eight expanders on 16 rule-list banks walk about 6.5
  rule-list words a cycle against the 7.8 needed (review findings S1 and S2). Packing
  any four events into a transfer, with the end marker on the last one, brought full
  tables, missing contexts and this table at 64 and 512 bytes to line rate. An earlier
  trial of eight events a transfer, outside any release, left the correlator at 2.49,
  5.75 and 9.43 cycles for 2, 4 and 8-beat packets, and found that it would also need 32
  rule-list banks or twelve expanders. Full tables, whose short strings are of
  mixed lengths, run at line rate.
- When every offset hits and the hit windows lead into prefix groups that span a chain,
  each candidate walks the whole chain (0.60% and 0.61% of line rate with eight-bucket chains of 40 strings in `perf_all_hits_chain`). Tables
  whose hit windows lead into groups of more than five strings miss the every-offset
  target. A class-2 group of 32 strings takes 167.5 (large) and 119.6 (small) cycles per
  beat in the verifier testbench.
- When every offset starts its own prefix group of four or five nested strings, the
  rule correlator walks the rule lists of thousands of distinct strings a packet
  (`review_all_hits_distinct`, down to 0.68% of line rate in the large build and 2.77% in the small one). Meeting the target needs a wider
  rule-list walk (review finding E1).
- A pure ACK (in order, no payload, no FIN) carries its flow's tail and turns every set
  bit of the tail hit vector into a Bloom candidate, although no string can end in it,
  and after a swap it rebuilds the vector and does not commit, so the next one rebuilds
  again (review finding T1). With tails whose 58 windows all hit, pure ACKs on 512 (128)
  flows run at 0.126 (large) and 0.145 (small) beats per cycle, and a pure ACK takes 67 and 86 cycles (`review_pure_acks_after_swap`).
- The throughput targets assume the rule lists of full tables and fewer than one fired
  rule per cycle. Longer lists on one-byte strings, or traffic that fires more rules,
  can fall below line rate. Neither case is measured.
- The small build meets the 64-byte latency of 48 cycles with no margin. The rule
  correlator takes 14 of them, from the verifier's end marker to the verdict.
- The classifier takes a header every two cycles, the same rate as the flow context
  manager. After a stall that leaves N header records queued in the parser,
  back-to-back 64-byte frames keep their class vectors 2N cycles late.
- The whole large build has not been synthesized, and the large matcher and correlator
  were not rerun on this release's RTL (see Synthesis). The candidate builder's new
  ordering logic lies on the path from its done flags through the lane pick, which only
  the whole small build has timed.
- `make pnr` has finished on the two control units only. The small egress unit fails
  clock tree synthesis on hold at its input-to-macro paths (see Layout), and no unit with
  RAM macros has been laid out yet, so release 1.0 waits.
- `make coverage` ran to its end once, on the RTL before this release's changes to the
  verifier lanes, the short-event stream, the candidate builder and the flow manager's
  commit rule (99.9% of lines, 99.7% of branches, 43 of 44 cover points, see
  `doc/verification.rst`). The egress testbench now hits the missing
  `c_verdict_fifo_full`, and the top-level test `verdict_fifo_full` does not fill the
  verdict FIFO. `c_flow_read_waits_slot` is hit only in the small build.
- `make soak` was not run on this release. On the previous release, seeds 23 and 37
  passed on both builds and seed 11 on the large build (50,000 frames each). Short runs
  of `random_soak` with the stricter context image check passed on this release (6,000
  frames at seed 23 in the small build and 5,000 in the large one). CI runs
  `random_long`, 2,000 frames per build.
- The egress progress proof is bounded (depth 18). The other proofs are unbounded.
- m017 is waived as equivalent (`dv/mutants/waived.tsv`). m021 survives its test and
  is proved equivalent by a Yosys `equiv_induct` script rather than by eqy, whose split
  of the matcher did not finish, and only in the small build. m022 is killed by the
  large build's matcher test, although its script proves it equivalent in the small
  build. m027's line left the event filter when its update logic was flattened, so the
  row was removed and m031 drawn in its place by `dv/mutants/draw.sh`.
- The carry of a counter into its high word is tested only in the control testbench,
  because reaching 2^32 events at the top level takes too long.
- The pipeline Murphi model runs at a reduced size. `doc/flow_protocol.rst` lists what
  it leaves out.
- Yosys's check pass does not finish on the flattened design in CI time, so `elab`
  checks each module on its own. Combinational loops that cross module boundaries are
  left to Verilator's lint.
- The last run of `.ci/run` on this machine took 54 min 37 s, against the aim of half an
  hour, beside a synthesis and a layout run: lint 12 min 48 s, elab 10 min 44 s, test
  54 min 37 s, formal 5 min 16 s and mutants 32 min 48 s, side by side. The builds of
  the two top levels and their tests are the long part of `test`.
