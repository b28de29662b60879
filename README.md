# Theremin-DPI

Theremin-DPI is an inline signature-matching engine for 100G Ethernet, written in
SystemVerilog. It sits on a MAC receive path, passes every frame through unchanged and
in order, and tags each frame with a 64-bit verdict on its last beat. The large build
takes 32-byte beats (108.8 Gb/s at 425 MHz) and the small build takes 16-byte beats for
50G ports. Both come from one source, and the small build is selected with the macro
`THR_SMALL`. The ports, registers and tables are specified in the Theremin-DPI interface
specification (`doc/interface.rst`).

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

Rates are in beats per cycle, so 1.000 is line rate. A count written as 512 (128) gives
the large build first and the small build in parentheses. Top-level figures come from
`make test-top` at seed 1. A capacity has no target, and it counts as measured when the
named test loads it full.

| Feature | Large | Small | Target | Measured by |
| --- | --- | --- | --- | --- |
| Strings in all | 3,136 | 784 | | `make test-top`, `perf_full_tables` |
| Strings per Bloom class | 1,024 | 256 | | `make test-tables`, full classes in prefix groups of 2 to 7, 9 and 17 |
| Short strings of one to three bytes | 64 | 16 | | `make test-top`, `perf_short_bytes` (every entry one byte) |
| Strings that share a first window (prefix group) | 40 | 40 | | `make test-top`, `perf_all_hits_chain` |
| Rules of up to four strings | 4,096 | 1,024 | | `make test-top`, `perf_full_tables` |
| Rule-list words | 8,192 | 2,048 | | not measured full, `make test-tables` checks that 4,096 (1,024) rules of four strings fit |
| Header classes, address entries, port ranges | 256, 64, 64 | 64, 16, 16 | | `make test-top`, `perf_full_tables`, and `make test-classifier` |
| Frame length | 1 to 9,216 bytes | 1 to 9,216 bytes | | not measured |
| Flow contexts in memory | 65,536 | 16,384 | | not measured |
| Context cache entries | 512 | 128 | | `make test-top`, `perf_full_tables`, and `make test-flow`, "throughput, every flow hitting, 64-byte frames" |
| Outstanding context reads | 64 | 32 | | `make test-flow`, "throughput, every context missing at 100 cycles, 256-byte frames" (`c_flow_read_slots_busy`) |
| Verifier lanes | 4 | 2 | | not measured |
| Packets between first ingress beat and verdict | 64 | 64 | | not measured |
| Packet buffer | 1,024 beats, 512 packets | 1,024 beats, 512 packets | | `make test-egress`, phases `beat_limit` and `packet_limit` |
| Verdict FIFO | 512 verdicts | 512 verdicts | | `make test-egress`, phase `verdict_queue_full` (the top-level `verdict_fifo_full` does not fill it, see Known issues) |
| Back-to-back 64-byte frames, flow tracking off, no rules | 1.000 | 1.000 | 1 | `make test-top`, `throughput_64`, and `make test-parser`, `rate-64` |
| Full tables, 512 (128) flows, 64, 128, 256, 512, 1,514, 9,000-byte and random frames | 1.000 each | 1.000 each | 1 | `make test-top`, `perf_full_tables` |
| One-byte short table, 64, 128, 256, 512, 1,514, 9,000-byte and random frames | 1.000 each | 1.000 each | 1 | `make test-top`, `perf_short_bytes` |
| One-byte short tables of 334 (83) rules of random rule IDs, placed in entries by the table builder, six (two) tables, 64, 128, 192, 256, 512, 1,514 and 9,000-byte frames | 1.000 each | 1.000 each | 1 | `make test-top`, `perf_short_bytes_tables` |
| One-byte short tables with 19 (rule, slot) pairs on rule IDs of one residue mod 32, then mod 64, placed by the table builder (at most 4 one-byte pairs a bank), same frames | 1.000 each | 1.000 each | 1 | `make test-top`, `perf_short_bytes_tables` |
| The mod-64 table with those 19 pairs forced into one scoreboard bank, above the large build's limit of 13 and within the small build's 26, same frames | 0.879 and 0.922 at 192 and 256 bytes, 1.000 at the others, reported | 1.000 each | exact verdicts, and 1 in the small build | `make test-top`, `perf_short_bytes_tables` |
| Every context missing at 100-cycle latency, 256-byte and random 256 to 9,000-byte frames | 1.000, 1.000 | 1.000, 1.000 | 1 | `make test-top`, `perf_context_miss` |
| Ingress stall cycles, one 9,000-byte frame then 200 64-byte frames | 0 | 0 | 0 | `make test-top`, `jumbo_then_small` |
| Header records per cycle, classifier, and flow manager with 512 (128) flows hitting | 0.500, 0.500 | 0.500, 0.501 | 0.5 | `make test-classifier`, "full rate", and `make test-flow`, "throughput, every flow hitting, 64-byte frames" |
| 64-byte frame, first ingress beat to last egress beat | 43 cycles | 47 cycles | at most 48 cycles | `make test-top`, `latency_64` |
| Bloom candidates per offset, classes 0, 1, 2, full tables, random payload | 1.83, 1.76, 1.70 x 10^-4 | 1.96, 1.93, 1.99 x 10^-4 | at most 3.66 x 10^-4 | `make test-top`, `perf_bloom_rate` |
| Every offset hits, prefix groups of four | 4.61% of line rate (23.6 cycles per beat) | 4.61% (23.6) | above 4% | `make test-top`, `perf_all_hits` |
| Every offset hits, nested groups of five in one bucket | 4.61% (23.6) | 4.61% (23.6) | above 4% | `make test-top`, `perf_all_hits_nested` |
| Every offset hits, eight-bucket chains of 40 strings | 0.60% (180.4), missed, see Known issues | 0.61% (179.4), missed, see Known issues | above 4% | `make test-top`, `perf_all_hits_chain` |
| Every offset hits, a distinct prefix group at every offset, 256, 128, 1,500-byte frames | 2.11%, 2.81%, 3.98%, missed, see Known issues | 4.59%, 4.09%, 4.47% | above 4% | `make test-top`, `review_all_hits_distinct` |
| Held ingress cycles after a swap under 512 (128) flows of 64-byte frames | 426 (budget 1,024) | 0 (budget 384) | 2 (3) per flow | `make test-top`, `swap_all_flows` |
| Pure ACKs after a swap on 512 (128) flows whose tail windows all hit | 1.000, 41 cycles, no candidate | 1.000, 45 cycles, no candidate | 1, at most 48 cycles | `make test-top`, `review_pure_acks_after_swap` |
| A FIN alone after a swap, then a segment, tail starts -63 to -1 for a string of each class | 94 rules of 94 expected | 94 of 94 | every rule | `make test-top`, `review_fin_after_swap` |
| Reset of one cycle, in traffic and at power-up from random state | every frame leaves in order with the model's verdict | every frame leaves in order with the model's verdict | a complete reset | `make test-top`, `reset_one_cycle` and `reset_power_up`, and the unit tests of the control unit, classifier, matcher, verifier and correlator |
| Verdicts and match records, one record per fired rule, in packet order | compared with the model | compared with the model | no missed or false rule | every test of `make test-top`, and `make formal`, `correlator_match-prove` |
| Match stream rate | not measured | not measured | one record per cycle | not measured |
| Counters of 64 bits, read as snapshots | 23 | 23 | | `make test-top`, `counters`, and `make test-egress`, control test `counters` (carry into the high word only there, see Known issues) |
| C register header `sw/thr_regs.h` | every register, field, counter and table word | every register, field, counter and table word | | `make test-top`, `register_header` |

| Unit | What it does |
| --- | --- |
| Parser | Ethernet with up to two VLAN tags, IPv4 with options, IPv6 without extension headers, TCP and UDP, every flag of the specification, a new frame every two beats, payload realigned to lane 0 with Ethernet padding removed |
| Header classifier | Address, port-range and class tables in two banks, source and destination fields compared in two steps with one compare bank, class vector into a 64-deep FIFO |
| Flow context manager | CRC-32 flow hash, fully associative context cache with a pipelined CAM and clock replacement, read slots with out-of-order returns, write-back buffer, the eight-row sequence table and one commit point per packet, read and write errors |
| Window matcher | Carried tail restored from the cache with forwarding of pending tail writes, short comparator whose entries carry their rule lists, with any eight (four) events of a packet a transfer, three Bloom classes with four H3 hashes on tables replicated per offset, tail hit vector, candidate builder that sends each class's candidates in rising start position |
| Candidate queue and verifier lanes | 64-deep lane-wide queue, lanes with their own displacement tables and signature stores of 256 (64) five-entry buckets per class, each entry with its string's bounds and rule list, chains of up to eight buckets, a registered access per store slice, merge back to dispatch order with five event slots per lane |
| Rule correlator | Event filter on every lane's events each cycle against the bounds they carry, 16 (8) expanders over 32 (16) rule-list banks, 64 (32) rule-table and scoreboard banks whose entries the rule compiler places and which hold the rule IDs they report, with slot windows and the class check, each scoreboard bank moving to the next packet on its own, verdict builder and match stream |
| Packet buffer and egress | Frames released in order with the verdict on the last beat |
| Control | AXI4-Lite registers, indirect table access, generation swap with the pending rule, sticky errors, counter snapshots |

Software sees the block through the C register header `sw/thr_regs.h`, which the
top-level testbench uses for every register access. The flow context protocol was
model-checked in Murphi before its RTL was written (`make model`, Flow context protocol,
`doc/flow_protocol.rst`). The findings of the design review and their covering tests are
in Design review (`doc/design_review.rst`), and the test plan with its cover points in
Verification (`doc/verification.rst`).

## Build and test

You need Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, g++,
Python 3, ccache and tshark. `.ci/run` installs the Debian and Python packages it needs
and runs these checks side by side, with the other checks at a lower priority than
`test`, whose top-level builds take longest:

```
make test TEST_JOBS=4 UNIT_COVERAGE=1 & make mutants & make elab & make lint & make formal
make coverage-units-report
```

CI builds the unit tests with coverage, and the coverage check judges their data once
`test` has ended. A run of `.ci/run` on a clean clone of this release (commit bcd2989,
after which only this paragraph changed), with an empty HOME, passed all six checks in
33 min 32 s on an otherwise idle machine (lint 14 min 57 s, elab 18 min 18 s, test
33 min 29 s, coverage 2 s, formal 19 min 50 s and mutants 33 min 30 s), over the half
hour that CI aims at. The top-level tests with coverage do not fit in CI's half hour, so they
run only in `make coverage`, outside CI.

| Target | What it does |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint.vlt` |
| `elab` | Yosys reads every module of each build on its own, with the modules below it as black boxes, and fails on a latch, combinational loop, undriven or multiply driven net |
| `test` | Unit tests of every unit, the model and table-builder self-tests, the tshark cross-check, and the top-level tests in both builds (`TEST_JOBS` runs several at once, and `UNIT_COVERAGE=1` builds the unit tests with coverage) |
| `coverage-units` | The unit tests built with line, branch and user coverage, then `coverage-units-report`, which requires 90% of the lines and of the branches of the RTL and every cover point hit, with the exclusions in `dv/coverage/exclusions.vlt`. CI runs the same check as `make test UNIT_COVERAGE=1` followed by `coverage-units-report`. |
| `coverage` | The unit and top-level tests built with coverage, then `coverage-report`, with the same limits and the top-level data added, outside CI |
| `formal` | SymbiYosys proofs, listed below |
| `mutants` | The deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its unit's test in the small build and, if it survives there, in the large build, or proved equivalent by its Yosys equivalence script |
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
`dv/tables/`. `dv/tests/known_failures.txt` lists the top-level tests that fail, with
their figures. A listed test that passes fails the run.

| Proof (`make formal`) | Kind |
| --- | --- |
| Candidate queue loses, duplicates and reorders nothing (flops and RAM) | unbounded |
| Egress releases frames in ingress order with exactly one verdict each, credits and buffer counts within their limits, with its queues in flops and in RAM | unbounded |
| A held egress beat whose verdict is in leaves within three cycles while ready is low at most two cycles in a row | bounded, depth 18 |
| At most one cache entry per context index, no entry reassigned while pinned or filling, no memory read ahead of an unacknowledged write-back of the same index | unbounded |
| A read slot's data is written only into the entry that issued it, in order | unbounded |
| Match records leave in packet order | unbounded |

The proofs run at reduced sizes set by the define `THR_FORMAL` in `thr_pkg`. The
flow-cache, read-slot and match-stream proofs are k-inductions that hold with the
invariants in their bind files under `dv/formal/`, and each has a cover task that
reaches its key event (for example a read that completes while the other slot is
open). Each property is also checked in the Verilator tests by a concurrent assertion,
in the RTL or in a bound checker. Verification, section Formal proofs, lists the tasks
and their depths.

## Measured results

Every figure was measured on this release's RTL. The top-level figures are in the
Features table, from `make test-top` at seed 1.

`make soak` ran `random_soak` on seeds 11, 23, 37 and 41, 50,000 frames per build and
seed with 25 table swaps each, and all eight runs passed with no difference in the
context image. A large run took 48 to 61 minutes and a small run 44 to 50 minutes on a
loaded 8-core machine.

| Unit figure | Large | Small | Target | Measured by |
| --- | --- | --- | --- | --- |
| Parser, back-to-back 64-byte frames | 1.000 beats per cycle | 1.000 | 1 | `make test-parser` |
| Classifier, header records per cycle | 0.500 | 0.500 | 0.5 | `make test-classifier` |
| Flow manager, 512 (128) flows all hitting, headers per cycle | 0.500 | 0.501 | 0.5 | `make test-flow` |
| Flow manager, every context missing at 100-cycle latency, 256-byte frames | 0.125 headers per cycle | 0.063 | 1/8, 1/16 | `make test-flow` |
| Matcher, full tables, random payload | 1.000 beats per cycle | 1.000 | 1 | `make test-matcher` |
| Matcher, one-byte short table, 128, 192, 256 and 512-byte frames | 1.000 beats per cycle each | 1.000 each | 1 | `make test-matcher` |
| Matcher cycles per beat when every offset hits | 23.62 | 23.66 | at most 27 | `make test-matcher` |
| Verifier cycles per beat when every offset hits, groups of one, two, four, five and five nested | 24.09 | 24.05 | at most 27 | `make test-verifier` |
| Verifier cycles per beat, a class-2 prefix group of 32 strings | 167.47 | 119.62 | at most 27 | `make test-verifier` |
| Correlator cycles per packet, full tables, 64, 128, 192, 256, 512, 1,514 and 9,000-byte frames | 1.90, 3.69, 5.37, 7.03, 11.75, 15.02, 17.62 | 1.23, 1.87, 2.27, 2.74, 3.46, 3.92, 4.62 | frame beats | `make test-correlator` |
| Correlator cycles per packet, one-byte short table, 64, 128, 192, 256 and 512-byte frames | 2.02, 4.52, 6.58, 8.71, 15.36 | 1.94, 4.10, 6.02, 7.46, 11.72 | frame beats | `make test-correlator` |
| Correlator, sustained rule-list words and scoreboard updates per cycle, one-byte short table in full transfers, 512-byte frames | 7.26, 18.77 | 2.80, 7.52 | 7.9, 14.6 (0.99, 1.82) | `make test-correlator` |
| Correlator, end marker of the last event stream to verdict | 13 cycles | 13 cycles | | `make test-correlator` |

The correlator testbench feeds the short events as the matcher sends them, eight (four)
to a transfer, so its one-byte figures follow the short-event stream rather than the
correlator (4.52 transfers a packet for the 4.52 cycles at 128 bytes in the large
build). The testbench accepts a figure above the frame's beats only when the correlator
keeps up with such a stream, within 2%. It also sweeps 20 random one-byte tables of about
335 (84) rules and two with crowded rule IDs at every frame length, all placed by the
table builder, which puts at most 4 one-byte pairs in a scoreboard bank. Every table
keeps up with its stream, and the worst figure is 0.862 beats per cycle (table random 19,
128-byte frames, 4.64 cycles a packet for 4.59 transfers) in the large build and 1.823 in
the small one. A run with one bank loaded to the limit of 13 (small build 26) one-byte
pairs keeps up with the stream at 160 to 208-byte frames, and with every transfer full
it runs 1.058 to 1.167 (small build 1.014 to 1.077) beats per cycle. To measure the
correlator's own rate the testbench also runs the one-byte table with every transfer
full, and the sustained words and updates above come from that run. Placed lists are
shorter than the lists of the specification's full tables, so the rule-list words fall
below that demand while the updates exceed it. The targets in that row are the demand of
the interface specification, section Performance. The stage-by-stage latency of a
64-byte frame is in the interface specification, section Latency.

## Synthesis

`make synth` runs Yosys with the ASAP7 cells and RAM macros and OpenSTA at 425 MHz at
the slow corner, unit by unit and for the whole small build, with the constraints in
`syn/thr_top.sdc`. The RAM wrappers pick the macro shape by total macro area, counting
the placement halo, and then by count. ABC maps the large matcher, the large correlator
and the whole builds with a shorter script (`SYNTH_ABC_FAST`), without its fraiging,
sequential sweep and choice passes, because the default script had not finished the
large correlator after 5,400 s.

This release stores the rule ID in each rule-table entry, which takes a third macro in
every rule-table bank, and checks rule classes at the verdict builder's bank heads. The
correlators of both builds, both rule groups and the small verifier were run on this
release's RTL and constraints. The small correlator gained 12,283 cells and 32
fakeregfile_64x64, and the large one, against the RTL with 32 banks, 152,462 cells and
64 fakeregfile_128x64. Run alone as the top of `syn/synth.py`, with 700 ps budgets on
its ports, the large verdict builder grew from 11,588 to 44,103 cells, for the 64 class
lookups at the bank heads, and its worst slack rose from +133.7 to +356.3 ps. The small
verifier's worst hold went from +47.3 to +18.9 ps with the 33 ps minimum input delay,
on a path from its table command port. The control units were run on these
constraints in the release before. Every other row comes from runs with the 70 ps
minimum input delay, on RTL whose logic has not changed since, so its setup slack
stands and its hold slack holds for paths between registers and RAMs. A path from an input port loses 37 ps of hold slack
with the 33 ps delay. The large classifier's run did not record hold slack. The whole
small build was run on earlier RTL, and the whole large build, about twice the cells of
the small one, has never been run, so the large build is timed unit by unit.

| Build | Unit | Cells | Macros | Worst setup slack | Worst hold slack |
| --- | --- | ---: | --- | ---: | ---: |
| large | parser | 50,605 | 7 fakeregfile_32x46 | +537.1 ps | +48.4 ps |
| large | classifier | 348,557 | 7 fakeram7_128x64, 2 fakeram7_64x21, 4 fakeregfile_64x64 | +1,130 ps | not recorded |
| large | flow | 175,836 | 64 fakeregfile_128x64, 8 fakeregfile_64x64 | +254.2 ps | +48.5 ps |
| large | matcher | 1,583,298 | 768 fakeram7_256x32 | +50.5 ps | +75.4 ps |
| large | verifier | 333,290 | 240 fakeram7_128x64, 120 fakeram7_256x256, 128 fakeram7_256x32, 37 fakeregfile_64x64 | +696.8 ps | +47.3 ps |
| large | correlator | 1,238,362 | 352 fakeregfile_128x64, 24 fakeregfile_32x46 | +246.0 ps | +47.8 ps |
| large | egress | 10,789 | 44 fakeregfile_128x64 | +682.9 ps | +68.0 ps |
| large | control | 14,385 | none | +1,116.4 ps | +40.5 ps |
| small | parser | 42,428 | 4 fakeregfile_32x46 | +644.3 ps | +48.4 ps |
| small | classifier | 91,573 | 1 fakeram7_128x64, 9 fakeram7_64x21 | +1,141.3 ps | +48.5 ps |
| small | flow | 74,686 | 16 fakeregfile_128x64, 8 fakeregfile_64x64 | +210.3 ps | +48.4 ps |
| small | matcher | 714,456 | 768 fakeram7_64x21 | +284.7 ps | +75.4 ps |
| small | verifier | 196,834 | 140 fakeram7_128x64, 20 fakeram7_64x21, 19 fakeregfile_64x64 | +912.7 ps | +18.9 ps |
| small | correlator | 270,698 | 40 fakeregfile_128x64, 96 fakeregfile_64x64, 11 fakeregfile_32x46 | +369.7 ps | +47.8 ps |
| small | egress | 6,688 | 28 fakeregfile_128x64 | +772.0 ps | +68.0 ps |
| small | control | 14,313 | none | +1,107.4 ps | +40.5 ps |
| small | whole build, earlier RTL | 1,554,453 | 141 fakeram7_128x64, 797 fakeram7_64x21, 90 fakeregfile_128x64, 91 fakeregfile_64x64, 15 fakeregfile_32x46 | +489.7 ps | +47.8 ps |

Each string's bounds and rule list are carried in its signature or short entry, so the
rule correlator holds no bounds table for every filter port and no string table for
every expander. The table compares `make synth` before and after that change, which
came in an earlier release, for every unit it touched, on the RTL of that
release. The SRAM bits and macro area before are computed from the macro counts with
the macros' LEF sizes, as `make synth` does. Each verifier lane keeps its own copy of the signature store, so the bounds and
list of an entry are held once per lane (each lane must accept a candidate every cycle),
and every correlator table is held once per bank. The large correlator has more cells
because its walk has twice the expanders, list banks and queue depth.

| Build | Unit | Cells before, after | SRAM bits before, after | Macro area before, after | Macros before | Macros after |
| --- | --- | --- | --- | --- | --- | --- |
| large | verifier | 266,873, 333,290 | 8,736,768, 11,030,528 | 0.378, 0.475 mm2 | 240 fakeram7_128x64, 80 fakeram7_256x256, 168 fakeram7_256x32, 37 fakeregfile_64x64 | 240 fakeram7_128x64, 120 fakeram7_256x256, 128 fakeram7_256x32, 37 fakeregfile_64x64 |
| large | correlator | 800,586, 1,085,900 | 12,010,752, 2,394,624 | 0.412, 0.083 mm2 | 1,464 fakeregfile_128x64, 12 fakeregfile_32x46 | 288 fakeregfile_128x64, 24 fakeregfile_32x46 |
| large | matcher | 1,542,075, 1,583,298 | 6,291,456, 6,291,456 | 0.270, 0.270 mm2 | 768 fakeram7_256x32 | 768 fakeram7_256x32 |
| small | matcher | 708,792, 714,456 | 1,032,192, 1,032,192 | 0.047, 0.047 mm2 | 768 fakeram7_64x21 | 768 fakeram7_64x21 |
| small | verifier | 167,775, 196,834 | 1,059,584, 1,251,584 | 0.048, 0.056 mm2 | 110 fakeram7_128x64, 60 fakeram7_64x21, 19 fakeregfile_64x64 | 140 fakeram7_128x64, 20 fakeram7_64x21, 19 fakeregfile_64x64 |
| small | correlator | 259,448, 258,238 | 2,089,600, 606,016 | 0.078, 0.027 mm2 | 222 fakeregfile_128x64, 6 fakeregfile_32x46, 64 fakeregfile_64x64 | 40 fakeregfile_128x64, 11 fakeregfile_32x46, 64 fakeregfile_64x64 |
| large | control | 14,257, 14,385 | 0, 0 | 0.000, 0.000 mm2 | none | none |
| small | control | 14,268, 14,313 | 0, 0 | 0.000, 0.000 mm2 | none | none |

The shorter ABC script keeps a loop-carried sum or XOR as the ripple it is written as,
so such logic on a timed path is written as a balanced tree. Each verifier hash bit is
the parity of the input bits ANDed with one seed column, and the correlator hands the
filter's events to its expanders through a capped parallel count of the open ports. The
whole small build's worst path ends in the rule-list walker's count of words left.

## Layout

`make pnr` takes one unit, submodule or block of one build at a time through the stock
OpenROAD flow on ASAP7 (`syn/config.mk`, the SDC of `make synth` with the reset timed),
then times the routed design at the slow (WC) and fast (BC) corners and fails on an
unrouted net, a router DRC violation or a negative slack. `PNR_UNITS` takes a unit
(`parser`), a submodule of `rtl/` (`verifier_store`) or a block of `syn/blocks/`
(`correlator_rules_block`), and each is laid out as its own block with the RAM macros it
contains. The sizes of the build come from `thr_pkg` through the `THR_SMALL` define, so a
submodule needs no parameters of its own. The control units have no RAM macros.

Before placement, `make pnr` runs the flow's synthesis and `syn/macro_inputs.py`, which
traces every RAM macro input pin back through the logic and stops the run when an input
port reaches one. The SDC measures the minimum input delay (33 ps) from the ideal clock
edge, while the macros' clock arrives after the clock tree's insertion delay, so such a
pin fails hold by about 300 ps and clock tree synthesis can run out of hold buffers. You
can check a netlist of `make synth` in the same way:

```
syn/macro_inputs.py build/synth/small/thr_parser/netlist.v
```

The same step lists the block's combinational port paths in `port_paths.txt` of the run
folder and prints two counts (`pnr: ... in-to-out outputs`). The list names each output
that an input port reaches through combinational cells only, with those inputs, and
each output with logic between its last flop or RAM macro and the port. You hand it to
integration with the latency range of the port sinks below. Add `--ports` and a file
name to the command above to list a netlist of `make synth`. The lists of this release
are in the interface specification, section Combinational port paths.

After clock tree synthesis, `make pnr` keeps the port budgets of the SDC but measures
them from the clock tree instead of the ideal edge (`syn/pnr_ports.tcl`, run from
`syn/pnr_cts.tcl`). Each input is timed from the clock pin of the earliest-clocked
register or RAM that it reaches through logic, and each output from the latest-clocked
one that drives it. The maximum delay of a port grows by the latency spread of its own
sinks. The minimum input delay is the clock-to-output of the platform's flop at the
fast corner (33 ps, against 69 ps at the slow one), and both corners use it, so the
setup and hold you read at both corners are conservative. The run prints
the clock latency range of all port sinks at each corner (`pnr: port sinks`), and the
summary lists it. You hand this range to integration as a budget, because the block's
port timing holds only if the chip clocks every flop on its ports within that range at
that corner. The CTS stage repairs setup only, and hold is repaired after global routing
on routed parasitics, because the placement estimate of the clock wires put the RAM
clock pins about 200 ps late and hold repair ran out of buffers. The clock tree places
a buffer every 100 um and gives at most two RAM clock pins a leaf buffer, so most RAMs
get a leaf buffer of their own. The RAM macros' models give no insertion delay, so the
tool balances the RAM and flop trees on their mean latency. One tree for both
(`-no_insertion_delay`) took the worst hold before repair on the small egress from
-14.0 ps to -99.1 ps, and `-balance_levels` changed nothing.

Routed wires come out faster than their global-route estimate, so a RAM input whose hold
the repair after global routing has just cleared can lose it in detailed routing (on
the small egress, -22.0 ps with no margin and -4.4 ps with a 30 ps margin). Units with
RAM macros therefore repair hold to 30 ps on every endpoint and then, in
`syn/pnr_grt.tcl`, to 70 ps on the RAM input pins alone. The hold repair may add buffers
up to 60% of the instances, against the stock flow's 20%, through the flow's hook before
global routing. `syn/pnr_grt.tcl` calls the resizer's internal `rsz::repair_hold_pin`
after the stock repair, which sets the resizer up, and an OpenROAD update can change
that command. On the small egress the worst RAM input lost 55 ps in detailed routing,
44 ps in its data path and 11 ps in clock skew. A margin of 70 ps on every endpoint
would take 2,005 hold buffers on the egress and over 11,000 on the parser, where the
RAM inputs alone took 450 and 496.

These runs passed:

| Build | Unit | Cells | Area | Macros | WC setup | WC hold | BC setup | BC hold | DRC | Port sinks WC | Port sinks BC | Run time |
| --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | --- | ---: |
| small | egress | 22,101 | 9,485 um2 | 28 | +516.6 ps | +71.3 ps | +728.8 ps | +35.4 ps | 0 | 247.1 to 302.1 ps | 140.2 to 178.3 ps | 32 min |
| small | control | 18,022 | 2,558 um2 | 0 | +656.2 ps | +44.2 ps | +792.6 ps | +35.1 ps | 0 | 168.0 to 193.1 ps | 82.8 to 102.4 ps | 52 min |
| large | control | 18,679 | 2,568 um2 | 0 | +741.9 ps | +42.1 ps | +844.1 ps | +36.2 ps | 0 | 164.9 to 182.1 ps | 80.6 to 94.3 ps | 36 min |
| small | parser | 48,976 | 7,279 um2 | 4 | +419.9 ps | +59.3 ps | +676.8 ps | +33.2 ps | 0 | 282.1 to 326.7 ps | 156.1 to 186.8 ps | 53 min |

The run time is the wall time of `make pnr` on a machine shared with other layouts and
builds. Cells and area are those of the routed block, with the cells the flow adds.
Each run took this release's constraints, with the 33 ps minimum input delay. The
egress and control runs were started at commit 6aeeb24 and the parser run at 219ce45.
The egress and parser logic there is this release's, and the control RTL differs from
this release's only in assertions inside `ifndef SYNTHESIS` and in whitespace. The port
path lists of the control and parser runs match those of the interface specification.

These runs did not pass:

| Build | Unit | Cells in `make synth` | Furthest stage | Why it stopped |
| --- | --- | ---: | --- | --- |
| small | verifier_store | 16,459 | Hold repair after global routing | Run on earlier RTL with the 70 ps minimum input delay, without the RAM input repair. The clock tree reaches the 85 RAM clock pins through leaf buffers on long wires around the macros (461.7 um of wire a sink, against 165.5 um for the flops), and 2,417 RAM write pins failed hold by up to 227.5 ps. The repair gained about 17 ps of total slack a buffer, so it would have needed over 13,000 buffers, and the run was ended. |
| small | correlator_rules_block | 46,198 | Clock tree synthesis | Run at commit 2ef8e6b, whose rule group RTL is this release's, with the default halo of 2 um and 40% utilization. Detailed placement after clock tree synthesis found no site for one leaf clock buffer among the 24 macros. |
| small | correlator_rules_block | 46,198 | Detailed routing | Run at commit c4f4739 with 4 um halos and 30% utilization (`syn/config.mk`). Clock tree synthesis, global routing and hold repair passed, the repair adding 295 buffers with no RAM input pin left below 70 ps, and the flow reported +680.8 ps of setup slack after global routing, on 63,356 instances. Detailed routing grew to 21.7 GB, 92% of the machine's memory, and had 8,436 violations at 80% of its first pass after 25 minutes, so it was ended to leave memory for the release's tests. |

The flow's synthesis stops on arrays of flops that Yosys infers as memories above the
flow's limit of 4,096 bits (`SYNTH_MEMORY_MAX_BITS`) unless the unit has a limit of its
own. `syn/config.mk` gives one to the classifier, which compares every entry of its
table banks each cycle (6,656 bits in the small build and 30,720 in the large one), and
to the small matcher, whose tail FIFO and tail slots (8,064 bits) are too shallow for a
RAM macro. With these limits the flow's synthesis of the small classifier finishes
(98,951 cells), and the large classifier and the small matcher pass the memory check,
after which their runs were ended. The flow manager stops at the macro input check, with 782 RAM input pins
reached from its input ports in the small build. The correlator passes that check but
is too large for one run. Detailed routing of units with RAM macros needs 11 to 16 GB
(15.5 GB for the small parser), so at most one such run may be in detailed routing at a
time.

### Blocks of the large units

The matcher, verifier, correlator, large classifier and flow manager are too large to
lay out whole in the three hours a run may take. Where the RTL allows, each is
represented by a block: the largest submodule that repeats and stays near 50,000
standard cells, with its macros.
Where a submodule takes a table command from a register of its parent straight to its
macros, a wrapper in `syn/blocks/` adds that register, so the macro inputs come from
flops inside the block as they do in the full unit. Before you synthesize a wrapper with
`make synth`, write an RTL folder that holds the wrappers beside `rtl/`:

```
syn/pnr.py --rtl-overlay build/pnrprep/rtl
make synth SYNTH_RTL=build/pnrprep/rtl SYNTH_UNITS=correlator_rules_block SYNTH_WHOLE=
make pnr PNR_BUILDS=large PNR_UNITS=correlator_rules_block
```

Both correlator rule groups come from `make synth` on this release's RTL and
constraints. The verifier blocks come from runs with the 70 ps minimum input delay, on
RTL whose logic has not changed since, and the flow lookup from a run on earlier RTL
whose logic has not changed since. The small verifier store has been through the layout
flow on earlier RTL and the small rule group on this release's, and neither passed (see
above). No macro input pin of a listed block is reached from an
input port.

| Build | Block | Cells | Macros | Worst setup slack | Worst hold slack | Status |
| --- | --- | ---: | --- | ---: | ---: | --- |
| large | verifier_store | 30,634 | 60 fakeram7_128x64, 30 fakeram7_256x256, 20 fakeram7_256x32 | +1,222.8 ps | +54.8 ps | ready |
| small | verifier_store | 19,158 | 70 fakeram7_128x64, 10 fakeram7_64x21 | +1,236.8 ps | +47.9 ps | laid out on the RTL before this release, failed hold (see above) |
| large | verifier_lane_block | 84,016 | 60 fakeram7_128x64, 30 fakeram7_256x256, 32 fakeram7_256x32 | +759.0 ps | +54.9 ps | above the cell aim |
| small | verifier_lane_block | 90,989 | 70 fakeram7_128x64, 10 fakeram7_64x21 | +776.8 ps | +47.9 ps | above the cell aim |
| large | correlator_rules_block | 177,190 | 48 fakeregfile_128x64 | +520.1 ps | +18.9 ps | above the cell aim |
| small | correlator_rules_block | 46,198 | 24 fakeregfile_64x64 | +839.9 ps | +18.9 ps | laid out twice on this release's RTL, did not finish (see Layout) |
| large | flow_lookup | 121,823 | none | +485.9 ps | +76.0 ps | too large |
| small | flow_lookup | 30,449 | none | +406.4 ps | +76.1 ps | ready |

**Verifier signature store** (`verifier_store`). The run holds one lane's signature
store: the slot RAMs of every class, each slice with its own registered enable, address
and write data, and the class select of the read data. It leaves out the candidate queue,
the merge and the rest of the lane, which is the hash, the displacement and link tables,
the chain walk, the compare and the result FIFO. The whole lane with the verifier's
command register (`verifier_lane_block`) is prepared as well. Its macro inputs are clean,
but it is above the 50,000-cell aim, and in the small build its displacement and link
tables are flops (about 5,000).

**Correlator rule group** (`correlator_rules_block`). The run holds column 0 of the four
rule groups: the 32 (16) lane queues with their packet tags, the bank pick, and 16 (8)
rule-table and scoreboard banks with their fire FIFOs and packet totals. The other columns are the same module.
The wrapper registers the rule-table read (enable, bank and address), which the
correlator decodes from its latched table command and which reaches the read ports of the
rule tables. The run leaves out the short-event queues, the event filter, the walker with
its rule-list RAMs, and the verdict builder. The walker is a single instance and is not
prepared. In the large build the group is above the cell aim, because its 16 banks hold
the scores and live bits of 1,024 rules in flops and its 32 lane queues are 16 deep.

**Flow lookup** (`flow_lookup`). The flow manager has no repeated submodule. The run
holds the context cache's tags with their pipelined CAM, the clock replacement and the
pin counts, and it has no macros. It leaves out the context and tail arrays, which are
all of the flow manager's macros, and the flow hash, resolve, fill and write-back stages.
The arrays cannot be laid out at the unit's boundary yet. The matcher's tail write and
tail read reach 782 of their 3,440 input pins in the small build through the array
muxes (621 nets), and registering those ports needs a change in `rtl/flow/thr_flow.sv`.
The large lookup, with 512 entries, is too large for one run, so the large flow manager
has no block until the CAM is split into banks of entries in `thr_flow_lookup.sv`.

**Large parser** (`parser`). At 50,605 cells in `make synth` the whole unit fits the
time. Its beat FIFO is written from a staged beat, so no macro input hangs on a port, and
it has not been laid out since that change.

**Matcher**. No submodule holds an offset group. `thr_matcher_hash` hashes every offset
of the beat, `thr_matcher_bloom` holds all 768 table copies in generate loops, and the
Bloom table addresses enter `thr_matcher_bloom` at its input port, because the hash
register sits in `thr_matcher_hash`. An offset group needs a new module in
`rtl/matcher/` with the hashes of its offsets, their register, the table copies of both
banks with their own registered table command, and the bit pick, instantiated per group
in `thr_matcher.sv` in place of `u_hash` and `u_bloom`. The pipeline stall (`advance`)
would still reach every table enable from a port of such a group, because the matcher's
stall is combinational.

**Large classifier**. No class block repeats. `thr_classifier_class` checks all 256
classes of both banks in one loop, and its read copy RAM takes the table command from its
ports. A class group needs `thr_classifier_class.sv` split by class range, each part
with its own registered table command, and `thr_classifier.sv` changed to combine the
class vectors of the groups.

## Gate level

`make gate` passed on the small build of an earlier release, whose parser,
classifier, flow manager, egress and control logic this release keeps. `rules_basic` at seed 1 passed
(123,337 cycles) with the parser, classifier, flow manager, egress and control as
netlists of `make synth` and the matcher, verifier and correlator in RTL, and the five
netlists, started from X in Icarus, left reset with every control output known. The
large build and the other three units have not been run at gate level.

## Known issues

- A scoreboard bank takes one (entry, slot) update a cycle, so a one-byte short table
  keeps line rate only while no bank holds more than 13 (small build 26) pairs that name
  one-byte strings. The rule compiler must place rules to meet it (interface
  specification, section Performance), and a table of more than 832 such pairs cannot.
  The correlator testbench loads one bank to that limit, and at 160 to 208-byte frames
  the large build runs 1.058 to 1.167 beats per cycle with every transfer full (`make
  test-correlator`), a margin of 6% at 192 bytes. Forced into one bank, 19 pairs run
  0.879 and 0.922 beats per cycle at 192 and 256 bytes in `perf_short_bytes_tables` (large
  build).
- When every offset hits and the hit windows lead into prefix groups that span a chain,
  each candidate walks the whole chain (0.60% and 0.61% of line rate with eight-bucket chains of 40 strings in `perf_all_hits_chain`). Tables
  whose hit windows lead into groups of more than five strings miss the every-offset
  target. A class-2 group of 32 strings takes 167.5 (large) and 119.6 (small) cycles per
  beat in the verifier testbench.
- When every offset starts its own prefix group of four or five nested strings, the
  rule correlator walks the rule lists of thousands of distinct strings a packet, and the
  large build runs `review_all_hits_distinct` at 2.11%, 2.81% and 3.98% of line rate on
  256, 128 and 1,500-byte frames, below the target of 4%. The small build meets it. What
  bounds the large build has not been measured.
- The throughput targets assume the rule lists of full tables and fewer than one fired
  rule per cycle. Longer lists on one-byte strings, or traffic that fires more rules,
  can fall below line rate. Neither case is measured.
- The small build meets the 64-byte latency of 48 cycles with one cycle of margin (47
  in `latency_64`). The rule correlator takes 13 of them, from the verifier's end marker
  to the verdict.
- The classifier takes a header every two cycles, the same rate as the flow context
  manager. After a stall that leaves N header records queued in the parser,
  back-to-back 64-byte frames keep their class vectors 2N cycles late.
- The flow manager cannot be laid out whole, because its tail and context arrays take
  782 macro input pins from its ports in the small build (Design review, section Closure findings, L2). The large
  flow lookup, which stands in for the unit, is too large for one run.
- The whole large build has never been synthesized. Every unit of the large build met
  425 MHz on its own in `make synth`, and so did the whole small build, but only the
  correlators, both rule groups and the small verifier were run on this release's RTL,
  and the control units on its constraints. The hold figures of the other units were
  taken with the 70 ps minimum input delay (see Synthesis).
- The rule correlator's event filter drops events whose string ID is not below 3,072
  (768). No simulation can show that drop, because the filter's per-string state for
  such an ID already suppresses the event, so a fault that removes the drop passes the
  correlator testbench.
- The combinational port path lists of the rule correlator and the small verifier in
  the interface specification (section Combinational port paths) come from this
  release's `make synth` netlists, not from the layout flow's synthesis, and the large
  verifier and matcher have no list.
- `make pnr` has passed with this release's constraints on the small egress, both
  control units and the small parser. The small correlator rule group, on this
  release's RTL, stopped twice: at clock tree synthesis with the default macro halo, and
  in detailed routing with wider halos, when it reached 21.7 GB with 8,436 violations at
  80% of its first pass (see Layout). No other unit or block has passed: the small
  verifier store failed hold before the RAM input repair and has not been run with it,
  and the classifier, the large parser and egress, the matcher, the verifier blocks, the
  large rule group and the flow manager have not been laid out. The matcher has no offset-group block and the classifier no class-group block
  yet, and the flow manager's arrays take 782 RAM input pins from its ports in the
  small build (see Layout). This release is therefore not version 1.0.
- `make coverage` and `make soak` have not been run on this release's RTL. On earlier
  RTL, `make coverage` found 99.9% of lines and of branches with all 48 cover points of
  that release hit, and `make soak` passed seeds 11, 23, 37 and 41 in both builds. On
  this release's RTL, CI's check of the unit tests found 100% of the 1,374 lines and
  99.9% of the 2,496 branches (the correlator 98.8%, 243 of 246) with all 57 cover
  points hit. `make gate` last passed on the small build before the last two releases'
  changes to the correlator and to the control unit's assertions, and has not been run
  again.
- The egress progress proof is bounded (depth 18). The other proofs are unbounded.
- No mutant is waived. m017 (an extra loop step whose index truncates to entry 0) and
  m021 survive their tests and are proved equivalent by Yosys scripts in
  `dv/mutants/`, m021 by `equiv_induct` rather than by eqy, whose split of the matcher
  did not finish, and only in the small build. m022 is killed by the large build's
  matcher test, although its script proves it equivalent in the small build. m027 is an
  off-by-one port on the event filter's flattened update, which replaced its original
  line.
- The carry of a counter into its high word is tested only in the control testbench,
  because reaching 2^32 events at the top level takes too long.
- The top-level test `register_header` writes only the entries it checks before its
  swap, so the rest of that bank holds what the table RAM held before: the tables of an
  earlier test in its process or, as its process's first test, random power-up
  contents. Run alone in the small build at seed 1 (`make test-top
  TESTS=register_header`), it fails: counter 8 reads 3 short events where the model,
  which knows only the written entries, expects 2. The same model run with table RAM
  powered up as zeros (`+verilator+rand+reset+0`) passes. It passes in CI's shard list. The test has not been
  mended.
- The top-level test `verdict_fifo_full` does not fill the verdict FIFO. Only the egress
  testbench reaches a full verdict FIFO (`c_verdict_fifo_full`).
- Some RTL blocks are written twice where one shared function or module would serve:
  the leading-ones count of the correlator's short queue and walker
  (`thr_correlator_short.sv` and `thr_correlator_walker.sv`), the RAM wrappers' shape
  pick, the classifier's compare modules, and the staged write with a direct path in the
  egress and the parser. They were not folded, so that the synthesized logic stays that
  of the measured RTL. A few set-up blocks of the model, table-builder and top-level
  tests repeat each other as well.
- The pipeline Murphi model runs at a reduced size. Flow context protocol lists what it
  leaves out.
- Yosys's check pass does not finish on the flattened design in CI time, so `elab`
  checks each module on its own. Combinational loops that cross module boundaries are
  left to Verilator's lint.
- The FLOW_EN bit of CTRL takes effect at one packet, which may be any packet between
  the first beats accepted before the write response and after it (interface
  specification, section Control). Clearing FLOW_EN neither writes back nor drops cached
  contexts, so software must not write the context region between the first setting of
  FLOW_EN and the next reset, as that section requires. A cleared region would be
  overwritten by the cached images, and starting again from empty contexts needs a reset.
