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
| Header classifier | Address, port-range and class tables in two banks, one header per cycle, class vector into a 64-deep FIFO |
| Flow context manager | CRC-32 flow hash, fully associative context cache with a pipelined CAM and clock replacement, read slots with out-of-order returns, write-back buffer, the eight-row sequence table and one commit point per packet, read and write errors |
| Window matcher | Carried tail restored from the cache with forwarding of pending tail writes, short comparator, three Bloom classes with four H3 hashes on tables replicated per offset, tail hit vector, candidate builder |
| Candidate queue and verifier lanes | 64-deep lane-wide queue, lanes with their own displacement tables and signature stores, four-entry buckets in chains of up to eight, merge back to dispatch order |
| Rule correlator | Event filter on every lane's events each cycle, multi-word walker, banked scoreboard with slot windows and the class check, verdict builder and match stream |
| Packet buffer and egress | 1,024 beats, 512 verdicts, frames released in order with the verdict on the last beat |
| Control | AXI4-Lite registers, indirect table access, generation swap with the pending rule, sticky errors, 23 64-bit counters read as snapshots |

Software sees the block through the C register header `sw/thr_regs.h`, which the
top-level testbench uses for every register access. The flow context protocol was
model-checked in Murphi before its RTL was written
(`make model`, `doc/flow_protocol.rst`). The design review and its covering tests are
in `doc/design_review.rst`.

## Build and test

You need Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, g++,
Python 3 and tshark. `.ci/run` installs the Debian and Python packages it needs and
runs:

```
make lint elab test formal mutants
```

| Target | What it does |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint.vlt` |
| `elab` | Yosys reads every module of each build on its own, with the modules below it as black boxes, and fails on a latch, combinational loop, undriven or multiply driven net |
| `test` | Unit tests of every unit, the model and table-builder self-tests, the tshark cross-check, and the top-level tests in both builds |
| `formal` | SymbiYosys proof that the candidate queue loses and duplicates nothing (unbounded, abc pdr) |
| `mutants` | The deliberate one-line faults of `dv/mutants/mutants.tsv` for the units in `dv/mutants/enabled`, each against its unit's test |
| `model` | Murphi models of the flow context protocol, outside CI (Debian package rumur) |
| `format` | Verible formatting of the SystemVerilog sources |

Tests compare the design with the C++ transaction-level model in `dv/model/`, which is
written from the specification. Traffic comes from pcap files that
`dv/tests/gen_cases.py` writes with scapy into `dv/tests/cases/`, and from frames
generated in the C++ testbenches. Tables come from the test-table builder in
`dv/tables/`. `dv/tests/known_failures.txt` lists the top-level tests that fail, with
their reasons. A listed test that passes fails the run.

## Measured results

| Figure | Large | Small | Target | Measured by |
| --- | --- | --- | --- | --- |
| Back-to-back 64-byte frames at the top level, flow tracking off, no rules | 1.000 beats per cycle | 1.000 | 1 | `make test-top` (`throughput_64`) |
| Ingress stall cycles, one 9,000-byte frame then 200 64-byte frames | 0 | 0 | 0 | `make test-top` (`jumbo_then_small`) |
| 64-byte frame, first ingress beat to last egress beat | 49 cycles | 53 cycles | 48 | `make test-top` (`latency_64`) |
| Parser, back-to-back 64-byte frames | 1.000 beats per cycle | 1.000 | 1 | `make test-parser` |
| Flow manager, 512 (128) flows all hitting, headers per cycle | 0.500 | 0.501 | 0.5 | `make test-flow` |
| Flow manager, every context missing at 100-cycle latency, 256-byte frames | 0.125 headers per cycle | 0.063 | 1/8, 1/16 | `make test-flow` |
| Matcher, full tables, random payload | 0.999 beats per cycle | 1.000 | 1 | `make test-matcher` |
| Matcher, 64-byte frames over 512 (128) carrying flows | 1.000 beats per cycle | 1.000 | 1 | `make test-matcher` |
| Bloom candidates per offset, classes 0, 1, 2 | 1.81, 2.16, 1.95 x 10^-4 | 2.00, 1.90, 1.85 x 10^-4 | at most 3.66 x 10^-4 | `make test-matcher` |
| Matcher cycles per beat when every offset hits | 23.6 | 23.7 | at most 27 | `make test-matcher` |
| Verifier cycles per beat when every offset hits, groups of one, two and four | 24.1 | 24.0 | at most 27 | `make test-verifier` |
| Correlator cycles per packet, full tables, 64, 128, 256 and 1,514-byte frames | 2.00, 4.02, 7.32, 15.6 | 1.21, 1.91, 2.60, 4.04 | frame beats: 2, 4, 8, 48 (4, 8, 16, 95) | `make test-correlator` |
| Correlator cycles per packet, 64 one-byte short strings, 256-byte frames | 16.2 | 7.79 | 8 (16) | `make test-correlator` |
| Classifier, header records per cycle | 1 | 1 | 1 | `make test-classifier` |

The unit figures come from each unit's own testbench.

## Synthesis

`make synth` runs Yosys with the ASAP7 cells and RAM macros and OpenSTA at 425 MHz at
the slow corner, unit by unit and for the whole small build, with the constraints in
`syn/thr_top.sdc`. It runs outside CI. Its first run finished only the units below.
The matchers of both builds, the large correlator and the whole small build did not
finish in the time given to the run, and the whole large build was not tried.

| Build | Unit | Cells | Flops | Macros | Worst setup slack |
| --- | --- | ---: | ---: | --- | ---: |
| large | parser | 41,226 | 8,491 | 7 fakeregfile_32x46 | +528 ps |
| large | classifier | 474,792 | 54,166 | 4 fakeregfile_64x64 | +1,097 ps |
| large | verifier | 259,413 | 31,045 | 1,696 fakeram7_256x32, 37 fakeregfile_64x64 | -10,877 ps |
| large | egress | 9,712 | 1,175 | 44 fakeregfile_128x64 | +842 ps |
| large | control | 6,001 | 1,298 | none | +1,199 ps |
| small | parser | 34,603 | 7,287 | 4 fakeregfile_32x46 | +615 ps |
| small | classifier | 111,722 | 17,172 | none | +1,148 ps |
| small | verifier | 203,239 | 41,470 | 200 fakeram7_256x32, 52 fakeregfile_32x46 | -1,330 ps |
| small | correlator | 275,957 | 41,902 | 32 fakeregfile_128x64, 753 fakeregfile_32x46 | -12,427 ps |
| small | egress | 11,949 | 745 | 4 fakeregfile_128x64, 128 fakeregfile_32x46 | +396 ps |
| small | control | 6,013 | 1,297 | none | +1,188 ps |

The flow manager of that run was the earlier pass-through, so it is left out of the
table. The two failing units fail on one register driving the address pins of hundreds
of macros, not on deep logic.

## Known issues

- A 64-byte frame takes 49 cycles in the large build and 53 in the small one, against
  the 48 allowed. `latency_64` is a known failure.
- The correlator falls below line rate for a short table of 64 one-byte strings on
  256-byte frames (16.2 cycles for an 8-beat frame in the large build), and it is at the
  limit for 128-byte frames with full tables (4.02 cycles for 4 beats).
- The requirement of a beat every cycle for 64 to 9,000-byte frames with full tables
  and 512 active flows, the every-offset-hits throughput and the every-context-missing
  case are measured only in the unit testbenches, not yet at the top level.
- The signature store keeps 512 four-entry buckets per class in every lane, about
  3 Mbit per lane over both banks in the large build, well above the plan's budget.
- The small build's Bloom tables (2,048 bits each) are forced onto macros, two
  fakeram7_64x21 each, but no finished synthesis run of the small matcher confirms the
  macro count (design-review finding 13).
- The top-level harness can inject context read errors, but no top-level test uses it,
  and context memory is not compared with the model's image. Read and write errors
  are covered in the flow manager's own testbench.
- A swap under 512-flow traffic with the held ingress cycles measured (design-review
  finding 10) and a swap at every tail start position (second-review case F) are not
  yet covered at the top level.
- The carry of a counter into its high word is tested only in the control testbench,
  because reaching 2^32 events at the top level takes too long.
- The pipeline Murphi model runs at a reduced size. `doc/flow_protocol.rst` lists what
  it leaves out.
- 425 MHz is not met. The verifier's signature-store address fans out from one
  register to every store macro of a lane (-10.9 ns in the large build) and the
  correlator's bounds-copy address does the same (-12.4 ns in the small build). Both
  need registered copies of the address. The matcher, the large correlator, the flow
  manager and the whole builds have no timing figure yet, and `make pnr` is not built.
- The large classifier is 474,792 cells, because every class entry and its address and
  range selections are held in flops. It needs an architecture review.
- The RAM wrappers pick the macro shape with the fewest unused bits, which gives 753
  fakeregfile_32x46 tiles in the small correlator, where fewer larger tiles would take
  less area.
- Line and branch coverage is not measured.
- Yosys's check pass does not finish on the flattened design in CI time, so `elab`
  checks each module on its own. Combinational loops that cross module boundaries are
  left to Verilator's lint.
- Of the 30 mutants, the 25 of every unit but the matcher run in CI. All of them are
  killed except m017, which is waived as equivalent (`dv/mutants/waived.tsv`). The
  matcher's m021 and m022 survive. Both widen a loop to an index outside its array and
  look equivalent, but an eqy proof or a test is still needed. Its m020 ran past the
  wall-clock limit on a loaded machine. So the matcher's mutants are not in CI yet.
