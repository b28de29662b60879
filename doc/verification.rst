Verification
============

Every unit that carries most of the design's state has a C++ Verilator testbench of its
own, and the whole block is run by the top-level testbench in both builds. Every
testbench compares the design with the C++ transaction-level model in ``dv/model/``,
which is written from the Theremin-DPI interface specification, or with an independent
implementation (tshark for parser fields, the table builder for table contents). Tests
run on fixed seeds with assertions on, from random initial state, with random
backpressure on every sink. This page maps every requirement, every corner case that the
requirements name and every design-review finding to the test that shows it and to the
cover point that proves the test reached it.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - Target
     - Bench
     - Checks
   * - ``make test-prim``
     - ``dv/prim/``
     - FIFO, skid buffer and RAM wrappers against behavioural and macro models
   * - ``make test-model``
     - ``dv/model/thr_model_test.cpp``
     - Directed cases of the model itself, worked from the specification
   * - ``make test-tables``
     - ``dv/tables/``
     - Table builder: bucket chains, displacement tables, rule-list words of the worst spread
   * - ``make test-tshark``
     - ``dv/tshark/``
     - Parser fields of the model against tshark on every pcap in ``dv/tests/cases/``
   * - ``make test-parser``
     - ``dv/parser/``
     - Header records, flags and realigned payload of every pcap case and random frames
   * - ``make test-classifier``
     - ``dv/classifier/``
     - Class vectors of random headers against full random tables, bank swaps
   * - ``make test-flow``
     - ``dv/flow/``
     - Flow descriptors, context memory image, read and write errors, named scenarios
       and the hit and miss throughput
   * - ``make test-matcher``
     - ``dv/matcher/``
     - Candidates, short events and carried tails, swaps, false-positive rate
   * - ``make test-verifier``
     - ``dv/verifier/``
     - Confirmed events for groups, nested strings and chains, the queue order check
   * - ``make test-correlator``
     - ``dv/correlator/``
     - Verdicts and match records against the model, full tables, cycles per packet
   * - ``make test-egress``
     - ``dv/egress/``
     - Packet buffer order, limits and verdict join, registers and counters of control
   * - ``make test-top``
     - ``dv/tb/``
     - The whole block in both builds: egress frames, verdicts and match records against
       the model, register map, table access, swaps, resets and throughput
   * - ``make formal``
     - ``dv/formal/``
     - SymbiYosys proofs at the sizes of ``THR_FORMAL``, all unbounded except the egress
       progress proof, with a cover task next to each flow and match-stream proof (see
       Formal proofs)
   * - ``make mutants``
     - ``dv/mutants/``
     - Each planted one-line fault must be caught by its unit's test, or proved
       equivalent by its Yosys equivalence script (m021)

``make test`` runs every test target. Set ``TEST_JOBS`` to run several targets at once
(CI uses four). Each target's output is printed whole when it ends.

Coverage
--------

``make coverage`` builds every unit testbench and the top-level testbench with
Verilator's line, branch and user coverage, runs the tests of ``make test`` on those
builds and then runs ``make coverage-report``. The unit tests run first. The two
instrumented top-level builds follow one after the other, because each needs over a
gigabyte per compiler process, and the top-level tests run last. Pass
``TB_BUILD_JOBS=2`` to limit the compile jobs of each top-level build. The report reads
the data files with ``verilator_coverage``. It merges the two builds and every
testbench, so a line counts as covered when any test of either build reached it.
Instance names are dropped before the merge for the same reason, and a line of a module
counts once, however many instances the module has. Lines under ``ifdef THR_SMALL`` are covered by the small
build and the others by the large one.

``make coverage-report`` fails when:

- a testbench wrote no data, or the small or large build of it is missing,
- the RTL as a whole is below 90% of lines or of branches,
- a cover point is in no build or was never hit,
- an exclusion has no reason.

The report prints the figures of each unit and of the whole RTL, and names units below
90%. It writes annotated sources to ``build/coverage/annotated/<unit>/``, where every
line that was never reached is marked ``%000000``. You can run ``make coverage-report``
again after ``make test COVERAGE=1`` without building or running anything twice.

Exclusions
^^^^^^^^^^

Every exclusion is a ``coverage_off`` line in ``dv/coverage/exclusions.vlt`` with its
reason on the comment line above it. Code is excluded only when no test of the block
can reach it by design, for example a constant function that runs only while the
design is elaborated. Code that a
test could reach but does not is never excluded, and it stays visible in the figures.

Results
^^^^^^^

The figures below come from one ``make coverage`` run of every unit testbench and the
top-level tests of both builds at seed 1, which took 2 hours 4 minutes on a shared
8-core machine. It ran on the RTL before the five event slots per verifier lane, the
packed short-event stream, the flattened verifier hash and the rule that an empty
in-order segment does not commit, so it does not cover those changes. The report
merges both builds.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - prim
     - 551 of 551 (100%)
     - 1,326 of 1,326 (100%)
   * - parser
     - 87 of 87 (100%)
     - 106 of 106 (100%)
   * - classifier
     - 31 of 31 (100%)
     - 34 of 34 (100%)
   * - flow
     - 95 of 95 (100%)
     - 176 of 176 (100%)
   * - matcher
     - 147 of 147 (100%)
     - 244 of 244 (100%)
   * - verifier
     - 144 of 145 (99.3%)
     - 225 of 232 (97.0%)
   * - correlator
     - 230 of 230 (100%)
     - 372 of 372 (100%)
   * - egress
     - 14 of 14 (100%)
     - 32 of 32 (100%)
   * - control
     - 59 of 59 (100%)
     - 76 of 76 (100%)
   * - Total
     - 1,358 of 1,359 (99.9%)
     - 2,591 of 2,598 (99.7%)

The verifier's misses were the counter behind the assertion ``a_offered_soon``, now
excluded, and the constant branch of the merge that the five event slots removed.
``thr_top`` holds only instances and assignments and has no points, so the report names
it and leaves it out. 43 of the 44 cover points were hit. The run failed on
``c_verdict_fifo_full``, which the egress testbench now hits (phases
``verdict_queue_full`` and ``verdict_queue_full_random``, 5,897 hits in the large build
and 5,890 in the small one).

Cover points
------------

The cover points are ``cover property`` statements in bind modules under
``dv/coverage/``, built only into the instrumented builds. A name that is declared in a
bind file but missing from the data fails the report, as does a point with no hit.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bound into
     - Hit when
   * - ``c_ipv4_first_fragment``
     - ``thr_parser_extract``
     - An IPv4 header with MF set and offset zero is checked
   * - ``c_ipv4_later_fragment``
     - ``thr_parser_extract``
     - An IPv4 header with a fragment offset other than zero is checked
   * - ``c_flow_hit_while_filling``
     - ``thr_flow_lookup``
     - A packet hits an entry whose context read is still outstanding, so it follows
       the packet that missed
   * - ``c_flow_miss_waits_writeback``
     - ``thr_flow_lookup``
     - A miss finds its index among the write-backs not yet acknowledged and waits
   * - ``c_flow_read_slots_busy``
     - ``thr_flow_fill``
     - Every read slot holds an outstanding context read
   * - ``c_flow_read_waits_slot``
     - ``thr_flow_fill``
     - A read request waits because every slot is busy
   * - ``c_seq_row1_read_error`` to ``c_seq_row8_overlap``
     - ``thr_flow_resolve``
     - A packet with a context is classified by row 1, 2, ... 8 of the sequence table,
       one point a row
   * - ``c_swap_rebuild``
     - ``thr_matcher_vector``
     - A carried tail hit vector of an older generation is rebuilt from the packet's own
       tables, which happens when a swap falls between two segments of one flow
   * - ``c_candidate_queue_full``
     - ``thr_verifier``
     - The candidate queue is full and holds back a candidate beat
   * - ``c_chain_length_1`` to ``c_chain_length_8``
     - ``thr_verifier_compare``
     - The last bucket of a chain walk of one to eight buckets is compared, one point a
       length
   * - ``c_strings_nested``
     - ``thr_verifier_compare``
     - One candidate confirms two strings of one start, so the shorter is nested in the
       longer
   * - ``c_string_crosses_segment``
     - ``thr_verifier_compare``
     - A confirmed string starts in the carried tail of the previous segment
   * - ``c_string_crosses_segment_and_beat``
     - ``thr_verifier_compare``
     - A confirmed string starts in the previous segment and ends past the first beat of
       the current one, so it straddles the segment boundary and a beat boundary
   * - ``c_strings_overlapping``
     - ``thr_correlator``
     - Two confirmed strings of one cycle end one to three bytes apart. Confirmed strings
       are at least four bytes long, so the two share bytes
   * - ``c_verdict_overflow`` to ``c_verdict_gen_bit``
     - ``thr_correlator``
     - A verdict leaves the correlator with ``OVERFLOW``, ``NOT_INSPECTED``,
       ``UNSUPPORTED``, ``FRAGMENT``, ``LENGTH_ERROR``, ``TRUNCATED``, ``MAC_ERROR``,
       ``NEW_FLOW``, ``GAP``, ``RETRANSMISSION``, ``CONTEXT_ERROR`` or ``GEN`` set, one
       point a flag
   * - ``c_packet_buffer_full``
     - ``thr_egress``
     - A beat waits at the packet buffer because it holds 1,024 beats
   * - ``c_verdict_fifo_full``
     - ``thr_egress``
     - A verdict waits because the verdict FIFO holds 512 verdicts
   * - ``c_counter_snapshot``
     - ``thr_control_counters``
     - The high half of a counter is copied for a snapshot after a low read
   * - ``c_counter_snapshot_carry``
     - ``thr_control_counters``
     - A low read takes place while the counter's carry into its high half is pending

Full verdict FIFO and counter carry
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The top-level test ``verdict_fifo_full`` is written for ``c_verdict_fifo_full``. It
holds egress while 876 one-beat frames wait at ingress, so that the packet limit of the
packet buffer is reached long before its beat limit. Ingress must take at least 512 and
at most 576 frames before it is held (512 waiting in the packet buffer and 64 between
the first beat and the verdict). Egress is then ready in 3% of cycles until 200 frames
have left, so that every verdict slot that frees fills again at once, and the rest
drains at full rate. Frames, verdicts, order and counters are compared with the model
as in every top-level test. At seed 1 the large build takes 514 frames before it holds
ingress. The test takes 11,274 cycles when it follows a test that loaded the same
tables, and 236,072 cycles when it runs alone and loads every table first.

No top-level test reaches ``c_counter_snapshot_carry``. The counters are read-only and
clear only at reset, so the only way to a carry is to count up to it. The counter that
grows fastest is the byte counter, which needs 2^32 bytes to leave egress. That takes
134,217,728 cycles at a full beat every cycle in the large build and twice as many in
the small one. The large top-level testbench runs at about 3,500 cycles per second of
processor time, so the carry would take over ten hours. The point is left to the
control testbench, which drives the counter events itself. It counts counter 3 through
six carries into the high half and issues back-to-back low and high reads from 30
cycles before each carry to 30 after, each carry starting one cycle later than the one
before, so that some low read is answered in every cycle within 16 of a carry. The test
fails if one of those cycles has none. An instrumented run of ``make test-egress`` hits
``c_counter_snapshot_carry`` once in each build.

Context image check
^^^^^^^^^^^^^^^^^^^

After every top-level test the testbench pushes every context out of the cache with
fresh flows, twice as many as the cache holds and 64 more, and compares the context
memory with the model field by field, as the Context layout section of the interface
specification lays them out. Tail bytes beyond the valid length must be zero. The tail
hit vector is judged by the generation stamped in bytes 44 to 47. The model computes the
vector from the expected tail under the Bloom tables and H3 seeds of that generation, so
bits that do not follow their own stamp fail even where the stamp is wrong as well. The
model keeps a generation's tables from its swap until the first swap at which no context
carries its number, and a stamp whose tables it no longer holds fails.

``random_long`` and ``random_soak`` also compare each write-back of an index that has no
packet queued or inside the block. ``random_soak`` sends 50,000 frames, and you can run
it shorter by passing ``+soak_frames=N`` to ``Vthr_top`` directly.

``swap_tail_positions`` flushes and compares after each of its four passes, so that the
next pass reads its contexts back from memory. Before each flush every flow sends a
segment that leaves the first window of its string in the tail (starts -6, -14 and -40),
so the vectors hold set bits under the generations that load the strings. The last pass puts a pure ACK between each swap and P1. The test
ends on a swap from a generation without the strings to one with them, followed by a
pure ACK on every flow, which must leave each image as it was. A pure ACK that stamped
the new generation would fail on the vector bits as well as on the stamp.

Every offset hits
^^^^^^^^^^^^^^^^^

The three ``perf_all_hits`` tests send back-to-back segments of one repeated byte on four
warm flows, so every offset of every Bloom class hits, and check the rate against 4% of
line rate (at most 27 cycles per beat). They differ in what the hit windows lead into.

.. list-table::
   :header-rows: 1

   * - Test
     - Hit windows lead into
     - Frames
   * - ``perf_all_hits``
     - Prefix groups of four nested strings
     - 1,514 bytes
   * - ``perf_all_hits_chain``
     - Eight-bucket chains of 40 strings
     - 512 bytes
   * - ``perf_all_hits_nested``
     - Groups of five in one bucket without a link, nested in classes 1 and 2 (8, 10,
       12, 14 and 15 bytes, 16, 28, 40, 52 and 64 bytes)
     - 1,514 bytes

Class 0 has only four lengths (4 to 7 bytes), so the fifth member of its group in
``perf_all_hits_nested`` leaves the repeated byte after the window. The test fails when
the table builder has placed a group anywhere but in one bucket without a link, and when
the model does not see 14 Bloom-class events in every packet. Every test has one rule
for each string and 16 rules of two to four strings of the repeated byte, and every
verdict and match record is compared with the model.

Requirements
------------

Each requirement is shown by the tests in the middle column. The cover points prove
that the tests reached the case, and the coverage figures show how much of the logic
behind it they exercised.

.. list-table::
   :header-rows: 1
   :widths: 36 40 24

   * - Requirement
     - Tests
     - Cover points
   * - Every packet leaves byte-identical, in order, with exactly one verdict
     - Every top-level test compares each egress frame and verdict with the model.
       ``make test-egress`` checks order, limits and the verdict join at random
       backpressure. Top-level ``verdict_fifo_full`` holds egress until 512 verdicts
       wait
     - ``c_packet_buffer_full``, ``c_verdict_fifo_full``
   * - Every occurrence of a loaded string in in-order TCP payload is reported,
       including occurrences across segments
     - Top-level ``rules_basic`` (cases ``flow_segments``, ``flow_straddle``,
       ``flow_nested``), ``random_traffic``, ``make test-matcher`` (carried tails),
       ``make test-verifier``
     - ``c_string_crosses_segment``, ``c_string_crosses_segment_and_beat``,
       ``c_seq_row4_in_order``
   * - No rule is reported that the model does not report
     - Every top-level test compares the match stream and the verdict rule fields with
       the model. ``make test-correlator`` does the same at the unit
     - ``c_verdict_overflow``
   * - Verdict fields: rule count, first three rule IDs, overflow, parse and flow flags
     - ``make test-correlator``, top-level ``random_flags``, ``parser_cases``,
       ``rules_basic``
     - ``c_verdict_*``
   * - Parser: two VLAN tags, IPv4 with options, IPv6, TCP and UDP, a packet every two
       beats, anything else passed through flagged
     - ``make test-parser``, ``make test-tshark``, top-level ``parser_cases``,
       ``random_flags``, ``throughput_64``
     - ``c_ipv4_first_fragment``, ``c_ipv4_later_fragment``,
       ``c_verdict_unsupported``, ``c_verdict_length_error``, ``c_verdict_truncated``
   * - Header classifier: protocol, masked addresses, port ranges and a TCP flag mask in
       256 (64) entries, a fixed pipeline
     - ``make test-classifier``, top-level ``rules_basic`` (class check)
     - Line and branch coverage of ``rtl/classifier``
   * - Flow manager: CRC-32 index, cache, 64 (32) outstanding reads, forwarding to
       packets in flight, gaps and retransmissions
     - ``make test-flow``, top-level ``rules_basic`` (``flow_segments``,
       ``flow_sequence``)
     - ``c_flow_*``, ``c_seq_*``
   * - Matcher: 32 (16) offsets a beat, window restored from the tail, short
       comparator, three Bloom classes with loadable H3 seeds
     - ``make test-matcher``, ``make test-model``
     - ``c_swap_rebuild``
   * - Candidate queue and verifier lanes: whole-string compare, a full queue holds
       ingress, no candidate is dropped
     - ``make test-verifier``, ``make formal``
     - ``c_candidate_queue_full``, ``c_chain_length_*``
   * - Correlator: rule lists, up to four strings a rule, offset and depth limits, the
       class check
     - ``make test-correlator``, top-level ``rules_basic``
     - ``c_strings_overlapping``, ``c_verdict_overflow``
   * - Tables load into the shadow bank while traffic runs, a swap takes effect at a
       packet boundary and each packet is inspected under one generation
     - Top-level ``table_access``, ``generation``, ``swap_traffic``, ``swap_straddle``
     - ``c_swap_rebuild``, ``c_verdict_gen_bit``
   * - Registers, counters read as snapshots, sticky errors
     - Top-level ``registers``, ``register_header``, ``counters``, control tests of
       ``make test-egress``
     - ``c_counter_snapshot``, ``c_counter_snapshot_carry``
   * - Reset alone, in mid-traffic, and an access in the first cycle after it
     - Top-level ``reset_mid_traffic``, control test ``reset_in_access`` and the flow
       scenario ``after reset``
     - Line and branch coverage of the reset branches
   * - A beat every cycle for 64 to 9,000-byte frames
     - Top-level ``throughput_64``, ``jumbo_then_small``, unit throughput figures of
       ``make test-parser``, ``test-flow``, ``test-matcher`` and ``test-correlator``
     - None, the tests measure the rate
   * - A beat every cycle at 256 bytes and up when every context misses
     - ``make test-flow`` (``throughput miss``)
     - ``c_flow_read_slots_busy``
   * - Bloom candidates per offset at most 1.5 x (1/8)^4
     - ``make test-matcher``
     - None, the test measures the rate
   * - Above 4% of line rate when every offset hits, with no missed or false alert
     - ``make test-matcher``, ``make test-verifier``, top-level ``perf_all_hits``,
       ``perf_all_hits_chain`` and ``perf_all_hits_nested``
     - ``c_candidate_queue_full``, ``c_strings_nested``
   * - A 64-byte packet leaves within 48 cycles
     - Top-level ``latency_64``
     - None
   * - The candidate queue loses and duplicates nothing
     - ``make formal``, and the same properties as SVA in the queue order check of
       ``make test-verifier``
     - ``c_candidate_queue_full``

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Case
     - Tests
     - Cover points
   * - A string straddling both a beat and a segment boundary
     - Top-level ``rules_basic`` case ``flow_straddle`` (64-byte strings at 32
       alignments), ``make test-matcher`` (carried tails)
     - ``c_string_crosses_segment_and_beat``
   * - Nested and overlapping strings
     - ``make test-verifier`` (nested groups of 4, 5, 8, 9, 16 and 17 'A's), top-level
       ``rules_basic`` case ``flow_nested``, top-level ``perf_all_hits_nested`` (five
       nested strings of one start in one bucket at every offset)
     - ``c_strings_nested``, ``c_strings_overlapping``
   * - Back-to-back segments of one flow while its context read is outstanding
     - Flow scenarios ``review 2 fill`` and ``F, G, F``, top-level ``rules_basic``
       case ``flow_segments``
     - ``c_flow_hit_while_filling``
   * - A swap between two segments of one flow
     - Top-level ``swap_straddle``, ``swap_tail_positions``, matcher test ``swaps``
     - ``c_swap_rebuild``
   * - A pure ACK (in order, length 0, no FIN) after a swap, which keeps the old
       generation's stamp and vector bits
     - Top-level ``swap_tail_positions`` (pass 3 and its last step), ``random_long``,
       ``make test-model`` (tail hit vector bits)
     - ``c_seq_row4_in_order``, ``c_swap_rebuild``
   * - Non-first IPv4 fragments
     - ``make test-parser`` and top-level ``parser_cases`` (case ``parse_ipv4``, first,
       middle and last fragments)
     - ``c_ipv4_later_fragment``, ``c_verdict_fragment``
   * - A retransmitted segment
     - Flow scenario ``review 6 retransmission``, top-level ``rules_basic`` case
       ``flow_sequence``
     - ``c_seq_row7_retransmission``, ``c_seq_row8_overlap``,
       ``c_verdict_retransmission``
   * - Every row of the sequence table
     - Flow scenario ``sequence rows``, ``make test-model``
     - ``c_seq_row1_read_error`` to ``c_seq_row8_overlap``
   * - Every read slot busy, and a write-back outstanding on a missed index
     - Flow scenarios ``throughput miss`` and ``re-miss``
     - ``c_flow_read_slots_busy``, ``c_flow_miss_waits_writeback``
   * - Bucket chains of one to eight buckets
     - ``make test-verifier`` (groups of one to five and longer), ``make test-tables``
     - ``c_chain_length_1`` to ``c_chain_length_8``
   * - Full candidate queue, full packet buffer, full verdict FIFO
     - ``make test-verifier``, ``make test-egress``, top-level ``verdict_fifo_full``
     - ``c_candidate_queue_full``, ``c_packet_buffer_full``, ``c_verdict_fifo_full``
   * - Counter snapshots
     - Control test ``counters`` of ``make test-egress``, top-level ``counters``
     - ``c_counter_snapshot``, ``c_counter_snapshot_carry``

Design-review findings
----------------------

The numbers and letters are those of the two tables of the design review.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Finding
     - Tests
     - Cover points
   * - 1
     - Top-level ``rules_basic`` case ``flow_segments``, matcher tests ``tails`` and
       ``tails, many entries``, ``make model``
     - ``c_flow_hit_while_filling``, ``c_string_crosses_segment``
   * - 2
     - Flow scenarios ``review 2 hit`` and ``review 2 fill``, top-level ``rules_basic``
     - ``c_flow_hit_while_filling``, ``c_seq_row4_in_order``
   * - 3
     - Top-level ``rules_basic`` case ``flow_segments``
     - ``c_string_crosses_segment``, ``c_seq_row6_empty_old``
   * - 4
     - Top-level ``rules_basic`` case ``flow_straddle`` in both builds
     - ``c_string_crosses_segment_and_beat``
   * - 5
     - ``make test-verifier`` (every offset hits)
     - ``c_strings_nested``, ``c_candidate_queue_full``
   * - 6
     - Top-level ``rules_basic`` case ``flow_sequence``, flow scenarios ``review 6
       retransmission`` and ``review 6 MAC error``
     - ``c_seq_row7_retransmission``, ``c_seq_row8_overlap``, ``c_verdict_mac_error``
   * - 7
     - Top-level ``swap_straddle``, matcher test ``swaps``
     - ``c_swap_rebuild``
   * - 8
     - Top-level ``rules_basic`` case ``flow_segments``, flow scenario ``review 8``
     - ``c_seq_row4_in_order``, ``c_seq_row6_empty_old``
   * - 9
     - None, 2^32 swaps cannot be reached
     - None
   * - 10
     - Not covered at the top level yet
     - ``c_swap_rebuild``
   * - 11
     - ``make test-correlator``
     - Line and branch coverage of ``thr_correlator_short``
   * - 12
     - ``make test-tables``, correlator full-table load
     - None, a table capacity
   * - 13
     - Synthesis, not a simulation case
     - None
   * - A
     - Top-level ``jumbo_then_small``
     - None, the test counts stall cycles
   * - B
     - ``make test-correlator`` (full tables, 256-byte frames)
     - None, the test measures cycles per packet
   * - C
     - ``make test-verifier`` (nested groups), ``make test-correlator``
     - ``c_strings_nested``
   * - D
     - Flow scenario ``keep-alive``, top-level ``rules_basic`` case ``flow_segments``,
       ``make test-model``
     - ``c_seq_row6_empty_old``
   * - E
     - ``make test-tables``, ``make test-verifier``, top-level ``rules_basic`` case
       ``flow_nested``
     - ``c_chain_length_1`` to ``c_chain_length_8``
   * - F
     - Matcher test ``swaps``
     - ``c_swap_rebuild``
   * - G
     - Flow scenario ``full cache, a miss evicting the entry that the packet right
       behind it hit``, ``make model``
     - ``c_flow_miss_waits_writeback``

Formal proofs
-------------

``make formal`` runs ten SymbiYosys tasks in turn. It prints each result with its kind
and time, and the step at which each cover statement is first reached. The whole run
takes about 80 seconds. The proofs use the reduced sizes set by the define
``THR_FORMAL`` in ``thr_pkg``: four cache entries, 3-bit context indices, two read
slots, two packets in flight, a 4-beat packet buffer and two egress packets.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Task
     - Kind
     - What it shows
   * - ``verifier_queue-flops``, ``verifier_queue-ram``
     - unbounded (abc pdr)
     - The candidate queue loses, duplicates and reorders nothing, on four 4-bit
       entries held in flops and in RAM
   * - ``egress-order``
     - unbounded (abc pdr)
     - Egress releases frames in ingress order with exactly one verdict each, and the
       credit and buffer counts stay within their limits
   * - ``egress-progress``
     - bounded, depth 18 (abc bmc3)
     - A held beat whose verdict is in leaves within three cycles while the egress
       ready is low for at most two cycles in a row
   * - ``flow_lookup-prove``
     - unbounded (k-induction of length 2)
     - At most one cache entry per context index, no entry reassigned while it is
       pinned, waiting or filling, a hit only on an entry of the same index, and no
       memory read ahead of an unacknowledged write-back of the same index
   * - ``flow_fill-prove``
     - unbounded (k-induction of length 2)
     - The beats of a read slot are written in order, with the last one marked, and
       only into the entry that issued the read. No read is issued on an open slot.
   * - ``correlator_match-prove``
     - unbounded (k-induction of length 2)
     - Every record carries its own packet's number. For any two rules of different
       packets, the record of the earlier packet leaves first. The packet-number step
       between consecutive records is checked while fewer than 32,768 packets have
       closed.
   * - ``flow_lookup-cover``
     - cover, depth 16
     - A hit (step 4), an eviction (step 11) and a read woken by its write-back
       (step 15)
   * - ``flow_fill-cover``
     - cover, depth 12
     - A read whose last beat is written while the other slot is open (step 8)
   * - ``correlator_match-cover``
     - cover, depth 10
     - A record of the second packet (step 6) and both watched records in order
       (step 7)

The k-induction tasks use bitwuzla. They hold only with the invariants in
``thr_flow_lookup_inv.sv``, ``thr_flow_fill_inv.sv`` and ``thr_correlator_match_inv.sv``,
which relate each unit's internal registers to the state that its check keeps. Every
invariant is proved as well. An RTL change that breaks an invariant fails the proof
even if the property itself still holds, and the invariant must then be corrected. A
renamed register fails the elaboration of the proof.

The match-stream order is judged on two rules that the solver chooses freely, the
second offered after the packet of the first has closed, so the proof holds for every
such pair. The packet numbers alone cannot show the order, because 16-bit numbers
alias once two records are 32,768 packets apart. The pair check exists only in the
proof. The Verilator tests check the same order with the RTL assertion
``a_match_packet_order``.

Continuous integration
----------------------

``.ci/run`` installs the Debian and Python packages it uses and then runs five checks
side by side: ``lint``, ``elab``, ``formal``, ``mutants`` and ``test``, the last with
four targets at a time. Coverage is not part of CI, because the instrumented builds of
every testbench, beside the mutants, took longer than CI allows. You run it with
``make coverage``. Each check writes its own log under ``build/ci/``.
The script prints the logs in a fixed order, then the time of every check, and ends
with the count of checks passed and failed.

``make test-top`` splits each build's test list into two shards of about equal
processor time and runs all four at once, each in its own process (``TOP_SHARDS`` sets
the count). A test draws its traffic from the random stream that the tests before it
in its shard leave behind, so a failure is reproduced by running its whole shard list,
which ``dv/tb/run_top.sh`` prints.

Two measures keep the mutants short. Each mutant's test runs on the build made just
before it, because ``dv/mutants/run.sh`` passes ``-o <target>-build`` to make, and the
Verilator builds share compiled testbench and runtime objects through ccache. The cache
lives in ``build/ccache``.

Known gaps
----------

- The top-level test ``verdict_fifo_full`` does not fill the verdict FIFO. Ingress takes
  514 frames in both builds at seed 1, too few for 512 verdicts to wait, so the point is
  hit only by the egress testbench.
- ``c_flow_read_waits_slot`` is hit only in the small build, and the wrap of the flow
  manager's victim search past the clock hand only in the small build.
- No top-level test can reach ``c_counter_snapshot_carry`` in reasonable time, as
  described under Cover points. Only the control testbench hits it.
- The coverage figures were taken on the RTL before this release's last changes to the
  verifier, the matcher's short-event stream and the flow manager's commit rule.
- The exclusions name line ranges, so an edit of ``thr_ram_1p.sv`` or
  ``thr_ram_1r1w.sv`` above ``pick_plan`` needs the ranges moved with it.
