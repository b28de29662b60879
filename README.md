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

| Unit | State |
| --- | --- |
| Parser | Ethernet with up to two VLAN tags, IPv4 with options, IPv6, TCP and UDP, every flag of the specification, a new frame every two beats, payload realigned to lane 0 |
| Header classifier | Address, port-range and class tables in two banks, one header per cycle |
| Packet buffer and egress | 1,024 beats, 512 verdicts, frames released in order with the verdict on the last beat |
| Control | AXI4-Lite registers, indirect table access, generation swap with the pending rule, sticky errors |
| Flow context manager | Pass-through only: every packet is handled as with `CTRL.FLOW_EN` clear. The protocol of the real unit is model-checked (`make model`, `doc/flow_protocol.rst`) |
| Window matcher | Packet framing only, no search |
| Candidate queue and verifier lanes | End markers only |
| Rule correlator | Verdict flags only, no rules and no match records |

The four units in the last rows are placeholders with the final ports, so that the
packet path runs end to end. The tables they own are acknowledged on the table bus but
not stored.

## Build and test

You need Verilator 5.052, slang, Yosys 0.69 with `read_slang`, g++, Python 3 and
tshark. `.ci/run` installs the Debian and Python packages it needs and runs:

```
make lint elab test mutants
```

| Target | What it does |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint.vlt` |
| `elab` | Yosys reads each build and fails on a latch, combinational loop, undriven or multiply driven net |
| `test` | Primitive, parser, classifier and egress unit tests, the model and table-builder self-tests, the tshark cross-check, and the top-level tests in both builds |
| `mutants` | The deliberate one-line faults of `dv/mutants/mutants.tsv` for the landed units, each against its test |
| `model` | Murphi models of the flow context protocol, outside CI (Debian package rumur) |
| `format` | Verible formatting of the SystemVerilog sources |

Tests compare the design with the C++ transaction-level model in `dv/model/`, which is
written from the specification. Traffic comes from pcap files that
`dv/tests/gen_cases.py` writes with scapy into `dv/tests/cases/`, and from frames
generated in the C++ testbench. `dv/tests/known_failures.txt` lists the top-level tests
that fail until the remaining units land. A listed test that passes fails the run.

## Measured results

| Figure | Large | Small | Target | Measured by |
| --- | --- | --- | --- | --- |
| Parser, back-to-back 64-byte frames | 1.000 beats per cycle | 1.000 | 1 | `make test-parser` |
| Top level, back-to-back 64-byte frames | 1.000 beats per cycle | 1.000 | 1 | `make test-top` (`throughput_64`) |
| Ingress stall cycles, one 9,000-byte frame then 200 64-byte frames | 0 | 0 | 0 | `make test-top` (`jumbo_then_small`) |
| Classifier, header records per cycle, latency to the class FIFO output | 1, 6 cycles | 1, 6 cycles | 1 | `make test-classifier` |
| Egress, beats per cycle when unblocked | 1.000 | 1.000 | 1 | `make test-egress` |

These figures come from the present units with the placeholders above. No synthesis or
timing run has been made yet.

## Known issues

- The flow context manager, window matcher, verifier lanes and rule correlator are
  placeholders, so no string is searched, no rule fires and no flow context is kept.
  The top-level tests `random_traffic`, `rules_basic`, `parser_cases` (with flow
  tracking on), `latency_64`, `table_access` and, in the small build,
  `reset_mid_traffic` fail for that reason and are listed as known failures.
- The 64-bit counters are not built. Reads of 0x100 to 0x1B4 answer SLVERR, so the
  `registers` and `counters` tests are known failures.
- Design-review cases B, C, E and F (`doc/design_review.rst`) are settled in the
  specification but wait for the units above.
- The top-level harness can inject context read errors but no test uses it yet, and
  context memory is not compared with the model's image.
- The pipeline Murphi model runs at a reduced size. `doc/flow_protocol.rst` lists what
  it leaves out.
- 12 of the 30 mutants are drawn (parser, classifier, egress and control). The others
  are drawn when their units land.
- No synthesis or timing run has been made (`make synth`, `make pnr`), so the 425 MHz
  target is not shown. Coverage and formal targets are not in CI yet.
