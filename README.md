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
| Control | AXI4-Lite registers, indirect table access, generation swap with the pending rule, sticky errors |

The flow context protocol was model-checked in Murphi before its RTL was written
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
| `elab` | Yosys reads each build and fails on a latch, combinational loop, undriven or multiply driven net |
| `test` | Unit tests of every unit, the model and table-builder self-tests, the tshark cross-check, and the top-level tests in both builds |
| `formal` | SymbiYosys proof that the candidate queue loses and duplicates nothing (unbounded, abc pdr) |
| `mutants` | The 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its unit's test |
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

The unit figures come from each unit's own testbench. No synthesis or timing run has
been made yet.

## Known issues

- A 64-byte frame takes 49 cycles in the large build and 53 in the small one, against
  the 48 allowed. `latency_64` is a known failure.
- The 64-bit counters are not built. Reads of 0x100 to 0x1B4 answer SLVERR, so the
  `registers` and `counters` tests are known failures. The register header for
  software is not written yet.
- The correlator falls below line rate for a short table of 64 one-byte strings on
  256-byte frames (16.2 cycles for an 8-beat frame in the large build), and it is at the
  limit for 128-byte frames with full tables (4.02 cycles for 4 beats).
- The requirement of a beat every cycle for 64 to 9,000-byte frames with full tables
  and 512 active flows, the every-offset-hits throughput and the every-context-missing
  case are measured only in the unit testbenches, not yet at the top level.
- The signature store keeps 512 four-entry buckets per class in every lane, about
  3 Mbit per lane over both banks in the large build, well above the plan's budget.
- The small build's Bloom tables (2,048 bits each) map to flops, not macros, so
  design-review finding 13 is not met yet.
- The top-level harness can inject context read errors, but no top-level test uses it,
  and context memory is not compared with the model's image. Read and write errors
  are covered in the flow manager's own testbench.
- Swaps under traffic, a swap between two segments of one flow, and reset with
  candidates queued are not yet covered at the top level.
- The pipeline Murphi model runs at a reduced size. `doc/flow_protocol.rst` lists what
  it leaves out.
- No synthesis or timing run has been made (`make synth`, `make pnr`), so the 425 MHz
  target is not shown. Line and branch coverage is not measured.
- Elaboration of the large build takes several minutes in Yosys, most of it reading
  the matcher.
