Verification
============

Every unit that carries most of the design's state has a C++ Verilator testbench of its
own, and the whole block is run by the top-level testbench in both builds. Every
testbench compares the design with the C++ transaction-level model in ``dv/model/``,
which is written from the Theremin-DPI interface specification, or with an independent
implementation (tshark for parser fields, the table builder for table contents). Tests
run on fixed seeds with assertions on, from random initial state, with random
backpressure on every sink.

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
     - Directed cases of the model itself, worked from the specification, among them
       rule lists that wrap or are empty, bounds of 16,383, IDs outside the Bloom
       classes, the class-range rule, duplicate string IDs, and the rule IDs that fired
       entries report (IDs in the opposite order to their entries, one ID in two
       entries, the ID field read back in both builds)
   * - ``make test-tables``
     - ``dv/tables/``
     - Table builder: bucket chains, displacement tables, the bounds and rule lists in
       signature and short entries, the rule table decoded back through the entries'
       rule IDs, forced entries, rule placement against an independent greedy and its
       bank bound on random and crowded one-byte tables, and rule-list words against
       the shortest lists and the worst spread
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
     - Candidates, short events with their rule lists, carried tails, swaps,
       false-positive rate, the rate with a one-byte short table
   * - ``make test-verifier``
     - ``dv/verifier/``
     - Confirmed events with their rule lists and bounds for groups, nested strings and
       chains, entries outside their class's ranges, the queue order check
   * - ``make test-correlator``
     - ``dv/correlator/``
     - Verdicts and match records against the model, bounds and rule lists carried by
       the events, full tables, cycles per packet, rule-list words and scoreboard
       updates per cycle
   * - ``make test-egress``
     - ``dv/egress/``
     - Packet buffer order, limits and verdict join, registers, counters and ``CTRL``
       timing of control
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
       equivalent by its Yosys equivalence script (m017, m021, m022)

``make test`` runs every test target. Set ``TEST_JOBS`` to run several targets at once
(CI uses four), and ``UNIT_COVERAGE=1`` to build every unit test instrumented while the
top level stays plain. Each target's output is printed whole when it ends.

The correlator testbench checks each match record against the order in which the end
markers of the packets were sent, so a record of a packet fails when a record of a later
packet has already left.

The parser testbench fails unless it reads every pcap in ``dv/tests/cases/`` whole, and
an empty record counts as a case not read, because it cannot be sent as a frame. Frames
are numbered by their record in the file, so a MAC-error mark listed in the cases'
``README.rst`` stays on its frame, and a mark that names no frame of its file fails. A
missing ``README.rst`` or MAC errors section fails the parser testbench and stops the
top-level tests that send the cases (``parser_cases`` and ``rules_basic``).

Coverage
--------

Coverage is Verilator's line, branch and user coverage, and it is taken in two parts.
The unit tests' part is judged in CI. The top-level part needs instrumented builds of
the whole block in both sizes and runs only in ``make coverage``, outside CI.

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
     - Report
   * - ``make coverage-units``
     - Every unit test, built instrumented
     - ``make coverage-units-report``, without the top-level data
   * - ``make coverage``
     - Every unit test, then the top-level tests of both builds, all instrumented
     - ``make coverage-report``, which merges the top-level data with the units'

CI takes the unit part through ``make test UNIT_COVERAGE=1`` and then runs
``make coverage-units-report`` on its data. ``make coverage`` runs the unit tests
first. Its two instrumented top-level builds follow one after the other, because each
needs over a gigabyte per compiler process, and the top-level tests run last. By
default the large top-level build takes three quarters of the cores and the small one a
quarter, which is 6 and 2 build jobs on an 8-core machine. ``TB_BUILD_JOBS`` sets one
count for both (``dv/tb/Makefile.inc``).

The reports read the data files with ``verilator_coverage``. They merge both builds and
every testbench, so a line counts as covered when any test of either build reached it.
Instance names are dropped before the merge for the same reason, and a line of a module
counts once, however many instances the module has. Lines under ``ifdef THR_SMALL`` are
covered by the small build and the others by the large one.

Both reports apply the same limits and fail when:

- a testbench wrote no data, or the small or large build of it is missing,
- the RTL as a whole is below 90% of lines or of branches,
- a cover point is in no build or was never hit,
- an exclusion has no reason.

The report prints the figures of each unit and of the whole RTL, and names units below
90%. It writes annotated sources to ``build/coverage/annotated/<unit>/`` (the unit part
to ``build/coverage/units/annotated/<unit>/``), where every line that was never reached
is marked ``%000000``. You can run either report again after an instrumented test run
without building or running anything twice.

Exclusions
^^^^^^^^^^

Every exclusion is a ``coverage_off`` line in ``dv/coverage/exclusions.vlt`` with its
reason on the comment line above it. Code is excluded only when no test of the block
can reach it by design, for example a constant function that runs only while the
design is elaborated. Code that a test could reach but does not is never excluded, and
it stays visible in the figures.

Results
^^^^^^^

``make coverage`` has not been run on this release's RTL, in which the events carry
their strings' bounds and rule lists (Design review, section Correlator sizing review).
The figures below are of the last run that reached its end, on the RTL before that
change. It ran every unit testbench and the top-level tests of both builds at seed 1, in
about 2 hours 40 minutes on a shared 8-core machine. Every top-level test passed or
failed as listed in the known failures. The tshark field check failed in that run
because tshark was not installed on the machine, and it writes no coverage data. The
top-level testbench then had no stream and drain checks yet. The merged figures were
these.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - prim
     - 551 of 551 (100%)
     - 1,326 of 1,326 (100%)
   * - parser
     - 90 of 90 (100%)
     - 115 of 116 (99.1%)
   * - classifier
     - 31 of 31 (100%)
     - 34 of 34 (100%)
   * - flow
     - 98 of 98 (100%)
     - 186 of 186 (100%)
   * - matcher
     - 175 of 176 (99.4%)
     - 260 of 262 (99.2%)
   * - verifier
     - 131 of 131 (100%)
     - 270 of 270 (100%)
   * - correlator
     - 244 of 244 (100%)
     - 368 of 368 (100%)
   * - egress
     - 22 of 22 (100%)
     - 40 of 40 (100%)
   * - control
     - 60 of 61 (98.4%)
     - 78 of 78 (100%)
   * - Total
     - 1,402 of 1,404 (99.9%)
     - 2,677 of 2,680 (99.9%)

All 48 cover points were hit. The three misses were code that no simulation can
execute. Two exclusions had kept the line numbers of earlier RTL, the default arm of
the control state machine and the guard of the parser's header window bytes, and the
matcher's ``ranked_bit`` is a constant function. The exclusions now name the right
lines and the function. With them, CI's coverage check of the unit tests on that RTL
found every one of its 1,382 lines and 2,624 branches hit, and all 48 cover points. The
top-level part has not been run since that change.
``thr_top`` holds only instances and assignments and has no points, so the report names
it and leaves it out.

The bind files declare 57 cover points, eight of them added with the carried bounds and
rule lists (two in ``thr_verifier_compare``, three in ``thr_matcher`` and three in
``thr_correlator``) and one with the stored rule IDs (``c_verdict_rule_repeated``). A
run of ``.ci/run`` on a clean clone of this release, whose coverage check judges the unit
tests only, found 100% of the 1,374 lines and 99.9% of the 2,496 branches of the RTL (the
correlator 98.8%, 243 of 246), and it hit all 57 cover points. An earlier run had missed one more point, a confirmed
event with a string ID at or above ``BLOOM_STRINGS``, which could never be hit. The
correlator testbench sends such events only with assertions off, because the filter's
input assertion ``a_bloom_ids`` forbids them, and Verilator turns cover properties off
with the assertions. The point was removed, and the testbench counts those events
itself and requires at least 60.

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
   * - ``c_in_order_empty``
     - ``thr_flow_resolve``
     - An in-order packet with a context has no payload and no FIN, so it does not
       commit
   * - ``c_swap_rebuild``
     - ``thr_matcher``
     - A carried tail hit vector of an older generation is rebuilt from the packet's own
       tables, which happens when a swap falls between two segments of one flow and the
       later one carries the tail
   * - ``c_short_transfer_full``
     - ``thr_matcher``
     - A short-event transfer leaves with every event slot valid and no end marker,
       eight events in the large build and four in the small one
   * - ``c_short_transfer_full_end``
     - ``thr_matcher``
     - A short-event transfer leaves with every event slot valid and the end marker
   * - ``c_short_fold``
     - ``thr_matcher``
     - The short events of a beat join the newest queued transfer of their packet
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
   * - ``c_bucket_all_confirmed``
     - ``thr_verifier_compare``
     - One bucket read confirms all five entries, which fills every event slot of the
       lane
   * - ``c_string_crosses_segment``
     - ``thr_verifier_compare``
     - A confirmed string starts in the carried tail of the previous segment
   * - ``c_string_crosses_segment_and_beat``
     - ``thr_verifier_compare``
     - A confirmed string starts in the previous segment and ends past the first beat of
       the current one, so it straddles the segment boundary and a beat boundary
   * - ``c_entry_outside_class_equal``
     - ``thr_verifier_compare``
     - A valid entry whose ID or length lies outside its class's ranges has bytes and
       bounds that match the packet, so it would confirm if it loaded its string
   * - ``c_link_past_entries_outside_class``
     - ``thr_verifier_compare``
     - Only entries that load nothing hold the candidate's window in a bucket, and the
       walk still follows the bucket's link
   * - ``c_strings_overlapping``
     - ``thr_correlator``
     - Two confirmed strings of one cycle end one to three bytes apart. Confirmed strings
       are at least four bytes long, so the two share bytes
   * - ``c_string_repeated_in_beat``
     - ``thr_correlator``
     - Two events of one confirmed-event beat name the same string, as when several
       lanes confirm it at different ends in one cycle
   * - ``c_short_transfer_one_group``
     - ``thr_correlator``
     - A full short-event transfer arrives whose entries all lie in one group of four.
       A transfer holds at most one event of each short entry, so only the small build,
       with four events a transfer, can hit it
   * - ``c_short_transfer_full``
     - ``thr_correlator``
     - A short-event transfer arrives with every event slot valid and no end marker
   * - ``c_list_wraps``
     - ``thr_correlator``
     - A confirmed or short event names a rule list that runs past the last rule-list
       word
   * - ``c_list_empty``
     - ``thr_correlator``
     - A confirmed event names a rule list of 0 words
   * - ``c_event_outside_bounds``
     - ``thr_correlator``
     - A confirmed event ends outside the [``LO``, ``HI``] that it carries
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

``c_verdict_fifo_full`` is hit by the egress testbench, whose phases
``verdict_queue_full`` and ``verdict_queue_full_random`` fill the verdict queue. The
top-level test ``verdict_fifo_full`` aims at the same state but does not reach it (see
Known gaps). It holds egress while 876 one-beat frames wait at ingress, so that
the packet limit of the packet buffer is reached long before its beat limit. It checks
that no frame leaves while egress is held and that ingress takes at least 512 and at
most 576 frames before it is held (512 waiting in the packet buffer and 64 between the
first beat and the verdict). Egress is then ready in 3% of cycles until 200 frames have
left, and the rest drains at full rate. Frames, verdicts, order and counters are
compared with the model as in every top-level test. In ``make test-top`` at seed 1 the
test takes 18,368 cycles in the large build and 17,929 in the small one, because the
test before it has loaded most of the same tables.

No top-level test reaches ``c_counter_snapshot_carry``. The counters are read-only and
clear only at reset, so the only way to a carry is to count up to it. The counter that
grows fastest is the byte counter, which needs 2^32 bytes to leave egress. That takes
134,217,728 cycles at a full beat every cycle in the large build and twice as many in
the small one, and the large top-level testbench simulates a few thousand cycles per
second, so the carry would take many hours. The point is left to the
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

Stream checks and drains
^^^^^^^^^^^^^^^^^^^^^^^^

In every cycle outside reset the top-level testbench checks the egress and match streams
and the AR, AW and W channels of the context memory port. When valid was high and ready
low at an edge, valid must still be high after it and every payload bit must be
unchanged (data, keep, last, user, ID, address, length, size, burst and strobes), as
AXI4 and AXI4-Stream require. A change fails the test with the port, the cycle and the
old and new value.

A drain waits until every frame sent has left egress whole, every match record the model
expects has arrived and no register access is open. A partly received egress frame counts
as outstanding. The testbench then holds both sinks ready for a quiet window of 500
cycles, and an egress beat or match record in that window is an error.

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

Every test also counts the offsets whose windows can hit, those of the payload and those
that start in the carried tail and reach it. It fails when a class passes fewer
candidates than its count, because a hitting window without a candidate could hide a
string. In ``make test-top`` at seed 1 the candidates of each class equalled the count in both builds.

Control writes under traffic
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``control_under_traffic`` writes ``CTRL`` while back-to-back frames flow, and aims each
write so that its response falls on the first, a middle or the last beat of a frame, on
a one-beat frame, between frames or while ingress is stalled inside a frame. About one
write in five is aimed between frames. Each of four rounds toggles ``INSPECT_EN`` with
flow tracking off and then on, and the first three rounds turn flow tracking off again.
While it is on, the test also writes ``ERR_STATUS``, ``GEN_NUMBER`` (which must be
refused), the table access registers and a shadow table entry, which is read back.
Every verdict, match record and counter is compared with the model. The test fails
when fewer than three ``CTRL`` responses fell on the first, middle or last beat,
between frames or while the source held ingress inside a frame, and when the model saw no
fired rule, no packet with a context or no packet left uninspected.

A write aimed at a stall inside a frame waits for a cycle in which a beat other than the
last of its frame is taken. The testbench then keeps ``i_s_axis_tvalid`` low until it
has seen the write response, so the response falls on the stall whatever the response
latency. The frame in progress keeps the old ``INSPECT_EN`` and the next frame takes the
new one, as the model decides. One of the seven ``FLOW_EN`` changes is aimed the same
way. In ``make test-top`` at seed 1 the test landed 15 ``CTRL`` responses on such a
stall in each build.

``FLOW_EN`` has no exact packet boundary (see the Control section of the interface
specification), so the test changes it only while no inspected packet is in flight. A
packet that is not inspected uses no context, whatever ``FLOW_EN`` holds.

The test found that a new ``INSPECT_EN`` applied to the packet whose first beat was
accepted in the cycle of the write response, which the specification gives the old
value. The control unit now presents ``CTRL`` to the other units one cycle after the
response. The control testbench's ``ctrl_timing`` case checks this at the unit. It
issues 200 ``CTRL`` writes while packets start in random cycles around each response,
compares the value presented to the units with the expected one in every cycle, and
fails when fewer than 50 packets started in the cycle of a response.

Segments without payload after a swap
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``review_pure_acks_after_swap`` swaps while the tail windows of 512 (128) flows all hit
and then sends rounds of pure ACKs on every flow. Ingress must take them at one beat per
cycle with no stall, and a pure ACK measured alone must leave within the 48 cycles of
``latency_64`` and raise no Bloom candidate. In ``make test-top`` at seed 1 the test passes at 1.000 beats
per cycle, with 41 cycles (large) and 45 cycles (small) and no candidate. It ends with a
FIN without payload on every flow, which must raise no candidate and must not move the
stamp in the model, and the context image check then reads the write-backs.

``review_fin_after_swap`` places the head of a string in segment P0 so that the tail
starts at every position from -63 to -1, then sends a swap, a FIN without payload and
segment P1 with the rest of the string. It uses strings of 7, 15 and 64 bytes, one in
each Bloom class. The generations alternate between tables with and without the strings,
and the rules fired in the model must equal the count worked out from the string
positions and generations (94 in both builds in ``make test-top`` at seed 1).

The unit testbenches check the same segments in isolation:

- The matcher test ``empty segments after a swap`` loads Bloom tables whose bits are all
  set, so that a carried vector or a rebuild would raise every tail window. Segments
  without carry must take at most two cycles each and raise no candidate, and a carried
  tail into a truncated segment without payload bytes must raise none either. The
  segments with payload that follow must raise candidates.
- The flow scenario "pure ACKs and FINs without payload after a swap keep the tail, its
  vector and stamp" (``test_empty_after_swap``) sends two pure ACKs on each of eight
  flows after a swap and a FIN without payload on every other flow. None may carry a
  tail or write one, and every written-back image must keep the stamp and vector bits of
  the last segment with payload.

Context errors and write-backs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``review_context_error_writes`` warms eight flows and evicts them. Flows 0 to 3 then
take a read error on a segment with a MAC error, so their cache entries are marked and
never commit, and flows 4 to 7 commit a clean segment whose write-back then fails. After
a second eviction a marked entry must not be written back or change memory, and each
failing write-back must be seen exactly once with its error. The test also checks that
four packets and no later ones are flagged ``CONTEXT_ERROR``, that both AXI error bits
of ``ERR_STATUS`` are set, and that the next segment of every flow reads memory cleanly
and fires its straddling rule.

Fired rules in the rate tests
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Random payload fires almost no rule of full tables, so a missed rule would go unnoticed
in a rate test on it alone. ``perf_full_tables`` and ``perf_short_bytes`` therefore end
with a planted run of 512 to 1,514-byte frames, each holding the strings of one random
rule. The test fails when no planted rule fires in the model, and every verdict and
match record of the run is compared with the model. The stalls of the planted run are
only reported, because the rate target is stated for random payload.

``perf_bloom_rate`` counts the windows that hit in the model's Bloom tables and fails
when a class passes fewer candidates than that count, as well as when its rate is above
the bound. In ``make test-top`` at seed 1 the candidates equalled the model's window hits in every class of
both builds.

Carried bounds and rule lists
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A signature entry holds its string's bounds and rule list in W17 and W18, a short entry
holds its rule list in W2, and every event carries them to the rule correlator. The
tests below give the same strings other bounds and lists in each bank, so that a field
read from the wrong bank or entry, or a word lost on the way, changes the rules that
fire.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - Top-level ``review_carried_bounds``
     - Five strings, one of each Bloom class (6, 12 and 40 bytes) and two short ones (2
       and 3 bytes). Each bank gives every string the opposite bounds of the other bank,
       [0, 50] or [60, 300], and rule lists of its own. One flow sends ten pairs of
       segments with a swap between the two, and a string straddles each pair, so the
       straddling copy ends under near bounds and a second copy further on under far
       ones. Verdicts and match records are compared with the model, and the rules of
       each packet in the model are checked against the fields decoded from its bank's
       image
   * - Top-level ``table_access``
     - Selector 0x40 is refused at several indexes. Every new field is written nonzero
       and read back, and the other bank is read back across three swaps
   * - Top-level ``register_header``
     - Signature words W17 and W18 and short word W2 are built through the macros of
       ``sw/thr_regs.h`` and compared with the table builder's words
   * - Top-level ``register_header`` and ``generation``
     - Two banks hold the same strings with other bounds and lists. Both are read back
       across swaps, and the rules of every packet are checked against its bank's
       fields. A class-1 signature entry with an ID of the short range names a rule of
       its own, which must never fire
   * - Top-level ``registers``
     - 0x0C8 is ``TABLE_DATA18``, and 0x0CA and 0x0CC answer as unlisted addresses
   * - Control tests ``read_write`` and ``table_commands`` (``make test-egress``)
     - ``TABLE_DATA18`` is written and read. Selector 0x40 is refused as unknown for
       reads and writes. A signature entry of each class with only W18 set must reach
       the table request with every word intact
   * - ``make test-verifier``
     - Every confirmed event is compared on six fields (ID, end, pointer, count, ``LO``
       and ``HI``). Random words written into signature entries of every class in both
       banks are read back. Both banks hold the same strings with other lists and
       bounds, and bank 0 is rewritten under bank-1 traffic. The test "entries outside
       their class's ranges" puts entries with another class's ID, a short ID, an ID
       past the last string, a length above the class range or a class-2 length below
       16 into chain head buckets, and the strings behind them must still be found
   * - ``make test-matcher``
     - Table commands are compared on all 19 words, and short events as (ID, end,
       pointer, count). The test "short lists across swaps" reads the short entries of
       both banks back and checks the lists of each bank's events across swaps
   * - ``make test-correlator``
     - The test "bounds differing between the banks" sends packets of both banks across
       each swap. The directed tables hold a list that wraps past the last rule-list
       word, lists of count 0 and ``LO`` and ``HI`` of 16,383. Events of IDs at or above
       ``BLOOM_STRINGS`` are sent with the filter's assertion ``a_bloom_ids`` off for
       those packets, and must fire nothing. Commands to table 0x40 must not be
       acknowledged
   * - ``make test-model`` and ``make test-tables``
     - Lists that wrap, count 0, ``LO`` and ``HI`` of 16,383, IDs at and above 3,072
       (768), the class-range rule, both banks across swaps, and duplicate IDs

A bank in which two valid entries of one store load the same string ID leaves the rules
and match records of its packets unspecified. The model then marks every packet of that
bank (``PacketResult.duplicate_ids``), and the correlator testbench fails if its tables
give any packet that mark.

Rules placed in entries
^^^^^^^^^^^^^^^^^^^^^^^

The rule compiler may put any rule in any rule-table entry. A rule-list column names an
entry, and a fired entry reports the rule ID in its W0. The tests below place rules by
hand (``RuleSpec.entry``) so that entry order and ID order disagree.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - Top-level ``rules_placed``
     - Twelve rules of one to three strings sit in entries in the opposite order of
       their IDs, entries 0 and the last among them, and two more are placed by the
       table builder. A second table has two entries in different banks that hold one
       ID, beside a lower and a higher ID, and two entries in one bank that hold the
       highest ID. Each packet holds a random choice of eight strings. Verdicts and match records are compared with the model, and the
       model's rules and verdict with the rules decoded from the image. The test fails
       when fewer than 10 packets have three lowest IDs other than those of their three
       lowest fired entries, when fewer than 20 report the ID of the two banks twice or
       fewer than 5 that of the one bank, and when no verdict holds an ID twice
   * - Top-level ``swap_traffic``
     - Its last rounds load the same rules in three placements, the table builder's,
       the same mirrored so that every rule moves to another scoreboard bank, and each
       rule in the entry of its own ID. The test swaps from one to the next six times
       while packets of the old placement are inside. Every packet is compared with the
       model under its own generation, and every placement must fire rules
   * - Top-level ``table_access``
     - Every rule entry is written with a nonzero rule ID and read back, and the ID
       must be among the bits that the model keeps. A rule entry with every bit of W0
       set reads back the model's readable bits, with the highest rule ID
   * - Top-level ``register_header``
     - A rule with ID 11 is forced into entry 1,001. Its W0 and both rule-list columns
       are built through the macros of ``sw/thr_regs.h`` and compared with the table
       builder's words

Short events at line rate
^^^^^^^^^^^^^^^^^^^^^^^^^

A short table of 64 (16) distinct one-byte strings gives the most short events. The
large build carries eight of them a transfer and the small one four, and the rule
correlator walks their lists with eight short and eight Bloom expanders over 32
rule-list banks, four, four and 16 in the small build. Three tests measure this table.

- Top-level ``perf_short_bytes`` runs it with full tables on 512 (128) flows and must
  keep one beat a cycle at every frame length.
- The matcher test "one-byte short table" measures the matcher's own rate at 128, 192,
  256 and 512-byte frames in both builds and fails below 0.9995 beats per cycle.
- The correlator test "one-byte short table" feeds the short events as the matcher
  packs them. Where that stream needs more transfers than the frame has beats, the
  testbench accepts a figure above the beats only when the correlator takes at most 2%
  more cycles than the stream has transfers. The test "one-byte short table, full
  transfers" fills every transfer, so the correlator alone sets the rate, and the
  testbench prints the rule-list words and scoreboard updates it sustains per cycle.
  These capacity figures are reported and not checked.

``perf_short_bytes_tables`` loads one-byte tables of random rules, six in the large
build and two in the small one on random rule IDs, then one whose one-byte (rule, slot)
pairs crowd 19 rule IDs of one residue mod 32 and one mod 64. The table builder places
every rule, and the test prints the busiest scoreboard bank of each placement. It fails
when that bank holds more than (P - 4) / banks rounded down, plus 4, of the P one-byte
pairs, the bound of the interface specification, section Performance. Each table must
keep one beat a cycle at 64, 128, 192, 256, 512, 1,514 and 9,000-byte frames. A last
table forces the rules of the mod-64 residue into bank 16, so that the bank holds 19
one-byte pairs. Its verdicts and match records must be exact. Its rate is required only
in the small build, whose bank limit is 26 pairs, and reported in the large build, whose
limit is 13.

Figures of this release
^^^^^^^^^^^^^^^^^^^^^^^

The top-level figures are from ``make test-top`` at seed 1 and the unit figures from
``make test-correlator``, all on this release's RTL. A figure named a known failure is
listed in ``dv/tests/known_failures.txt``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Large
     - Small
     - Target and test
   * - One-byte short table, 64 to 9,000-byte and random frames, beats per cycle
     - 1.000 each
     - 1.000 each
     - 1, ``make test-top``, ``perf_short_bytes``
   * - Full tables, 64 to 9,000-byte and random frames, beats per cycle
     - 1.000 each
     - 1.000 each
     - 1, ``make test-top``, ``perf_full_tables``
   * - One-byte tables as the table builder places them, eight (small build four)
       with two of crowded rule IDs, 64 to 9,000-byte frames, beats per cycle
     - 1.000 each, at most 4 one-byte pairs a bank
     - 1.000 each, at most 4 pairs a bank
     - 1, ``make test-top``, ``perf_short_bytes_tables``
   * - The crowded mod-64 rules forced into one bank (19 one-byte pairs), 64 to
       9,000-byte frames, beats per cycle
     - 0.879 and 0.922 at 192 and 256 bytes, 1.000 at the others, reported only
     - 1.000 each
     - 1 within the bank limit (small build only), ``make test-top``,
       ``perf_short_bytes_tables``
   * - 64-byte frame, first ingress beat to last egress beat
     - 43 cycles
     - 47 cycles
     - At most 48, ``make test-top``, ``latency_64``
   * - Every offset hits, prefix groups of four, and nested groups of five
     - 4.61% of line rate (23.6 cycles per beat) each
     - 4.61% (23.6) each
     - Above 4%, ``make test-top``, ``perf_all_hits`` and ``perf_all_hits_nested``
   * - Bloom candidates per offset, classes 0, 1 and 2
     - 2.19, 1.83, 1.94 x 10^-4
     - 1.93, 1.75, 1.82 x 10^-4
     - At most 3.66 x 10^-4, ``make test-top``, ``perf_bloom_rate``
   * - Every offset hits a distinct prefix group, 256, 128 and 1,500-byte frames
     - 2.11%, 2.81%, 3.98%, known failure
     - 4.59%, 4.09%, 4.47%
     - Above 4%, ``make test-top``, ``review_all_hits_distinct``
   * - Every offset hits, eight-bucket chains of 40 strings
     - 0.60%, known failure
     - 0.61%, known failure
     - Above 4%, ``make test-top``, ``perf_all_hits_chain``
   * - Pure ACKs after a swap, rate and latency
     - 1.000, 41 cycles
     - 1.000, 45 cycles
     - 1 and at most 48, ``make test-top``, ``review_pure_acks_after_swap``
   * - Carried bounds across ten swaps
     - Passed
     - Passed
     - ``make test-top``, ``review_carried_bounds``
   * - Correlator cycles per packet, full tables, 64, 128, 192, 256, 512, 1,514 and
       9,000-byte frames
     - 1.90, 3.69, 5.37, 7.03, 11.75, 15.02, 17.62
     - 1.23, 1.87, 2.27, 2.74, 3.46, 3.92, 4.62
     - Frame beats, ``make test-correlator``
   * - Correlator cycles per packet, one-byte short table, 64, 128, 192, 256 and
       512-byte frames
     - 2.02, 4.52, 6.58, 8.71, 15.36
     - 1.94, 4.10, 6.02, 7.46, 11.72
     - Frame beats or the short stream, ``make test-correlator``
   * - Correlator, last end marker to verdict
     - 13 cycles
     - 13 cycles
     - ``make test-correlator``

The correlator's one-byte figures above the frame's beats follow the short stream, for
example 4.52 cycles for 4.52 transfers a packet at 128-byte frames in the large build.
With every transfer full, the large correlator sustains 7.26 rule-list words and 18.77
scoreboard updates per cycle at 512-byte frames, against the 7.9 and 14.6 that the
interface specification, section Performance, gives as the demand. The placed lists are
shorter than those of full tables, so fewer words carry more updates.

Requirements
------------

Each requirement of the interface specification is shown by the tests in the middle
column. The cover points prove that the tests reached the case, and the coverage figures
show how much of the logic behind it they exercised. Flow scenarios are named by the
title that ``make test-flow`` prints for them.

.. list-table::
   :header-rows: 1
   :widths: 36 40 24

   * - Requirement
     - Tests
     - Cover points
   * - Every packet leaves byte-identical, in order, with exactly one verdict
     - Every top-level test compares each egress frame and verdict with the model.
       ``make test-egress`` checks order, limits and the verdict join at random
       backpressure. ``make formal`` proves order and one verdict a frame
       (``egress-order``, ``egress-order_ram``)
     - ``c_packet_buffer_full``, ``c_verdict_fifo_full``
   * - Every occurrence of a loaded string in in-order TCP payload is reported,
       including occurrences across segments
     - Top-level ``rules_basic`` (cases ``flow_segments``, ``flow_straddle``,
       ``flow_nested``), ``random_traffic``, the planted runs of ``perf_full_tables``
       and ``perf_short_bytes``, ``make test-matcher`` (carried tails),
       ``make test-verifier``
     - ``c_string_crosses_segment``, ``c_string_crosses_segment_and_beat``,
       ``c_seq_row4_in_order``
   * - No rule is reported that the model does not report
     - Every top-level test compares the match stream and the verdict rule fields with
       the model. ``make test-correlator`` does the same at the unit
     - ``c_verdict_overflow``
   * - Verdict fields: rule count, first three rule IDs, overflow, parse and flow flags
     - ``make test-correlator`` (parse and flow flags), top-level ``random_flags``,
       ``parser_cases``, ``rules_basic``, ``context_errors``
     - ``c_verdict_overflow`` to ``c_verdict_gen_bit``
   * - Match records: one for each fired rule, all of a packet before any of the next
     - Every top-level test compares the match stream with the model.
       ``make test-correlator`` (record order, match stream held), ``make formal``
       (``correlator_match-prove``)
     - Formal cover ``c_watched_in_order``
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
       ``flow_sequence``), ``make formal`` (``flow_lookup-prove``, ``flow_fill-prove``)
     - ``c_flow_*``, ``c_seq_*``, ``c_in_order_empty``
   * - Context layout: every field of a context in memory, tail bytes beyond the valid
       length zero, the tail hit vector under its stamped generation
     - The context image check after every top-level test, ``review_fin_after_swap``,
       ``make test-flow`` (context memory image)
     - ``c_seq_row2_new``, ``c_swap_rebuild``
   * - Context memory read and write errors set ``CONTEXT_ERROR`` and the sticky error
       bits
     - Top-level ``context_errors``, ``review_context_error_writes`` (no write-back of
       a marked entry, each failed write-back seen once), flow scenarios "every read
       slot returning in reverse order, read errors on chosen beats", "read error whose
       packet has a MAC error, then a second packet" and "write error on a write-back,
       then a miss on the same index", and "read error behind 63 hits", "read error
       behind 63 misses with every read slot busy" and "read errors among back-to-back
       hits and misses". The flow testbench checks every read error pulse against the
       bound of 67 cycles from its burst's ``rlast`` handshake (64 at most in both
       builds at seed 1) and every write error pulse in its ``bresp`` handshake cycle
     - ``c_seq_row1_read_error``, ``c_verdict_context_error``
   * - Matcher: 32 (16) offsets a beat, window restored from the tail, short
       comparator with eight (four) events of a packet a transfer, three Bloom classes
       with loadable H3 seeds
     - ``make test-matcher``, ``make test-model``
     - ``c_swap_rebuild``, ``c_short_transfer_one_group``, ``c_short_transfer_full``,
       ``c_short_transfer_full_end``, ``c_short_fold``
   * - Candidate queue and verifier lanes: whole-string compare, a full queue holds
       ingress, no candidate is dropped
     - ``make test-verifier``, ``make formal`` (``verifier_queue-flops``,
       ``verifier_queue-ram``)
     - ``c_candidate_queue_full``, ``c_chain_length_*``, ``c_bucket_all_confirmed``
   * - An entry loads its string only when its ID and length lie in its class's ranges,
       and an entry that loads nothing still counts for the link rule
     - Verifier test "entries outside their class's ranges", top-level
       ``register_header`` and ``generation`` (a class-1 entry with a short ID),
       ``make test-model``
     - ``c_entry_outside_class_equal``, ``c_link_past_entries_outside_class``
   * - Every event carries the bounds and rule list of its own signature or short entry
       in the bank of its packet
     - Top-level ``review_carried_bounds``, ``table_access``, ``register_header``,
       ``generation``, ``make test-verifier`` (six fields an event),
       ``make test-matcher`` ("short lists across swaps"), ``make test-correlator``
       ("bounds differing between the banks")
     - ``c_event_outside_bounds``
   * - A rule list may wrap past the last rule-list word, and a count of 0 is an empty
       list
     - ``make test-correlator`` (directed tables), ``make test-model``,
       ``make test-tables``
     - ``c_list_wraps``, ``c_list_empty``
   * - Correlator: rule lists, up to four strings a rule, offset and depth limits, the
       class check
     - ``make test-correlator``, top-level ``rules_basic``
     - ``c_strings_overlapping``, ``c_string_repeated_in_beat``,
       ``c_verdict_overflow``
   * - A rule-list column names a rule-table entry, and a fired entry reports the rule
       ID it holds in its match record and among the verdict's three lowest IDs. An ID
       that two fired entries hold is reported and counted twice
     - Top-level ``rules_placed``, ``swap_traffic`` (same rules placed differently),
       ``table_access``, ``register_header``
     - None
   * - Tables load through the indirect access into the shadow bank while traffic runs,
       and refused commands change nothing
     - Top-level ``table_access`` (19 words, selector 0x40 refused), ``swap_traffic``,
       control tests ``read_write``, ``table_commands`` and ``table_timeout`` of
       ``make test-egress``
     - Line and branch coverage of ``rtl/control``
   * - A swap takes effect at a packet boundary, each packet is inspected under one
       generation, and a command or swap while ``PENDING`` is set is refused
     - Top-level ``generation``, ``swap_traffic``, ``swap_straddle``, control test
       ``generations``
     - ``c_swap_rebuild``, ``c_verdict_gen_bit``
   * - Registers, counters read as snapshots, sticky errors
     - Top-level ``registers``, ``register_header``, ``counters``,
       ``control_under_traffic``, control tests
       ``reset_values``, ``read_write``, ``access_types``, ``error_status`` and
       ``counters``
     - ``c_counter_snapshot``, ``c_counter_snapshot_carry``
   * - Reset alone, in mid-traffic, and an access in the first cycle after it. Every
       ready and valid output is low during reset, and the readies are high in the
       first cycle after it. One cycle of reset is a complete reset, also at power-up
       from random state
     - Top-level ``reset_mid_traffic``, ``reset_one_cycle`` and ``reset_power_up``,
       control tests ``reset_in_access``, ``power_up`` and ``reset_mid_traffic``, flow
       scenario "reset with every read slot busy and a write-back outstanding",
       classifier reset phases and one-cycle reset rounds, matcher run "one-cycle
       resets in traffic" and verifier tests "one-cycle power-up reset" and "one-cycle
       resets in traffic"
     - Line and branch coverage of the reset branches
   * - At most 64 packets between first beat and verdict, at most 512 packets and 1,024
       beats in the packet buffer, and one cycle of hold after a one-beat frame
     - Egress phases ``beat_limit``, ``packet_limit`` and ``verdict_queue_full``,
       ``make formal`` (``egress-order``, ``egress-order_ram``), top-level
       ``throughput_64`` and ``verdict_fifo_full`` (ingress held after 512 to 576
       frames)
     - ``c_packet_buffer_full``, ``c_verdict_fifo_full`` (egress phases only)
   * - A beat every cycle for 64 to 9,000-byte frames
     - Top-level ``throughput_64``, ``jumbo_then_small``, ``perf_full_tables``,
       ``perf_short_bytes``, ``perf_short_bytes_tables`` (one-byte tables on random and
       crowded rule IDs, placed by the table builder), the correlator testbench's
       one-byte sweep, unit throughput
       figures of ``make test-parser``,
       ``test-flow``, ``test-matcher`` and ``test-correlator``
     - None, the tests measure the rate
   * - A beat every cycle at 256 bytes and up when every context misses
     - Top-level ``perf_context_miss``, flow scenario "throughput, every context
       missing at 100 cycles, 256-byte frames"
     - ``c_flow_read_slots_busy``
   * - Bloom candidates per offset at most 1.5 x (1/8)^4
     - ``make test-matcher``, top-level ``perf_bloom_rate`` (also no fewer candidates
       than the model's Bloom window hits)
     - None, the tests measure the rate
   * - Above 4% of line rate when every offset hits, with no missed or false alert
     - ``make test-matcher``, ``make test-verifier``, top-level ``perf_all_hits``,
       ``perf_all_hits_chain`` and ``perf_all_hits_nested``, each with the candidate
       bound of Every offset hits
     - ``c_candidate_queue_full``, ``c_strings_nested``, ``c_bucket_all_confirmed``
   * - A 64-byte packet leaves within 48 cycles
     - Top-level ``latency_64``
     - None, the test measures the latency
   * - An accepted frame leaves once every ready is high often enough
     - ``make formal`` (``egress-progress``), the cycle limit of every top-level test
     - None

Where requests meet
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 36 40 24

   * - Requests
     - Tests
     - Cover points
   * - A register read and a register write waiting in the same cycle, and an access
       while a ``TABLE_CMD`` write is in progress
     - Control test ``ordering``
     - None
   * - A table command or a swap while ``PENDING`` is set
     - Top-level ``generation``, control test ``generations``
     - ``c_verdict_gen_bit``
   * - A counter read within three cycles of an event it counts
     - Control test ``counters``
     - ``c_counter_snapshot_carry``
   * - Back-to-back segments of one flow, also while its context read is outstanding
     - Flow scenarios "review finding 2: back-to-back segments behind an outstanding
       fill" and "flow F, flow G, flow F back to back with 64-byte segments",
       top-level ``rules_basic`` case ``flow_segments``
     - ``c_flow_hit_while_filling``
   * - A miss on an index whose write-back is outstanding
     - Flow scenario "eviction and a re-miss with the write-back outstanding",
       ``make formal`` (``flow_lookup-prove``)
     - ``c_flow_miss_waits_writeback``
   * - Match records of one packet
     - As for match records above
     - Formal cover ``c_watched_in_order``
   * - A write of ``CTRL`` while traffic flows, with its response on any beat of a
       frame, between frames or while the source holds ingress inside a frame
     - Top-level ``control_under_traffic``, control test ``ctrl_timing``, the control
       assertions of Assertions in simulation
     - None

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
     - ``make test-verifier`` (every offset hits, groups of 2, which nests 4 and 5, 8
       and 9, 16 and 17 'A's), top-level ``rules_basic`` case ``flow_nested``,
       top-level ``perf_all_hits_nested`` (five nested strings of one start in one
       bucket at every offset)
     - ``c_strings_nested``, ``c_strings_overlapping``
   * - Back-to-back segments of one flow while its context read is outstanding
     - Flow scenarios "review finding 2: back-to-back segments behind an outstanding
       fill" and "flow F, flow G, flow F back to back with 64-byte segments",
       top-level ``rules_basic`` case ``flow_segments``
     - ``c_flow_hit_while_filling``
   * - A swap between two segments of one flow
     - Top-level ``swap_straddle``, ``swap_tail_positions``, ``review_carried_bounds``
       (a string across the swap, whose bounds differ between the banks), matcher test
       ``swaps``
     - ``c_swap_rebuild``
   * - A pure ACK (in order, length 0, no FIN) after a swap, which carries no tail,
       raises no candidate and keeps the old generation's stamp and vector bits
     - Top-level ``swap_tail_positions`` (pass 3 and its last step),
       ``review_pure_acks_after_swap``, ``random_long``, matcher test ``empty
       segments after a swap``, flow scenario "pure ACKs and FINs without payload
       after a swap keep the tail, its vector and stamp", ``make test-model`` (tail hit
       vector bits)
     - ``c_in_order_empty``
   * - A FIN without payload after a swap, which moves only the next sequence number
     - Top-level ``review_fin_after_swap`` (tail starts -63 to -1, a string of each
       class), the FINs of ``review_pure_acks_after_swap``, the same flow scenario
     - ``c_seq_row4_in_order``
   * - Non-first IPv4 fragments
     - ``make test-parser`` and top-level ``parser_cases`` (case ``parse_ipv4``, first,
       middle and last fragments)
     - ``c_ipv4_later_fragment``, ``c_verdict_fragment``
   * - A retransmitted segment
     - Flow scenario "review finding 6: P1, P2, retransmitted P1, P4", top-level
       ``rules_basic`` case ``flow_sequence``
     - ``c_seq_row7_retransmission``, ``c_seq_row8_overlap``,
       ``c_verdict_retransmission``
   * - Every row of the sequence table
     - Flow scenarios "retransmission, gaps, wrap, SYN, RST and FIN" and "every read
       slot returning in reverse order, read errors on chosen beats",
       ``make test-model``
     - ``c_seq_row1_read_error`` to ``c_seq_row8_overlap``
   * - Every verdict flag
     - ``make test-correlator`` (parse and flow flags), top-level ``random_flags``,
       ``parser_cases``, ``context_errors``, ``generation``
     - ``c_verdict_overflow`` to ``c_verdict_gen_bit``
   * - Every read slot busy, and a write-back outstanding on a missed index
     - Flow scenarios "throughput, every context missing at 100 cycles, 256-byte
       frames" and "eviction and a re-miss with the write-back outstanding"
     - ``c_flow_read_slots_busy``, ``c_flow_read_waits_slot``,
       ``c_flow_miss_waits_writeback``
   * - Bucket chains of one to eight buckets
     - ``make test-verifier`` (prefix groups of one to five and longer),
       ``make test-tables``, top-level ``perf_all_hits_chain``
     - ``c_chain_length_1`` to ``c_chain_length_8``
   * - Full candidate queue, full packet buffer, full verdict FIFO
     - ``make test-verifier``, egress phases ``beat_limit``, ``verdict_queue_full`` and
       ``verdict_queue_full_random``
     - ``c_candidate_queue_full``, ``c_packet_buffer_full``, ``c_verdict_fifo_full``
   * - Counter snapshots
     - Control test ``counters`` of ``make test-egress``, top-level ``counters``
     - ``c_counter_snapshot``, ``c_counter_snapshot_carry``

Design-review findings
----------------------

The numbers and letters are those of the tables of the design review, including its
closure findings. A finding whose fix was "none" is shown by the test that the review
named for it. A test listed in ``dv/tests/known_failures.txt`` runs in CI, reports its
figure and does not fail the run as long as it misses only its listed target (see
Continuous integration).

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Finding
     - Tests
     - Cover points
   * - 1
     - Top-level ``rules_basic`` case ``flow_segments``, matcher tests ``tails`` and
       ``tails, many entries``, ``make model`` (the committed pipeline model)
     - ``c_flow_hit_while_filling``, ``c_string_crosses_segment``
   * - 2
     - Flow scenarios "review finding 2: back-to-back segments on a hit" and "review
       finding 2: back-to-back segments behind an outstanding fill", top-level
       ``rules_basic``
     - ``c_flow_hit_while_filling``, ``c_seq_row4_in_order``
   * - 3
     - Top-level ``rules_basic`` case ``flow_segments``
     - ``c_string_crosses_segment``, ``c_seq_row6_empty_old``
   * - 4
     - Top-level ``rules_basic`` case ``flow_straddle`` in both builds
     - ``c_string_crosses_segment_and_beat``
   * - 5
     - ``make test-verifier`` (every offset hits, groups of 1, 2 and 4), top-level
       ``perf_all_hits`` and ``perf_all_hits_chain`` (known failure), both with the
       candidate bound
     - ``c_strings_nested``, ``c_candidate_queue_full``
   * - 6
     - Top-level ``rules_basic`` case ``flow_sequence``, flow scenarios "review
       finding 6: P1, P2, retransmitted P1, P4" and "review finding 6: MAC-error
       segment and its clean retransmission", ``make test-model``
     - ``c_seq_row7_retransmission``, ``c_seq_row8_overlap``, ``c_verdict_mac_error``
   * - 7
     - Top-level ``swap_straddle``, matcher test ``swaps``
     - ``c_swap_rebuild``
   * - 8
     - Top-level ``rules_basic`` case ``flow_segments``, flow scenario "review finding
       8: data, pure ACKs, data"
     - ``c_seq_row4_in_order``, ``c_in_order_empty``
   * - 9
     - None, 2^32 swaps cannot be reached. The reasoning is in the specification,
       section Generations
     - None
   * - 10
     - Top-level ``swap_all_flows``, checked against ceil(48 / beat bytes) held cycles
       a flow
     - ``c_swap_rebuild``
   * - 11
     - ``make test-correlator``, top-level ``perf_full_tables`` and
       ``perf_short_bytes``, with their planted runs
     - Line and branch coverage of ``thr_correlator_short``
   * - 12
     - ``make test-tables``, correlator full-table load (worst column spread)
     - None, a table capacity
   * - 13
     - ``make synth`` of the small matcher, not a simulation case (768
       fakeram7_64x21)
     - None
   * - A
     - Top-level ``jumbo_then_small``
     - None, the test counts stall cycles
   * - B
     - ``make test-correlator`` (full tables, random payload), top-level
       ``perf_full_tables`` (256-byte frames at 1.000 beats per cycle)
     - None, the test measures cycles per packet
   * - C
     - ``make test-verifier`` (every offset hits, groups of 2), ``make test-correlator``
       (every offset hits, short stream held)
     - ``c_strings_nested``
   * - D
     - Flow scenario "keep-alive and repeated FIN between two halves of a string",
       top-level ``rules_basic`` case ``flow_segments``, ``make test-model``
     - ``c_seq_row6_empty_old``
   * - E
     - ``make test-tables``, ``make test-verifier`` (prefix groups of one to five and
       longer), top-level ``rules_basic`` case ``flow_nested``
     - ``c_chain_length_1`` to ``c_chain_length_8``
   * - F
     - Matcher test ``swaps``, top-level ``swap_tail_positions``
     - ``c_swap_rebuild``
   * - G
     - Flow scenario "full cache, a miss evicting the entry that the packet right
       behind it hit", ``make model`` (the committed pipeline model, with the bypass),
       ``make formal`` (``flow_lookup-prove``)
     - ``c_flow_miss_waits_writeback``
   * - V1
     - ``make test-tables`` (full classes in groups of 2, 3, 4, 5, 6, 7, 9 and 17, and
       600 and 700 strings, 150 and 175 in the small build, in groups of six and seven
       beside singletons)
     - None, a table capacity
   * - V2
     - Verifier test "every offset hits, nested groups of five", top-level
       ``perf_all_hits_nested``
     - ``c_bucket_all_confirmed``, ``c_strings_nested``
   * - V3
     - Verifier test "every offset hits, class-2 group of 32", checked against the
       cost of its slowest lanes. The case stays a known issue
     - ``c_chain_length_7``
   * - C1
     - Correlator test "back-to-back packets on the same rules"
     - None
   * - C2
     - Correlator test "one-byte short table"
     - None, the test measures cycles per packet
   * - C3
     - Not measured. The correlator's worst column spread checks correctness only
     - None
   * - C4
     - Not measured
     - None
   * - H1
     - ``make test-classifier``, read-back of both banks after loading each
     - None
   * - H2
     - ``make test-classifier``, read-back after reset
     - None
   * - H3
     - ``make test-classifier`` backpressure phases with the assertion
       ``a_fifo_no_overflow``
     - None
   * - H4
     - Not measured at the top level
     - None
   * - H5
     - ``make test-classifier`` reset phases with the assertion ``a_reset_quiet``
     - None
   * - R1
     - Verifier test "every offset hits, nested groups of five" (at most 27 cycles a
       beat), top-level ``perf_all_hits_nested``
     - ``c_bucket_all_confirmed``
   * - R2
     - Top-level ``perf_all_hits_chain`` (known failure)
     - ``c_chain_length_8``
   * - R3
     - ``make synth`` of ``thr_verifier_hash``, not a simulation case. The verifier
       tests check the hash function
     - None
   * - R4
     - Top-level ``random_long``, ``swap_tail_positions``, ``random_soak`` (outside
       CI), ``make test-model``, flow scenario "review finding 8: data, pure ACKs,
       data"
     - ``c_in_order_empty``, ``c_swap_rebuild``
   * - R5
     - Not met. ``make coverage`` has not been run on this release's RTL, and its last
       figures are of the RTL before the correlator sizing change (see Results)
     - None
   * - R6
     - ``make pnr``, outside CI
     - None
   * - R7
     - ``make coverage-units-report`` in every CI run. ``make coverage`` ran to its
       end once, before this release's last RTL changes
     - None
   * - S1
     - Fixed by R9. Top-level ``perf_short_bytes`` (1.000 beats per cycle at every
       length in both builds), ``perf_full_tables``, each with its planted run, matcher
       test "one-byte short table"
     - ``c_short_transfer_full``, ``c_short_fold``
   * - S2
     - Fixed by R9. Correlator tests "one-byte short table" and "one-byte short table,
       full transfers" (rule-list words per cycle)
     - None, the tests measure cycles per packet and words per cycle
   * - S3
     - ``make test-matcher``, ``make test-correlator``, top-level ``perf_short_bytes``
     - ``c_short_transfer_one_group`` (small build only), ``c_short_transfer_full``
   * - E1
     - Top-level ``review_all_hits_distinct`` (known failure in the large build)
     - ``c_strings_nested``
   * - E2
     - Top-level ``review_same_cycle_duplicates``, matcher test ``tail order``, the
       assertion ``a_candidates_in_start_order`` on every packet
     - ``c_string_repeated_in_beat``
   * - T1
     - Top-level ``review_pure_acks_after_swap`` (rate, latency, candidates and FINs
       without payload), ``review_fin_after_swap``, matcher test ``empty segments after
       a swap``, flow scenario "pure ACKs and FINs without payload after a swap keep the
       tail, its vector and stamp", the assertions ``a_empty_keeps_tail`` and
       ``a_empty_packet_no_candidates``
     - ``c_in_order_empty``
   * - L1
     - ``make pnr`` (macro input check), top-level ``latency_64``, ``make formal``
       (``egress-order_ram``), ``make test-egress`` and ``make test-parser`` with the
       staging assertions
     - None
   * - L2
     - None. ``make pnr`` stops a run of the whole flow manager at its macro input check
     - None
   * - L6
     - ``syn/macro_inputs.py`` on the correlator netlists of ``make synth``, which
       finds no RAM input pin fed from a port in either build, ``make test-correlator``
     - None
   * - K1
     - Top-level ``control_under_traffic``, control test ``ctrl_timing``, the control
       assertions ``a_ctrl_old_in_response``, ``a_ctrl_new_after_response``,
       ``a_ctrl_changes_after_response`` and ``a_start_sees_old_ctrl``
     - None
   * - K2
     - Top-level ``control_under_traffic``, which changes ``FLOW_EN`` only while no
       inspected packet is in flight
     - None
   * - T2
     - ``make synth`` of the large correlator, ``make test-correlator``
     - None

The correlator sizing review numbers its findings R8, R9 and G1 to G7.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Finding
     - Tests
     - Cover points
   * - R8
     - Top-level ``review_carried_bounds``, ``table_access``, ``register_header`` and
       ``generation``, verifier tests on six fields an event and on the signature words
       of both banks, correlator test "bounds differing between the banks", ``make
       synth`` of the correlator for its macro count
     - ``c_event_outside_bounds``
   * - R9
     - Top-level ``perf_short_bytes`` (1.000 beats per cycle at every length in both
       builds), matcher test "one-byte short table" (1.000 at 128 to 512-byte frames in
       both builds), correlator tests "one-byte short table" and "one-byte short table,
       full transfers". The rate at 128-byte frames depends on the table (see Known
       gaps)
     - ``c_short_transfer_full``, ``c_short_transfer_full_end``, ``c_short_fold``
   * - G1
     - Top-level ``table_access``, verifier test "signature entry words read back,
       every class and bank" (random words, IDs above the build's width included)
     - None
   * - G2
     - Verifier test "entries outside their class's ranges", in which the strings behind
       buckets of entries that load nothing must still be found
     - ``c_link_past_entries_outside_class``
   * - G3
     - Verifier test "entries outside their class's ranges", top-level
       ``register_header`` and ``generation`` (a class-1 entry with a short ID, whose
       rule never fires), ``make test-model``
     - ``c_entry_outside_class_equal``
   * - G4
     - Correlator directed tables (a list that wraps and lists of count 0),
       ``make test-model``, ``make test-tables``
     - ``c_list_wraps``, ``c_list_empty``
   * - G5
     - Correlator test "one-byte short table, full transfers", 9.80 rule-list words
       and 16.11 scoreboard updates per cycle at 512-byte frames in the large build
     - None, the test measures the rate
   * - G6
     - Correlator test "one-byte short table, full transfers", whose capacity figures
       are printed and not checked
     - None
   * - G7
     - ``syn/macro_inputs.py --ports`` on the netlists of ``make synth``, not a
       simulation case
     - None

Formal proofs
-------------

``make formal`` runs eleven SymbiYosys tasks in turn. It prints each result with its
kind and time, and the step at which each cover statement is first reached. The proofs
use the reduced sizes set by the define ``THR_FORMAL`` in ``thr_pkg``: four cache
entries, 3-bit context indices, two read slots, two packets in flight, a 4-beat packet
buffer and two egress packets.

Each task has a wall-clock limit of 30 minutes (``FORMAL_TIMEOUT``, in seconds), and a
task cut off by the limit fails. Alone the whole run takes about four minutes, most of
it in ``egress-order_ram``, which runs past ten minutes beside the other CI checks.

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
       credit and buffer counts stay within their limits, with the packet buffer and
       the verdict queue in flops
   * - ``egress-order_ram``
     - unbounded (abc pdr)
     - The same properties with both egress queues in RAM, as the 1,024-beat buffer and
       the 512-verdict queue are built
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
     - A record of the second packet (step 8) and both watched records in order (step 9)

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

Assertions in simulation
^^^^^^^^^^^^^^^^^^^^^^^^

Every proved property is also written as a concurrent assertion that the Verilator
tests run at full size. Every Verilator build of a unit or top-level test passes
``--assert``, and an assertion that fails stops the test. A property that samples
earlier cycles through ``$past`` or ``$stable`` is held off until every cycle it samples
lies after reset, because ``disable iff`` covers only the cycles in which reset is low.
Every property therefore holds after a reset of exactly one cycle and at power-up.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Property
     - Proof assertions
     - Assertions in simulation, and the tests that run them
   * - The candidate queue loses, duplicates and reorders nothing
     - ``a_head_in_order``, ``a_held_counted``
     - The same two assertions in ``thr_verifier_queue_check``, run on 4-entry queues
       in flops and RAM and on the 64-entry queue by the queue order check of
       ``make test-verifier``. ``thr_verifier_queue`` itself asserts ``a_push_order``
       (words leave in push order, checked against a simulation-only copy of the
       words pushed), ``a_count_matches``, ``a_ready_until_full``, ``a_valid_only_held``
       and ``a_single_word`` in every verifier and top-level test
   * - Frames leave in ingress order with exactly one verdict
     - ``a_beats_in_order``, ``a_verdict_on_last``, ``a_leave_once``
     - ``thr_egress``: ``a_beat_in_order``, ``a_verdict_of_frame``,
       ``a_verdict_at_last``, in ``make test-egress`` and ``make test-top``
   * - Credits never negative or above their limits
     - ``a_credit_per_verdict``, ``a_credits_bounded``, ``a_beats_bounded``,
       ``a_frames_bounded``
     - ``thr_parser``: ``a_credit_bound``, ``a_credit_underflow``,
       ``a_credit_overflow``. ``thr_egress``: ``a_beats_bound``, ``a_pkts_bound``,
       ``a_verdicts_bound``. In ``make test-parser``, ``make test-egress`` and
       ``make test-top``
   * - One cache entry per context index
     - ``a_one_entry_per_index``, ``a_hit_same_index``
     - ``thr_flow_lookup``: ``a_index_unique``, ``a_hit_same_index``, in
       ``make test-flow`` and ``make test-top``
   * - No entry reassigned while pinned
     - ``a_pinned_kept``
     - ``thr_flow_lookup``: ``a_victim_unpinned``, ``a_busy_entry_pinned``
   * - A read slot's data goes only into the entry that issued it
     - ``a_slot_data_to_owner``, ``a_slot_beats_in_order``
     - ``thr_flow_fill``: ``a_write_to_issuer`` (a read's data is written only into
       the entry that issued it, recorded by AR ID), ``a_slot_owner_kept``,
       ``a_r_on_busy_slot``, ``a_slot_not_reused``, ``a_rlast_on_last_beat``, in
       ``make test-flow`` and ``make test-top``
   * - A miss behind an unacknowledged write-back of its index reads memory only after
       the acknowledgement
     - ``a_read_after_write_back``
     - ``thr_flow_lookup``: ``a_read_after_write_back``
   * - Every record of a packet before any of the next
     - ``a_records_in_packet_order``, ``a_watched_in_order``
     - ``thr_correlator_verdict``: ``a_match_packet_order``, in
       ``make test-correlator`` and ``make test-top``
   * - An accepted frame leaves within the bound
     - ``a_progress``
     - ``thr_egress``: ``a_head_moves``, in ``make test-egress`` and ``make test-top``

The assertions below belong to the RTL changes of the closure work and of this release,
and have no proof of their own. Each runs in its unit's tests and in ``make test-top``.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Property
     - Assertions in simulation
   * - The egress writes its packet buffer and verdict queue only from staged flops,
       and takes the direct path only when the queue is empty
     - ``thr_egress``: ``a_staged_beat_leaves``, ``a_staged_beat_count``,
       ``a_staged_verdict_held``, ``a_direct_empty_queue``
   * - The parser writes its beat FIFO only from a staged beat, and takes the direct
       path only when the FIFO is empty
     - ``thr_parser``: ``a_staged_beat_leaves``, ``a_staged_beat_count``,
       ``a_direct_empty_queue``
   * - A ``CTRL`` write reaches the other units one cycle after its response, and a
       packet that starts in the response cycle sees the old value
     - ``thr_control``: ``a_ctrl_old_in_response``, ``a_ctrl_new_after_response``,
       ``a_ctrl_changes_after_response``, ``a_start_sees_old_ctrl``
   * - An in-order segment without payload carries no tail and writes none
     - ``thr_flow_resolve``: ``a_empty_keeps_tail``
   * - A packet without payload bytes raises no candidate
     - ``thr_matcher_builder``: ``a_empty_packet_no_candidates``
   * - A short-event transfer holds events of one packet only, a beat's events join a
       queued transfer only when they are of the same packet and disjoint from it, and
       no short table write goes to the bank of the events being sent
     - ``thr_matcher_short``: ``a_transfer_one_packet``, ``a_fold_disjoint``,
       ``a_pool_bank_quiet``
   * - A confirmed event lies in its entry's class ranges, and the verifier sends only
       IDs below ``BLOOM_STRINGS``
     - ``thr_verifier_compare``: ``a_event_in_class``. ``thr_verifier_merge``:
       ``a_event_bloom_id``
   * - The correlator's short stage never holds a transfer, and the events of each
       transfer are counted exactly
     - ``thr_correlator_short``: ``a_stage_never_held``, ``a_beat_events``,
       ``a_window_thermometer``
   * - A rule-list walk takes at most one word a bank each cycle, and an expander job
       is pushed only when there is room
     - ``thr_correlator_walker``: ``a_run_in_banks``, ``a_job_room``
   * - Each scoreboard bank finishes its packets in order and only after taking every
       entry loaded for the packet, each bank picks at most one pending lane, and the
       packet tags never run out
     - ``thr_correlator_rules``: ``a_bank_in_order``, ``a_packets_room``,
       ``a_load_total``, ``a_pick_one_hot``

Mutants
-------

``make mutants`` applies every row of ``dv/mutants/mutants.tsv`` to its own copy of
``rtl/`` under ``build/mutants``. Each row is a deliberate test bug, a one-line fault
planted to show that its unit's test catches it. The script builds the unit's test on
the copy in the small build and runs it, and only a mutant that survives is built and
tested in the large build. The 900 s limit covers the test runs of both builds together.
A time-out is not a kill, and it fails the run.

A mutant passes when its test fails, or when its Yosys equivalence script
``dv/mutants/<id>.ys`` proves it equivalent to the unmutated RTL. A survivor without a
script passes only when ``dv/mutants/waived.tsv`` names it with its reason, and the run
fails when that file holds more than two waivers. CI runs every unit listed in
``dv/mutants/enabled``, which names all seven units of the table.

A row names its line as well as its text. When edits above have moved the text off that
line, ``dv/mutants/run.sh`` follows it only to a text that occurs once in the file, so
that a stale row never mutates another copy of its statement. Otherwise the row is
reported missing and fails.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Mutants
   * - Proved equivalent when it survives its test
     - m017 by ``m017.ys`` in both builds, m021 and m022 by ``m021.ys`` and
       ``m022.ys`` in the small build only
   * - Waived
     - None
   * - Must be killed by its test
     - Every other row

m017 adds a step to the cache lookup's loop, which ORs ``CACHE_ENTRIES`` into
``hit_entry`` when the match bit it reads is set. ``CACHE_ENTRIES`` is a power of two
and truncates to 0 in the index width, so ``hit_entry`` is unchanged in every build, and
``m017.ys`` proves both builds. m027 is an off-by-one port on the event filter's
flattened update in ``rtl/correlator/thr_correlator_filter.sv``.

New rows are drawn by ``dv/mutants/draw.sh UNIT TARGET COUNT FILE...``. With
``DRAW_SINCE`` set to a revision, it draws only from the lines added or changed since
that revision, so that a release's new code gets deliberate test bugs of its own.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rows
     - Change in this release
   * - m028, m029, m030
     - Left the table, because the correlator lines they mutated are gone
   * - m023, m025, m026, m027, m031
     - Line numbers moved to where their text now stands
   * - m032, m033, m034 (correlator), m035 (matcher), m036 (verifier)
     - New, drawn with ``DRAW_SINCE=56026f9`` from the lines changed since that
       revision

The table holds 33 rows. Before the CI run of this release, the rows of the verifier and
the correlator and m035 were run on this release's RTL, 11 in all, and m023 to m027 and
m031 to m036 were killed by the small build. m035 shifts each term of the count of a
transfer's short events one place, so only counter 8 (short-string events) goes wrong.
It survived at first, because the matcher testbench did not check the counts that the
matcher sends to control. The testbench now adds up the short-event and candidate
counts and compares them with the events and candidates it received at the end of every
drain, and m035 is killed by the small build. The other 22 rows were last run in the CI
run of the previous release, in which every row then in the table was killed or proved
equivalent (29 killed, m017 and m021 proved, none waived, of 31).

Continuous integration
----------------------

``.ci/run`` installs the Debian and Python packages it uses and then runs five checks
side by side. ``test`` runs ``make test TEST_JOBS=4 UNIT_COVERAGE=1``, four targets at a
time with the unit tests instrumented. ``mutants``, ``elab``, ``lint`` and ``formal``
run at nice 5, because the top-level builds and tests of ``test`` are the longest path.
Once all five have ended, the coverage check runs ``make coverage-units-report`` on the
unit tests' data. Each check writes its own log under ``build/ci/``. The script prints
the logs in a fixed order, then the time of every check, and ends with the count of
checks passed and failed.

``make test-top`` builds both top-level models at once, and each build's shards start as
soon as its model is ready, so the small build's tests run while the large build still
compiles. The large build's tests are split four ways and the small build's two ways,
in shards of about equal processor time, each in its own process. ``TOP_SHARDS`` sets
one count for both builds. A test draws its traffic from the random stream that the
tests before it in its shard leave behind, so a failure is reproduced by running its
whole shard list, which ``dv/tb/run_top.sh`` prints. The script also prints each test's
wall time, longest first.

The testbench reports a missed performance target on a ``miss:`` line that names the
target (``stalls``, ``throughput``, ``latency`` or ``candidates``). Every other failure,
whether from the model comparison, an RTL assertion or a stream check, is an ``error:``
line, and a test cut off by the watchdog or its cycle limit ends with a ``stopped:``
line. An entry of ``dv/tests/known_failures.txt`` gives the build, the test, the target
it misses and the figures of its last run. The script counts a listed test as a known
failure only when it missed that target and printed no error, stop or miss of another
target. Any other failure of a listed test fails the run, as does a listed test that
passes. The script prints the error, stop and miss lines of every failed test.

Each formal task runs under the wall-clock limit given under Formal proofs, and a task
cut off by it fails the check.

Two measures keep the mutants short besides testing the small build first. Each
mutant's test runs on the build made just before it, because ``dv/mutants/run.sh``
passes ``-o <target>-build`` to make, and the Verilator builds share compiled testbench
and runtime objects through ccache. The cache lives in ``build/ccache``.

Known gaps
----------

- The top-level test ``verdict_fifo_full`` does not fill the verdict FIFO. Ingress takes
  514 frames in both builds in ``make test-top`` at seed 1, too few for 512 verdicts to wait, so the point is
  hit only by the egress testbench.
- ``c_flow_read_waits_slot`` is hit only in the small build, and the wrap of the flow
  manager's victim search past the clock hand only in the small build.
- No top-level test can reach ``c_counter_snapshot_carry`` in reasonable time, as
  described under Cover points. Only the control testbench hits it.
- ``FLOW_EN`` has no exact packet boundary, so ``control_under_traffic`` changes it only
  while no inspected packet is in flight. A change of ``FLOW_EN`` with inspected packets
  inside is not compared with the model.
- The progress proof covers egress only. The bound from the first ingress beat to the
  last egress beat is measured by ``latency_64`` for one case and is not proved.
- The exclusions name line ranges, so an edit of ``thr_ram_1p.sv`` or
  ``thr_ram_1r1w.sv`` above ``pick_plan`` needs the ranges moved with it.
- A top-level test draws its traffic from the random stream that the tests before it in
  its shard leave behind, and it may find the tables already loaded. The seed printed
  for a test therefore reproduces a failure only with the whole shard list, which
  depends on the timing table in ``dv/tb/run_top.sh``.
- Internal counters are checked against the model only by lower bounds (confirmed
  events, candidates). ``perf_bloom_rate`` compares each candidate with the model's
  window hits, but the specification does not make the counter exact, so the counter
  itself is not compared for equality.
- The flow manager testbench zeroes bytes 44 to 55 (the tail hit vector and its stamp)
  before it compares a context image. Only the top-level context image check compares
  them.
- ``make coverage`` and ``make soak`` have not been run on this release's RTL. The
  figures under Coverage, except the unit-test figures of this release's CI check, are
  of the RTL before the correlator sizing change. ``make gate`` passed on the small build
  of the release before this one.
- The line rate of a one-byte short table depends on how its rules are placed in the
  scoreboard banks. ``perf_short_bytes_tables`` measures the table builder's placement
  of a few random tables and two with crowded rule IDs at seed 1, and the correlator
  testbench's sweep measures more, so a table beyond those can still fall below one
  beat a cycle within the bank limit of the specification. The correlator testbench's
  known misses are listed in ``dv/correlator/known_misses.txt`` for seed 1 only.
- The correlator testbench counts an assertion failure as a failed check and carries on,
  so that one fault does not hide the later tests. The other benches stop at the first
  assertion failure.
- The event filter's drop of string IDs at or above ``BLOOM_STRINGS`` cannot be shown
  in simulation. Its read of the done bit for such an ID, which lies outside the done
  bits, already suppresses the event, and a deliberate fault that removed the drop
  passed ``make test-correlator``.
- ``c_short_transfer_one_group`` can be hit only in the small build, because a
  transfer holds at most one event of each short entry and a group has four entries.
