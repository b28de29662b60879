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
| Window matcher | Carried tail restored from the cache with forwarding of pending tail writes, short comparator, three Bloom classes with four H3 hashes on tables replicated per offset, tail hit vector, candidate builder |
| Candidate queue and verifier lanes | 64-deep lane-wide queue, lanes with their own displacement tables and signature stores of 256 (64) five-entry buckets per class, chains of up to eight buckets, a registered access per store slice, merge back to dispatch order |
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

Top-level figures come from `make test-top` at seed 1, both builds. The 64-byte latency
and the full-table figures were measured on the RTL of this release. The large build's
figures for the one-byte short table and missing contexts come from an earlier run on an
RTL that still had a register at the verifier's candidate input (one cycle more for every
candidate and end marker), and the other figures from the run before this release's
change to the verifier's candidate queue. That change offers every word in the same cycle
as before, which a SymbiYosys comparison with the previous queue shows at depths up to 16.

| Figure | Large | Small | Target |
| --- | --- | --- | --- |
| Back-to-back 64-byte frames, flow tracking off, no rules (`throughput_64`) | 1.000 beats per cycle | 1.000 | 1 |
| Ingress stall cycles, one 9,000-byte frame then 200 64-byte frames (`jumbo_then_small`) | 0 | 0 | 0 |
| 64-byte frame, first ingress beat to last egress beat (`latency_64`) | 44 cycles | 48 cycles | 48 |
| Full tables, 512 (128) flows, 64, 512, 1,514, 9,000-byte and random frames (`perf_full_tables`) | 1.000 beats per cycle | 1.000 | 1 |
| Full tables, 128 and 256-byte frames (`perf_full_tables`) | 0.891, 0.944 | 1.000, 1.000 | 1 |
| One-byte short table, 64, 128, 256, 512-byte frames (`perf_short_bytes`) | 0.829, 0.496, 0.490, 0.608 | 1.000 each | 1 |
| One-byte short table, 1,514, 9,000-byte and random frames (`perf_short_bytes`) | 1.000 | 1.000 | 1 |
| Every context missing at 100-cycle latency, 256-byte and random 256 to 9,000-byte frames (`perf_context_miss`) | 0.901, 1.000 | 1.000, 1.000 | 1 |
| Bloom candidates per offset, classes 0, 1, 2, over a million offsets each (`perf_bloom_rate`) | 2.09, 1.68, 1.81 x 10^-4 | 2.06, 1.92, 2.05 x 10^-4 | at most 3.66 x 10^-4 |
| Every offset hits, prefix groups of four (`perf_all_hits`) | 4.61% of line rate (23.6 cycles per beat) | 4.61% of line rate (23.6 cycles per beat) | above 4% |
| Every offset hits, eight-bucket chains of 40 strings (`perf_all_hits_chain`) | 0.44% (244.9 cycles per beat) | 0.45% (243.4 cycles per beat) | above 4% |
| Held ingress cycles after a swap under 512 (128) flows of 64-byte frames (`swap_all_flows`) | 499 (budget 1,024) | 0 (budget 384) | 2 (3) per flow |

| Unit figure | Large | Small | Target | Measured by |
| --- | --- | --- | --- | --- |
| Parser, back-to-back 64-byte frames | 1.000 beats per cycle | 1.000 | 1 | `make test-parser` |
| Classifier, header records per cycle | 0.500 | 0.500 | 0.5 | `make test-classifier` |
| Flow manager, 512 (128) flows all hitting, headers per cycle | 0.500 | 0.501 | 0.5 | `make test-flow` |
| Flow manager, every context missing at 100-cycle latency, 256-byte frames | 0.125 headers per cycle | 0.063 | 1/8, 1/16 | `make test-flow` |
| Matcher, full tables, random payload | 0.999 beats per cycle | 1.000 | 1 | `make test-matcher` |
| Matcher cycles per beat when every offset hits | 23.6 | 23.7 | at most 27 | `make test-matcher` |
| Verifier cycles per beat when every offset hits, groups of one, two, four and five | 24.09 | 24.05 | at most 27 | `make test-verifier` |
| Verifier cycles per beat, five nested strings confirmed by one bucket read | 48.03 | 47.97 | at most 27 | `make test-verifier` |
| Verifier cycles per beat, a class-2 prefix group of 32 strings | 167.47 | 119.62 | at most 27 | `make test-verifier` |
| Correlator cycles per packet, full tables, 64, 128, 256, 512, 1,514 and 9,000-byte frames | 1.98, 3.99, 7.28, 12.12, 15.85, 18.00 | 1.19, 1.91, 2.68, 3.48, 4.02, 4.25 | frame beats | `make test-correlator` |
| Correlator cycles per packet, one-byte short table, 64 to 512-byte frames | 2.64, 6.69, 12.48, 20.42 | met | frame beats | `make test-correlator` |

The stage-by-stage latency of a 64-byte frame is in the Performance section of
`doc/interface.rst`.

## Synthesis

`make synth` runs Yosys with the ASAP7 cells and RAM macros and OpenSTA at 425 MHz at
the slow corner, unit by unit and for the whole small build, with the constraints in
`syn/thr_top.sdc`. The RAM wrappers pick the macro shape by total macro area, counting
the placement halo, and then by count. ABC maps the large matcher, the large correlator
and the whole builds with a shorter script (`SYNTH_ABC_FAST`), without its fraiging,
sequential sweep and choice passes, because the default script had not finished the
large correlator after 5,400 s. On the small control unit the shorter script gives
18,615 cells and +1,193 ps against 14,252 cells and +1,107 ps. The figures below are
from `make synth` runs of single units. The matcher and correlator figures are from the
RTL of this release without its verifier change, which touches neither unit. The verifier
figures are from this release.

| Build | Unit | Cells | Macros | Worst setup slack | Worst hold slack |
| --- | --- | ---: | --- | ---: | ---: |
| large | parser | 47,235 | 7 fakeregfile_32x46 | +530 ps | |
| large | classifier | 348,557 | 7 fakeram7_128x64, 2 fakeram7_64x21, 4 fakeregfile_64x64 | +1,130 ps | |
| large | flow | 175,277 | 64 fakeregfile_128x64, 8 fakeregfile_64x64 | +133 ps | |
| large | matcher | 1,546,130 | 768 fakeram7_256x32 | +50.5 ps | +75.4 ps |
| large | verifier | 266,539 | 240 fakeram7_128x64, 80 fakeram7_256x256, 168 fakeram7_256x32, 37 fakeregfile_64x64 | +107.1 ps | +47.3 ps |
| large | correlator | 778,979 | 1,268 fakeregfile_128x64, 10 fakeregfile_32x46 | +160.7 ps | +47.8 ps |
| large | egress | 9,994 | 44 fakeregfile_128x64 | +731 ps | |
| large | control | 14,325 | none | +1,117 ps | |
| small | parser | 40,582 | 4 fakeregfile_32x46 | +666 ps | |
| small | classifier | 91,853 | 1 fakeram7_128x64, 9 fakeram7_64x21 | +1,183 ps | |
| small | flow | 74,557 | 16 fakeregfile_128x64, 8 fakeregfile_64x64 | +195 ps | |
| small | matcher | 708,437 | 768 fakeram7_64x21 | +290.9 ps | +75.4 ps |
| small | verifier | 167,458 | 110 fakeram7_128x64, 60 fakeram7_64x21, 19 fakeregfile_64x64 | +923.4 ps | +47.3 ps |
| small | correlator | 251,869 | 196 fakeregfile_128x64, 64 fakeregfile_64x64, 5 fakeregfile_32x46 | +329 ps | |
| small | egress | 6,118 | 28 fakeregfile_128x64 | +794 ps | |
| small | control | 14,252 | none | +1,107 ps | |
| small | whole build | 1,524,382 | 111 fakeram7_128x64, 837 fakeram7_64x21, 246 fakeregfile_128x64, 91 fakeregfile_64x64, 9 fakeregfile_32x46 | -539.6 ps | +37.0 ps |

Every unit of both builds meets 425 MHz, and the whole small build does not. A blank hold
figure was not copied from its run. The whole small build's worst path runs from the
verifier's candidate queue RAM through a ripple-carry adder of 60 stages in a lane's hash
to its partial-sum register. The shorter ABC script keeps the adders' ripple structure,
which the default script rebuilds, and the small verifier meets with +923.4 ps when
mapped on its own with the default script. The large verifier's queue now writes its macros from registered enable, address and
data a cycle after the push and forwards a word that its own read meets, so the input
valid no longer fans out to the macros' write enables (-116.4 ps before) and no word
leaves later than before. The whole large build, about twice the cells of the small one,
has not been run.

## Layout

`make pnr` takes one unit of one build at a time through the stock OpenROAD flow on
ASAP7 (`syn/config.mk`, the SDC of `make synth` with the reset timed), then times the
routed design at the slow (WC) and fast (BC) corners and fails on an unrouted net, a
router DRC violation or a negative slack. So far only the small control unit has been
run.

| Build | Unit | Cells | Area | Macros | WC setup | WC hold | BC setup | BC hold | DRC | Flow time |
| --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: |
| small | control | 21,153 | 2,764 um2 | 0 | +734 ps | +37 ps | +848 ps | +34 ps | 0 | 83 min |

The flow time is the sum of the stage times on a machine shared with other builds.
Detailed routing took 42 minutes and 8 GB of memory.

## Known issues

- With full tables the large build stalls ingress on 128 and 256-byte frames (0.891
  and 0.944 beats per cycle in `perf_full_tables`). The first cause, an eight-packet
  limit on end records in the parser, is removed: the parser now holds an end record
  for every packet in flight. What remains is the matcher's short-event stream, which
  runs every cycle while its 8-entry queue holds the matcher. A transfer takes at most
  one event from each group of short entries (entry index mod 4) and the end marker takes
  a transfer of its own, so a 128-byte packet needs 4.72 transfers on average for 4
  beats. In a trial outside this release, a matcher that packs any four pending events
  into a transfer and puts the end marker on the last one ran `perf_full_tables` and
  `perf_context_miss` at 1.000 with a 64-byte latency of 44 cycles, in the large build.
  Its timing has not been checked.
- With the short table of 64 one-byte strings the large build runs at 0.829, 0.496,
  0.490 and 0.608 beats per cycle on 64, 128, 256 and 512-byte frames
  (`perf_short_bytes`), for the same reason. A stream of eight events a transfer would
  also need 32 rule-list banks or twelve expanders in the correlator, which a trial
  outside this release put at 2.49, 5.75 and 9.43 cycles for 2, 4 and 8 beats.
- With every context missing at 100-cycle latency, the large build runs at 0.901 beats
  per cycle on 256-byte frames (`perf_context_miss`). The parser's end-record limit
  accounted for most of the stall (0.526 before). The rest is the matcher's short-event
  stream, as above (9.15 transfers per 8-beat packet). The flow manager never waited on
  a context fill in that run. The small build meets the target.
- When every offset hits and the hit windows lead into prefix groups that span a chain,
  each candidate walks the whole chain: 0.44% (large) and 0.45% (small) of line rate with
  eight-bucket chains of 40 strings (`perf_all_hits_chain`). A class-2 group of 32 strings takes
  167 (large) and 120 (small) cycles per beat in the verifier testbench. Five nested
  strings confirmed by one bucket read take two merge cycles, 48 cycles per beat,
  because the verified beat has four event slots per lane. Five slots per lane would
  widen the correlator's event filter and is not done.
- The throughput targets assume the rule lists of full tables and fewer than one fired
  rule per cycle. Longer lists on one-byte strings, or traffic that fires more rules,
  can fall below line rate. Neither case is measured.
- The small build meets the 64-byte latency of 48 cycles with no margin. The rule
  correlator takes 14 of them, from the verifier's end marker to the verdict.
- The classifier takes a header every two cycles, the same rate as the flow context
  manager. After a stall that leaves N header records queued in the parser,
  back-to-back 64-byte frames keep their class vectors 2N cycles late.
- The whole small build misses 425 MHz by 539.6 ps (`make synth`, setup TNS -545 ns),
  on ripple-carry adders whose structure ABC's shorter script keeps (see Synthesis). The
  whole large build has not been synthesized. The large matcher and correlator, mapped
  with the same shorter script, meet timing.
- `make pnr` has been run only on the small control unit. Now that every unit meets
  timing in `make synth`, the other units wait for their layout runs, and release 1.0
  waits for them.
- `make coverage` has not been run to its end. The instrumented top-level builds take
  over 30 minutes each on a shared machine, and a run started in this release was
  stopped after three unit testbenches to free memory for synthesis. A partial run of
  the unit testbenches gave 86.4% of lines and 89.8% of branches. The control testbench now hits
  `c_counter_snapshot_carry`. The top-level test `verdict_fifo_full` is written for
  `c_verdict_fifo_full`, but its hit is not yet confirmed by an instrumented run.
- The egress progress proof is bounded (depth 18). The other proofs are unbounded.
- m017 is waived as equivalent (`dv/mutants/waived.tsv`). m021 survives its test and
  is proved equivalent by a Yosys `equiv_induct` script rather than by eqy, whose split
  of the matcher did not finish, and only in the small build. m022 is killed by the
  large build's matcher test, although its script proves it equivalent in the small
  build, so equivalence in one build says nothing of the other.
- `make soak` ran seeds 23 and 37 on both builds on the RTL before this release's verifier
  change, and both passed (50,000 frames each, 3,069 to 3,538 rules fired, 25 swaps and
  215 to 260 context errors a run, about 80 minutes a run on a shared machine). Seed 11
  passed on the large build before the parser's end-record change. Seed 41 and seed 11 on
  the small build were not run. CI runs `random_long`, 2,000 frames per build.
- The top-level random run injects context read errors only on the first segment of a
  context never used before. The other read and write error cases are directed, in
  `context_errors`. The context image check does not compare the tail hit vector or
  tail bytes beyond the valid length.
- A stricter context image check, not yet in the tests, finds that a zero-length
  in-order segment without FIN, arriving after a swap, leaves the context with the tail
  hit vector stamped with the new generation, where the sequence table says that nothing
  changes (the old generation is expected). It shows in `random_long` at seed 1 in the
  small build and at seed 3 in the large one. Whether the design or the specification is
  to change is not yet decided. At seeds 2 and 3, the large build's `perf_full_tables`
  and `perf_context_miss` reach their targets, so their listed misses hold at seed 1,
  the seed CI runs.
- The carry of a counter into its high word is tested only in the control testbench,
  because reaching 2^32 events at the top level takes too long.
- The pipeline Murphi model runs at a reduced size. `doc/flow_protocol.rst` lists what
  it leaves out.
- Yosys's check pass does not finish on the flattened design in CI time, so `elab`
  checks each module on its own. Combinational loops that cross module boundaries are
  left to Verilator's lint.
- The last CI run took 2,298 s (38 minutes), against the aim of half an hour. In a
  rehearsal on this 8-core machine the mutants took 41 minutes and the top-level tests
  42 minutes, most of it building both top levels beside the mutants. The top-level
  tests run in two shards per build, four processes side by side, and their runs took
  at most 8 minutes.
