Design review
=============

The architecture was reviewed before its RTL was written, and a second review added
the cases in the second table. Each finding came with a concrete failing case. The
Fix column gives what changed in the specification or the RTL, or why nothing did, and
the last column names the test or run that covers the finding, or says that none does.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 34 10 30 26

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1. Flow F, a UDP packet, then flow F again, all 64 bytes back to back. The second
       F segment restores its tail before the first one's tail write lands, so a string
       across the two segments is missed, or stale bytes complete a false match.
     - Missed or false alert
     - The matcher keeps its pending tail writes tagged by cache entry and forwards the
       youngest match at restore.
     - Top-level ``rules_basic`` case ``flow_segments`` (F, G, F interleaving), the
       matcher testbench (``make test-matcher``, tests ``tails`` and ``tails, many
       entries``) and the Murphi pipeline model (``make model``).
   * - 2. Two segments of one flow two cycles apart, on a hit or behind one outstanding
       fill. Resolve classifies the second against the old next sequence number.
     - Missed alert, wrong flag
     - Resolve reads key, valid and next sequence number through a same-entry bypass
       from the packets ahead of it.
     - Flow manager testbench (``make test-flow``, scenarios ``back to back on a hit``
       and ``back to back behind a fill``), top-level ``rules_basic`` case
       ``flow_segments``, and the Murphi pipeline model.
   * - 3. A 40-byte string whose prefix ends segment P1, an empty or 10-byte P2, and the
       end in P3. P2 rebuilt the tail hit vector from its own hits and lost the bit.
     - Missed alert
     - The new vector is the old one shifted by the payload length, ORed with the
       packet's own hits.
     - Top-level ``rules_basic`` case ``flow_segments`` (a 64-byte string across four
       short segments, pure ACKs between parts of a string).
   * - 4. Small build, a 64-byte string whose prefix window ends at the last byte of a
       beat. The builder waited two beats and carried only 48 bytes.
     - Missed alert
     - The candidate builder waits until byte start + 63 has arrived or the packet has
       ended, two beats in the large build and three in the small one.
     - Top-level ``rules_basic`` case ``flow_straddle`` (64-byte strings at 32
       alignments in both builds).
   * - 5. Strings sharing a prefix and a payload of all 'A'. Every candidate walked a
       chain, 192 store reads per beat against four per cycle.
     - Throughput
     - Signature entries sit in buckets read in one access, and the budget counts store
       reads. The second review widened buckets to four entries, and the signature store
       review to the five entries that they hold now.
     - Verifier testbench (``make test-verifier``): every offset hits with unique
       prefixes and groups of two and four, 24.09 (large) and 24.05 (small) cycles per beat. Top-level
       ``perf_all_hits`` (groups of four) and ``perf_all_hits_chain`` (groups that span
       eight buckets, a known failure).
   * - 6. P1, P2, a retransmission of P1, then P4. The retransmission wrote its own tail,
       which P4 was forwarded. A MAC-error segment and its clean retransmission fail the
       same way.
     - Missed or false alert
     - One commit point per packet at its end record. Only a packet that advances its
       context writes or forwards its tail.
     - Top-level ``rules_basic`` case ``flow_sequence``, flow manager testbench
       scenario ``review 6 retransmission``, ``make test-model``.
   * - 7. A swap between P0 and P1 of one flow, a 5-byte P1 and a 64-byte string of the
       new generation from P0 to P2. P1 stamped an unchecked vector with the new
       generation.
     - Missed alert
     - A stale vector is rebuilt from the packet's own tables before use, then shifted.
     - Top-level ``swap_straddle`` and the matcher testbench test ``swaps`` (stale and
       trusted vectors).
   * - 8. A pure ACK with seq equal to next matched both the in-order row and the
       retransmission row.
     - False flag, missed alert
     - The first matching row decides, a retransmission needs a length above 0, and an
       in-order empty segment changes nothing.
     - Top-level ``rules_basic`` case ``flow_segments``, flags checked on every packet.
   * - 9. A 16-bit generation number in an idle context comes round after 65,536 swaps.
     - Missed alert, rare
     - The generation number is 32 bits.
     - No test can reach 2^32 swaps. The reasoning is in the specification, section
       Generations.
   * - 10. A swap under 64-byte traffic of 512 flows turned 58 candidates loose at every
       flow's next packet.
     - Throughput, transient
     - On a generation mismatch the matcher looks up the tail windows in the new tables
       in extra cycles.
     - Top-level ``swap_all_flows``: held ingress cycles after a swap under 512 (128)
       flows, checked against ceil(48 / beat bytes) cycles a flow.
   * - 11. 64 one-byte short strings and random 1,514-byte frames. Each string was
       walked at every hit.
     - Throughput
     - Every string has one lower bound, and only its first occurrence at or after it is
       walked.
     - Correlator testbench (``make test-correlator``) and top-level
       ``perf_full_tables`` and ``perf_short_bytes``, which runs the all-one-byte table
       at 1.000 beats per cycle in both builds (``make test-top``, seed 1).
   * - 12. 4,096 rules of four strings need more rule-list words than the first table
       layout had.
     - Capacity
     - The rule list has 8,192 words (2,048 in the small build).
     - ``make test-tables`` (word count of the worst spread) and the correlator
       testbench's full-table load at the worst spread that fits.
   * - 13. Small-build Bloom tables are under the macro threshold and would become flops.
     - Area
     - Bloom tables map to macros in both builds.
     - ``make synth`` of the small matcher, which maps its 384 Bloom table copies to
       768 fakeram7_64x21 macros, two a copy.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 34 10 30 26

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A. A 9,000-byte frame and then 64-byte frames at full rate. The jumbo's credit
       came back only with its last egress beat, so the 63 other credits ran out and
       ingress stalled for about 190 cycles.
     - Throughput
     - The credit returns when the verdict enters the verdict FIFO, which holds 512
       verdicts, and the packet buffer holds at most 512 packets.
     - Top-level ``jumbo_then_small``.
   * - B. Full tables and 256-byte random frames. About 11 one-byte strings hit each
       packet and need about 17 rule-list words in eight cycles.
     - Throughput
     - The walker must cover the shortest packets, so it takes several short-string
       rule-list words per cycle with banking to match.
     - The correlator testbench (``make test-correlator``) takes 7.03 cycles per
       256-byte packet of eight beats with full tables in the large build. Top-level
       ``perf_full_tables`` (``make test-top``, seed 1) runs 256-byte frames at 1.000
       beats per cycle in both builds.
   * - C. Payload of all 'A' with nested strings of 4, 5, 8, 9, 16 and 17 bytes. Each
       candidate confirms two strings, and the event filter took only four a cycle.
     - Throughput
     - Buckets hold several entries (five in the current design), and the filter takes
       every confirmed event of every lane each cycle, five slots a lane (20 large, 10
       small).
     - The verifier testbench (``make test-verifier``) runs nested groups of 4, 5, 8, 9,
       16 and 17 'A's at 24.09 (large) and 24.05 (small) cycles per beat. The correlator testbench runs with every offset hitting.
   * - D. A keep-alive (length 0, seq one before next) or a repeated FIN matched no row
       of the sequence table, and a default row could clear a tail a string depended on.
     - Missed alert
     - In row 6 of the sequence table, a segment of length 0 before next carries
       nothing, changes nothing and sets no flag.
     - Top-level ``rules_basic`` case ``flow_segments``, flow manager scenario
       ``keep-alive``, ``make test-model``.
   * - E. Five strings with the prefix "/cgi-bin" in the 8-byte class, or one content at
       five offsets. Two buckets could hold only four.
     - Missed alert
     - Chains of up to eight buckets, four entries each when the case was found and
       five now, so a prefix group holds up to 40 strings. A longer chain sets
       ``ERR_STATUS.TABLE_CHAIN``.
     - ``make test-tables``, the verifier testbench (groups of one to five and longer)
       and top-level ``rules_basic`` case ``flow_nested``.
   * - F. Small build, a swap, and a 64-byte string that starts 60 bytes before the next
       segment. Two lookup cycles of 16 offsets missed the oldest tail windows.
     - Missed alert
     - The rebuild takes ceil(48 / beat bytes) cycles, two large and three small.
     - Matcher testbench test ``swaps`` and top-level ``swap_tail_positions`` (a swap
       between two segments at every tail start from -63 to -1, a string of each Bloom
       class).
   * - G. Found by the pipeline Murphi model. A hits and pins entry 0, a short packet B
       on index 2 misses and evicts entry 1, and in the same cycle C on index 1, one
       cycle behind B, compares and hits entry 1, which now belongs to index 2.
     - Wrong context
     - The second lookup cycle forwards its allocation to the first, so C becomes a
       miss (Flow context protocol, sections Cache entries and Counterexamples).
     - ``make model``, which runs the committed pipeline model with the bypass, and the
       flow manager scenario ``full cache, a miss evicting the entry that the packet right
       behind it hit``.

Signature store review
----------------------

The signature store was cut from 512 (128) buckets of four entries to 256 (64) buckets
of five, 1.25 entries per string, and each slice of store macros got its own registered
copy of the access. This change was reviewed in the same way. Findings are numbered V1
to V3.

.. list-table::
   :header-rows: 1
   :widths: 34 10 30 26

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1. A class of 1,024 strings in prefix groups of three, or of six, or 600 strings
       in groups of six beside singletons. A bucket of five holds only one whole group
       of three, and a group of six took two empty buckets, so at most 768 strings fit.
     - Capacity, legal tables refused
     - The last bucket of a long group can be any unlinked bucket with room. Where no
       displacement places a group whole, it is split along a chain of buckets that
       each hold at least one member, and a bucket that ends a group at its eighth step
       never gets a link.
     - ``make test-tables``: full classes in groups of 2, 3, 4, 5, 6, 7, 9 and 17, and
       600 and 700 strings (150 and 175 in the small build) in groups of six and seven
       beside singletons.
   * - V2. All-'A' payload with the nested class-1 strings of 8 to 12 bytes. Every
       bucket read confirms five strings, the verified beat has four event slots per
       lane, and every dispatch beat takes two merge cycles, 48 cycles per beat.
     - Throughput, below 4% of line rate
     - The confirmed-event beat has five event slots per lane (20 large, 10 small),
       and the correlator's event filter takes all of them in one cycle (review finding
       R1 below). An earlier fix that split the beat only when a lane confirmed all
       five left the case at 48 cycles per beat.
     - Verifier testbench, ``nested groups of five``, checked against 27 cycles per
       beat (24.09 large, 24.05 small in ``make test-verifier``), and top-level
       ``perf_all_hits_nested``.
   * - V3. All-'A' payload and a class-2 prefix group of 32 strings. Every class-2
       candidate walks the group's seven buckets. A queue beat leaves only when every
       lane has taken its candidate, so each dispatch beat costs its slowest lane, 168
       cycles per beat in the large build and 120 in the small one (``make
       test-verifier``).
     - Throughput, below 4% of line rate
     - None in the design, and the case stays a known issue. The specification gives
       the cost of a chain and says that the every-offset target is met only for prefix
       groups that sit whole in one bucket. Dropping candidates of a group that is done
       for the packet would need an architecture change.
     - Verifier testbench, ``class-2 group of 32``, checked against the cost of its
       slowest lanes.

Rule correlator review
----------------------

The walker was widened so that a short table of one-byte strings runs at line rate. It
was given eight expanders, 16 rule-list banks and 32 rule-table and scoreboard banks in
four column groups, with a registered issue stage and registered copies of every table
write. This change was reviewed in the same way. Findings are numbered C1 to C4. The
current sizes are those of R9 in Correlator sizing review below, 16 (eight) expanders
on 32 (16) rule-list banks.

.. list-table::
   :header-rows: 1
   :widths: 34 10 30 26

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1. The first entry of packet P+1 reaches a scoreboard bank right behind the
       marker of P and reads the score of a rule that P fired or half satisfied, in the
       cycle in which the marker clears the live bits.
     - Missed or false alert
     - None needed. The live bit is tested in the last stage, one cycle after the
       marker has cleared it, and the same marker invalidates the forwarding register.
     - Correlator testbench, ``back-to-back packets on the same rules`` (a one-slot rule
       fired in 30 packets in a row, and packets holding one string each of a two-slot
       rule in turn).
   * - C2. Short table of 64 one-byte strings and 512-byte frames, 3.4 short events a
       cycle. Four short expanders took at most 3.1 a cycle.
     - Throughput
     - Short events go to any of the 16 (eight) expanders, and Bloom-class events to the
       Bloom expanders left free.
     - Correlator testbench, one-byte short table at 512 bytes.
   * - C3. 4,096 one-slot rules spread over the 64 one-byte strings, 16 words a list.
       A 128-byte frame needs 291 rule-list words in four cycles.
     - Throughput
     - None in the design. The specification states that the throughput targets assume
       the rule lists of full tables (3.27 pairs a string on average). Results stay
       exact for any table.
     - Not measured. The worst-spread table of the correlator testbench checks
       correctness only.
   * - C4. Full tables with classes that match the traffic. Single-slot rules on
       one-byte strings fire 1.5 times a cycle at 128 and 256 bytes, against one match
       record a cycle.
     - Throughput
     - None in the design, because the match stream carries one record a cycle. The
       specification states that the targets hold while fewer than one rule fires per
       cycle on average.
     - Not measured.

Header classifier review
------------------------

The classifier was changed to take a header record at most every second cycle. It
compares the source fields in one step and the destination fields in the next with one
compare bank, gives each class one address and one range selection, and answers table
reads from a RAM copy of each table. This change was reviewed in the same way. Findings
are numbered H1 to H5.

.. list-table::
   :header-rows: 1
   :widths: 34 10 30 26

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1. Class 7 is written in shadow bank Y, then a swap makes Y active. A read of
       shadow entry 7 from a single RAM copy returns the value written to Y, not the one
       held in X.
     - Wrong read-back
     - None needed. The RAM copy is addressed by bank and entry, and a read uses the
       shadow bank.
     - Classifier testbench, read-back of both banks after loading each.
   * - H2. Reset in mid-traffic, then a table read. Flops that are reset would disagree
       with the RAM copy.
     - Wrong read-back
     - None needed. Table flops are not reset, like the RAM copy, so both keep their
       contents across a reset, as the specification states for every table.
     - Classifier testbench, read-back after reset.
   * - H3. Class-vector FIFO at 63 of 64 with the correlator stalled and two records in
       the fixed pipeline. The second push would be lost.
     - Missed and false alerts
     - None needed. Ready needs a credit, and the credits count the FIFO and every
       record in the pipeline. An assertion checks that a push always finds room.
     - Classifier testbench, backpressure phases; assertion ``a_fifo_no_overflow``.
   * - H4. Back-to-back 64-byte frames after a stall that left N records in the parser's
       header queue. Records and frames both arrive at one per two cycles, so the queue
       never drains and every later class vector is 2N cycles late.
     - Latency after a stall
     - None. The flow context manager takes header records at the same rate, so the
       backlog was already there before this change. The verdict of each packet still
       follows its frame, and throughput is unchanged.
     - Not measured at the top level.
   * - H5. Reset asserted while ready follows only the accept of the previous cycle, so
       ready is high in reset.
     - Port rule
     - None needed. Ready is low while reset is asserted, and an assertion checks it.
     - Classifier testbench, reset phases; assertion on the reset outputs.

Closure code review
-------------------

A review of the code and figures of the closure work found the cases below. Findings
are numbered R1 to R7.

.. list-table::
   :header-rows: 1
   :widths: 34 10 30 26

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1. Every offset hits and each hit window leads into five nested strings in one
       bucket. One read confirms five strings, but the lane had four event slots, so
       every dispatch beat took two merge cycles, 48 cycles per beat.
     - Throughput, below 4% of line rate
     - Five event slots per lane from the lane through the merge and the correlator's
       event filter.
     - Verifier testbench, ``nested groups of five`` (24.09 and 24.05 cycles per beat in
       ``make test-verifier``, at most 27), and top-level ``perf_all_hits_nested``
       (4.61% of line rate in both builds, ``make test-top``, seed 1).
   * - R2. The specification stated the every-offset target only for prefix groups that
       sit in one bucket, which narrows the requirement.
     - Target rewritten
     - The Performance section states the target as required. The cost of a chain is
       given in the Verifier tables section as the cost of prefix entry with five-entry
       buckets.
     - Top-level ``perf_all_hits_chain``, a listed known failure.
   * - R3. ``thr_verifier_hash`` formed each partial hash with a conditional XOR per bit
       in a loop, which the shorter ABC script maps as a chain of about 60 stages. It was
       the worst path of the whole small build (-539.6 ps).
     - Timing
     - Each hash bit is the parity of the input bits ANDed with one seed column. The
       byte compare of the verifier and the filter's same-beat and done-bit updates were
       flattened the same way.
     - ``make synth`` of ``thr_verifier_hash`` with the shorter script, -1,015.5 ps
       before and +1,063.0 ps after (small build), and the verifier units.
   * - R4. A swap, then an in-order segment of length 0 without FIN. The context came
       back with its tail hit vector stamped with the new generation although the
       sequence table says nothing changes.
     - Stale vector after a swap
     - Such a segment does not commit. The Context layout section now defines every
       bit of the vector, its stamp and the tail bytes outside the valid length, and the
       context image check compares all of them against the model under the stamped
       generation's tables.
     - Top-level ``random_long``, ``swap_tail_positions`` (with a pure ACK after a swap
       on every flow), ``random_soak``, and the model's own test.
   * - R5. The measured results mixed runs on three versions of the RTL.
     - Figures not of the release
     - Every figure of a release is measured on that release's RTL.
     - Not yet met. The README's Synthesis section holds the large parser, classifier,
       flow manager and egress and the whole small build from earlier runs, and the
       control layouts are of the RTL before
       the 19-word table bus. ``make coverage`` and ``make soak`` have not been run on
       this release's RTL.
   * - R6. A layout run longer than three hours is ended.
     - Runs lost
     - Units are laid out whole where their cells fit about three hours, and the large
       units as their largest repeated submodule.
     - ``make pnr``, in the README's Layout section, which lists the runs that finished
       and those that did not.
   * - R7. ``make coverage`` had never run to its end.
     - Coverage not measured
     - The instrumented top levels are built one at a time.
     - ``make coverage``, in the README's Known issues and in Verification, section
       Coverage.

Review of the closure changes
-----------------------------

Packing the matcher's short events four to a transfer with the end marker on the last
one, five event slots per verifier lane, and the rule that an empty in-order segment
does not commit were reviewed in the same way before their RTL was written. Findings are
numbered S1 to S3, E1, E2 and T1.

.. list-table::
   :header-rows: 1
   :widths: 34 10 30 26

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1. Large build, short table of 64 one-byte strings, back-to-back 192-byte frames
       of random payload. A packet has 26.7 short events, so even with any four events a
       transfer it needs 7.05 transfers for six beats, and ingress runs at about 0.85
       beats per cycle.
     - Throughput
     - Fixed by R9 in Correlator sizing review. The large build carries eight short
       events a transfer, and the small build keeps four.
     - Top-level ``perf_short_bytes``, 1.000 beats per cycle at every frame length in
       both builds (``make test-top``, seed 1), and ``perf_full_tables``.
   * - S2. The S1 traffic needs 7.8 rule-list words a cycle. Eight expanders on 16
       rule-list banks at random list pointers reach about 6.5.
     - Throughput
     - Fixed by R9 in Correlator sizing review, with eight short and eight Bloom
       expanders on 32 rule-list banks in the large build.
     - Correlator testbench, one-byte short table (cycles per packet) and the same
       table in full transfers, 9.80 rule-list words per cycle sustained at 512-byte
       frames in the large build (``make test-correlator``).
   * - S3. Four events of one entry group in one transfer would need four writes into
       one lane queue of the correlator if the queues were indexed by group.
     - Lost events
     - None needed. The correlator's short queue stages each transfer and writes its
       events into consecutive lane queues from a rotating pointer only when every lane
       queue has room.
     - Matcher testbench and top-level ``perf_short_bytes``.
   * - E1. Every offset starts its own prefix group in each class, with four or five
       nested strings each. About 2,650 distinct strings are confirmed in a 256-byte
       frame, and their rule lists need 4,640 words, about 72 cycles per beat at eight
       words a cycle.
     - Throughput, below 4% of line rate
     - None beyond the walk of R9, and it stays a listed known failure. The banks do not
       decide it. In the large build a 256-byte frame confirms 2,828 strings, whose lists
       need 5,399 rule-list words and 10,218 scoreboard updates, at most 169 words and
       346 updates on one bank, while the packet takes 1,060.5 cycles. That is exactly
       three cycles per event on each of the eight Bloom expanders (353.5 events each).
       No single bound explains the 128 and 1,500-byte figures, and in the small build
       the 256 and 1,500-byte figures match the verifier's 24 cycles per beat.
     - Top-level ``review_all_hits_distinct`` (``make test-top``, seed 1): 0.82%, 2.50%
       and 3.39% of line rate on 256, 128 and 1,500-byte frames in the large build, and
       4.59%, 2.81% and 4.47% in the small one, which misses at 128 bytes.
   * - E2. Repeated 'a' bytes and a class-1 string of eight 'a' with LO 0, named by one
       slot with window [8, 100]. Four lanes confirm it in one cycle with ends 7 to 10.
       The event is e = 7, so no rule fires, but an end of 8 passed on would fire it.
     - False alert
     - None needed in the filter, which keeps only the lowest end position of a string
       within a beat. The test written for this case found that the candidate builder
       sent the windows of the tail hit vector after the first beat's own windows, and
       let a lane run ahead of the others, so a later occurrence reached the filter
       first. The builder now sends every class's candidates in rising start position,
       and an assertion checks it.
     - Top-level ``review_same_cycle_duplicates``, matcher testbench ``tail order`` and
       the start-order check on every packet.
   * - T1. A swap, then only pure ACKs on a flow. Each one carries its tail, finds the
       old stamp and rebuilds the vector, and does not commit, so the next one rebuilds
       again. 66-byte ACKs on 512 flows would run at about 3 beats per 5 cycles, and a
       64-byte ACK in the small build would leave after about 51 cycles.
     - Throughput and latency after a swap
     - An in-order segment of length 0 carries no tail, so it raises no candidate and
       does not rebuild the vector. A FIN without payload commits only next, and bytes
       44 to 127 keep the stamp, bits and tail it read. The matcher also drops the
       vector candidates of any packet without payload bytes.
     - Top-level ``review_pure_acks_after_swap`` (``make test-top``, seed 1, 1.000 beats
       per cycle, 41 and 45 cycles, FINs without payload checked) and ``review_fin_after_swap``, matcher
       testbench ``empty segments after a swap`` and flow testbench
       ``test_empty_after_swap``.

Closure findings
----------------

The cases below were found during the closure work by the layout runs, the top-level
test of control writes under traffic and synthesis, not by a review. Findings are
numbered L1 to L6 (layout), K1 and K2 (control) and T2 (timing).

.. list-table::
   :header-rows: 1
   :widths: 34 10 30 26

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1. A unit laid out alone, with a RAM macro input pin driven from one of its
       input ports. The SDC takes the minimum input delay from the ideal clock edge,
       while the macro's clock arrives after the clock tree's insertion delay, so the
       pin fails hold after clock tree synthesis. ``syn/macro_inputs.py`` finds 1,424
       macro input pins of the small egress unit fed only from its ports. In its layout
       run 1,770 write-data pins of the packet buffer's macros failed hold, down to
       -301.8 ps, and the resizer ran out of hold buffers.
     - Layout fails on hold
     - The egress and the parser write their RAMs only from staged flops, with a direct
       path when the queue is empty, so the latency is unchanged. ``make pnr`` runs
       ``syn/macro_inputs.py`` after synthesis and stops a run in which a macro input
       hangs on an input port.
     - The macro input check of ``make pnr``, top-level ``latency_64`` (43 and 47
       cycles in ``make test-top``, seed 1), the egress proof ``egress-order_ram`` and the egress and parser
       testbenches.
   * - L2. The flow manager laid out alone. Its tail and context arrays take their write
       and read controls from input ports, 782 macro input pins in the small build.
     - Unit cannot be laid out
     - None yet, and it is listed in the README. The layout runs represent the flow
       manager by its lookup block (``flow_lookup``), which has no macros.
     - Not covered. The macro input check of ``make pnr`` stops a run of the whole
       unit.
   * - L3. The small egress after detailed routing. Paths from the packet buffer's write
       pointer into the write address of its RAM, which the hold repair on global-route
       parasitics had cleared, came out at -22.0 ps at BC, against the RAMs' 50 ps hold.
     - Hold fails after routing
     - Units with RAM macros repair hold after global routing to a 30 ps margin
       (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``). The control units keep none.
     - Not met. ``make pnr`` of the small egress with the margin left -4.4 ps at BC on
       four write-data pins of the same RAM, whose leaf clock buffer adds 95 ps.
   * - L4. The small verifier store after global routing. The clock tree reaches the 85
       RAM clock pins through leaf buffers on long wires around the macros, and 2,417
       RAM write pins fail hold by up to 227.5 ps, which would take over 13,000 hold
       buffers. A tree with the default buffer distance gives -211.4 ps.
     - Block cannot be laid out
     - None yet. The macro clock tree must be built so that the RAM clock pins meet
       the flops that write them, for example with buffers placed in the macro
       channels or with the write registers clocked from the RAM's own leaf buffer.
     - Not covered. ``make pnr`` of the small ``verifier_store`` fails.
   * - L5. The classifier and the matcher in the flow's synthesis. Yosys infers their
       arrays of flops as memories above the flow's 4,096-bit limit (6,656 bits in the
       small classifier, 30,720 in the large one and 8,064 in the small matcher), and
       synthesis stops before mapping.
     - Unit cannot be laid out
     - None yet. Such an array must either map to the RAM wrapper or be kept as flops
       with a synthesis attribute, without raising the limit.
     - Not covered. ``make pnr`` of either unit stops in synthesis.
   * - L6. The whole rule correlator. Its short-event input (``i_short`` and
       ``i_short_valid``) reaches 208 RAM input pins in the small build.
     - Unit cannot be laid out
     - The correlator stages each short-event transfer in flops before it writes the
       events into its lane queues. The layout runs represent the correlator by its
       rule group (``correlator_rules_block``).
     - ``syn/macro_inputs.py`` on the correlator netlists of ``make synth`` finds no
       RAM input pin fed from a port in either build. No layout run of the whole
       correlator is reported.
   * - K1. A ``CTRL`` write that changes ``INSPECT_EN``, with a packet whose first beat
       is accepted in the cycle of the write response. The new value applied to that
       packet, which the specification gives the old value, as for a table swap.
     - Wrong enable on one packet
     - The control unit presents ``CTRL`` to the other units one cycle after the
       response.
     - Top-level ``control_under_traffic``, the control testbench's ``ctrl_timing`` and
       the assertions ``a_ctrl_old_in_response``, ``a_ctrl_new_after_response``,
       ``a_ctrl_changes_after_response`` and ``a_start_sees_old_ctrl``.
   * - K2. ``FLOW_EN`` is cleared, the context region is cleared, and ``FLOW_EN`` is set
       again without a reset. Clearing ``FLOW_EN`` neither writes back nor drops cached
       contexts, so flow tracking resumes on stale cached contexts and later writes
       them over the cleared memory. ``FLOW_EN`` also has no exact packet boundary.
     - Stale contexts
     - Specified in the Control section of the interface specification. A change takes
       effect at one packet within a stated window, and starting again from empty
       contexts needs a reset. An exact boundary would need the parser to capture
       ``FLOW_EN`` with ``INSPECT_EN`` in the header record.
     - Top-level ``control_under_traffic``, which changes ``FLOW_EN`` only while no
       inspected packet is in flight.
   * - T2. Large build. The correlator handed the event filter's events to its
       expanders after counting the open ports in a ripple over all 20 ports
       (-286.9 ps in ``make synth``).
     - Timing
     - A capped parallel count of the open ports, with the same behaviour. The
       correlator testbench and the top-level tests compare the correlator's output
       with the model.
     - ``make synth`` of the large correlator (+211.5 ps) and the correlator
       testbench.

Port timing of laid-out blocks
------------------------------

A block laid out on its own sees the clock tree's insertion delay at every sink, while
the SDC measures its port delays from the ideal clock edge. The first plan for this gave
the port delays a virtual clock whose latency was set after clock tree synthesis to the
mean latency of the port-connected sinks. A review of that plan, before it was built,
found the cases below. The layout flow now times each port from the clock pins of its own
sinks (``syn/pnr_ports.tcl``), as the Layout section of the README describes. Both
control units have passed ``make pnr`` with it, at both corners with their port sinks
reported. No unit with RAM macros has passed yet, so for RAM-fed ports the last column
names the check that will show each fix.

.. list-table::
   :header-rows: 1
   :widths: 34 10 30 26

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1. The latency written into the SDC is measured from the run itself, so no run
       can fail on it, and it moves with every clock tree setting.
     - Budget fitted to the result
     - No measured figure enters the SDC. Each port's delays are referenced to a clock
       pin of its own sinks, so the static timing uses that pin's arrival at every
       corner. The latency range of the port sinks is printed and handed to
       integration.
     - ``make pnr`` (``pnr: port sinks`` in the summary).
   * - P2. A mean of 530 ps with sinks from 317 to 740 ps (``make pnr``, small
       ``verifier_store``, at WC before the port references). A capture flop at 740 ps
       leaves 210 ps of hold unmodelled, and one at 317 ps leaves 213 ps of setup
       unmodelled.
     - Hidden hold and setup
     - An input is referenced to its earliest-clocked sink and an output to its
       latest-clocked source, and the maximum delay of a port grows by the latency
       spread of its own sinks.
     - ``make pnr``, routed timing at WC and BC.
   * - P3. The slow-corner latency is reused at the fast corner, where the tree is
       faster, which gives input hold up to about 340 ps of false margin.
     - Hidden hold at BC
     - The reference pin's arrival is computed by the timer at each corner.
     - ``make pnr``, routed hold at BC.
   * - P4. The latency is taken before the repairs after clock tree synthesis and before
       routing, which move the sink latencies.
     - Stale budget
     - The routed timing picks the references again on the routed tree and fails the
       run if a port with sinks has no reference.
     - ``syn/pnr_sta.tcl`` (``pnr: port references missing``).
   * - P5. The sink set is ill-defined. A port with only combinational paths to outputs
       has no sink, the reset reaches every control flop, and a wide register weighs
       more than a RAM macro in a mean.
     - Undefined or skewed figure
     - The range uses minimum and maximum, not a mean. Ports without sinks keep the
       ideal edge and are counted. The reset is synchronous and is timed like any
       other input.
     - ``make pnr`` (count of ports without sinks). The combinational in-to-out paths
       are listed in ``port_paths.txt`` of each run (P7).
   * - P6. Each side of a port may use 1,653 ps inside its unit, so two abutted units
       can use 3,306 ps against a 2,353 ps period unless one side registers the port.
     - Budget incoherent at integration
     - Listed, not yet fixed. ``syn/macro_inputs.py --ports`` names each output with
       logic after its last flop, buffers and inverters included, and ``make pnr``
       writes the list of every run. Read against the wiring of ``rtl/thr_top.sv``,
       each listed output that feeds another unit meets logic before the first flop on
       that side too. The one unit input written straight into a RAM, the verifier's
       ``i_cand``, comes from the matcher's registered ``o_cand``.

       The parser drives ``o_header`` with its two valids into the classifier and the
       flow context manager, ``o_end`` and ``o_end_valid`` into the flow context
       manager, ``o_frame_valid`` into egress and ``o_payload_valid`` into the payload
       queue. Its ``o_pkt_start_valid`` and ``o_pkt_start_bank`` reach control from
       ``i_s_axis_tvalid`` and from control's own ``o_gen``.

       The flow context manager drives ``o_header_ready`` and ``o_end_ready`` into the
       parser, ``o_desc``, ``o_desc_valid``, ``o_tail_read_ready``,
       ``o_tail_rsp_valid`` and ``o_tail_write_ready`` into the matcher, and both AXI
       error flags into control. In the large build its ``o_tail_rsp`` leaves through
       the read mux of its RAM tiles as well.

       The rule correlator drives ``o_verdict`` and ``o_verdict_valid`` into egress,
       whose ``o_credit_return`` carries ``i_verdict_valid`` on into the parser, so
       that path crosses three blocks. Its ``o_verified_ready`` takes the verifier's
       ``o_verified_valid`` back into the verifier. It also drives ``o_class_ready``
       into the classifier, ``o_short_ready`` into the matcher, and ``o_table_ack``
       and ``o_table_rdata`` into control through the OR of the table answers in
       ``thr_top``.

       Egress drives ``o_frame_ready`` and ``o_credit_return`` into the parser,
       ``o_verdict_ready`` into the correlator, and ``o_pkt_leave_valid`` and
       ``o_leave_bytes``, both from ``i_m_axis_tready``, into control. Control drives
       ``o_table_req_valid`` into the four table owners. The verifier drives
       ``o_cand_ready`` into the matcher. A buffer alone follows the register on
       ``o_leave_verdict[60]``, ``o_gen[32]`` and ``o_table_req[633:632]``.

       The flow's synthesis stops on the classifier and the matcher, so their side is
       read from the RTL. The classifier gates ``o_header_ready``, ``o_class_valid``,
       ``o_table_ack`` and ``o_table_rdata`` with the reset and reads ``o_class_vec``
       through its FIFO. The matcher decodes ``o_desc_ready``, ``o_payload_ready`` and
       its tail read and tail write requests from queue state and ORs three table
       answers. The payload queue in ``thr_top`` adds logic of its own between the
       parser and the matcher.
     - ``syn/macro_inputs.py --ports`` on the netlists of the flow's synthesis,
       compared with ``rtl/thr_top.sv`` by hand. No run fails on these paths, and the
       SDC budgets still assume registered ports.
   * - P7. Integration needs the latency window at each corner, the port delays, the
       combinational in-to-out paths and the reset timing.
     - Incomplete hand-off
     - The README states the latency range of the port sinks as the budget. The port
       delays are those of ``syn/thr_top.sdc``. ``make pnr`` writes the in-to-out
       paths and the outputs not driven by a flop to ``port_paths.txt`` of each run
       and prints both counts. The lists are taken from the netlist before placement,
       so they leave out the port buffers and any restructuring of the layout flow.
       The interface specification, section Combinational port paths, gives them for
       the units whose synthesis finishes in the flow. Most in-to-out paths start at
       ``i_rst_n``, and the reset timing is handed over only as the 700 ps input budget
       of the SDC.
     - Partly covered, by ``syn/macro_inputs.py --ports`` on the netlists of the flow's
       synthesis. No ``make pnr`` run has written ``port_paths.txt`` yet. The classifier
       and the matcher stop in the flow's synthesis on its memory limit and have no
       list.

Correlator sizing review
------------------------

A code review of the rule correlator found two sizing faults, R8 and R9. The fix carries
each string's bounds and rule list with its events, from the signature entry or the
short entry, removes the string table, and sizes the short-event transfer and the
rule-list walk for each build. The changed specification was reviewed before its RTL was
written, and the findings are G1 to G7.

.. list-table::
   :header-rows: 1
   :widths: 34 10 30 26

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - R8. The event filter takes up to 20 (10) events a cycle and read each one's bounds
       from its own copy of the 6,272-word (1,568) bounds table, and each of the eight
       expanders held its own copy of the string table. In the large build that was 980
       of the correlator's 1,464 fakeregfile_128x64 macros for the bounds alone.
     - Area
     - A signature entry holds its string's bounds and rule list (W17, W18), a short
       entry its rule list (W2), and every event carries them from the lane or the
       short comparator. The string table is gone, and every correlator table is held
       once per bank.
     - ``make synth`` of the correlator for the macro counts (README, section
       Synthesis). The verifier testbench compares every event on its ID, end,
       pointer, count, ``LO`` and ``HI``, the correlator testbench sends bounds that
       differ between the banks across swaps, and top-level ``review_carried_bounds``,
       ``table_access``, ``register_header`` and ``generation`` check the fields of
       both banks.
   * - R9. The large build takes twice the bytes of the small one a beat, but both had
       four short events a transfer and eight expanders on 16 rule-list banks, so a
       one-byte short table held the large build at 0.734 and 0.918 beats per cycle.
     - Throughput
     - Eight short events a transfer and eight short and eight Bloom expanders on 32
       rule-list banks in the large build. The small build keeps four, four and four on
       16 banks. The matcher's short queue lets a beat's events join the newest queued
       transfer of their packet, and the rule group tags lane entries by packet, so
       each scoreboard bank moves to the next packet on its own. Demand and capacity are
       in the interface specification, section Performance.
     - Top-level ``perf_short_bytes``, 1.000 beats per cycle at every frame length in
       both builds (``make test-top``, seed 1). The matcher testbench's one-byte short
       table, 1.000 at 128 to 512-byte frames in both builds, and the correlator
       testbench's one-byte short table, also in full transfers. With the random table
       of seed 5 the correlator testbench ran at the limit of its busiest scoreboard
       bank, 4.06 cycles per packet at 128-byte frames of four beats, so the rate at
       128 bytes depends on how a table spreads its rule IDs over the banks
       (Verification, section Known gaps).
   * - G1. Small build, a signature entry written with string ID 1,029. With the string
       table gone, no width was defined for the ID, so it could read back as 5 and load
       as string 5, or as 1,029 and load nothing.
     - Specification gap
     - The ID is stored with the string ID width of the build (12 or 10 bits).
     - Top-level ``table_access``, and the verifier testbench, which writes random words
       into signature entries of every class in both banks and reads them back.
   * - G2. A class-0 bucket whose only valid entry holds ID 3,100 links to a bucket that
       holds string 50. If an entry that loads nothing were treated as invalid, the
       lane would stop at the first bucket and miss string 50.
     - Missed alert
     - An entry that loads nothing still counts as valid for the link rule, and never
       confirms.
     - Verifier testbench, entries outside their class's ranges in chain head buckets
       with the strings behind them still found (cover point
       ``c_link_past_entries_outside_class``).
   * - G3. A class-1 entry holding ID 100 (a class-0 ID) with length 9 would be
       confirmed by the lane with its own bounds and list, although string 100 cannot
       be a class-1 string.
     - Specification gap
     - An entry loads its string only when the ID and the length both lie in its
       class's ranges. The duplicate rule covers one store and bank.
     - Verifier testbench, entries outside their class's ranges (cover point
       ``c_entry_outside_class_equal``), top-level ``register_header`` and
       ``generation`` (a class-1 entry with a short ID, whose rule never fires), model
       self-test.
   * - G4. A list with pointer 2,040 and count 16 in the small build. Whether words 0
       to 7 follow word 2,047 was not stated, and a rule named only there fires under
       one reading.
     - Specification gap
     - Word *i* of a list is at (pointer + *i*) modulo the rule-list size, and a count
       of 0 is an empty list.
     - Correlator testbench (a list that wraps and lists of count 0), model and
       table-builder self-tests.
   * - G5. The demand recomputed from the stated tables is 4.45 short events, 7.9 words
       and 14.6 updates a cycle (large) and 0.56, 0.99 and 1.82 (small), with 1.78 words
       a list. The plan had 4.5, 7.8 and 1.75, and 0.5 in the small build, which 128-byte
       frames already exceed.
     - Budget
     - The Performance table gives the recomputed figures.
     - Correlator testbench, one-byte short table in full transfers: 9.80 rule-list
       words and 16.11 scoreboard updates per cycle sustained at 512-byte frames in the
       large build (``make test-correlator``).
   * - G6. The plan left the capacity to be measured and the large scoreboard at 32 or
       64 banks, so a test written from the specification had nothing to check.
     - Specification gap
     - The specification gives the structural capacity and the bank counts, and the
       README gives the sustained rate from the correlator testbench.
     - Correlator testbench, which prints the sustained rate and its capacity figures
       without checking them.
   * - G7. The combinational port path lists name ``o_table_req[601:600]`` and 139 bits
       of the correlator's ``o_table_rdata``, which fit the netlists before the
       19-word table bus.
     - Stale figure
     - The control unit's list was taken again by ``make pnr`` of both builds, with the
       same counts and the table request bits at 633:632. The rule correlator's of both
       builds and the small verifier's were taken again from the netlists of ``make
       synth``. The large verifier has no list.
     - ``make pnr`` of the control unit (``port_paths.txt``), ``syn/macro_inputs.py
       --ports`` on the ``make synth`` netlists of the correlators and the small
       verifier.

Reset, bank load and input hold
-------------------------------

The cases below were found by a review of the released RTL and constraints, not by a
review of a plan. Findings are numbered N1 to N4. N3 changed the structure of the rule
correlator, and that change was reviewed before its RTL was written, with findings B1 to
B3.

.. list-table::
   :header-rows: 1
   :widths: 34 10 30 26

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1. A one-cycle reset while the rule-list walker pushes entries. The registered
       count of entries arriving at each scoreboard bank had no reset, so it kept the
       entries of the reset cycle and added them to the first packet's bank totals. The
       bank waited for entries that never came, no verdict was queued and ingress
       stopped once 64 packets were inside. A reset of two cycles hid it, because the
       walker is idle in the second one.
     - Hang
     - The count is reset. Every register without a reset in the RTL was read, and each
       one left so is data read only under a valid that is reset.
     - Top-level ``reset_one_cycle`` (ten one-cycle resets in traffic per build) and
       ``reset_power_up``, and the correlator testbench's one-cycle reset rounds and
       first reset, which all fail with ``a_load_total`` on the RTL before the fix.
   * - N2. A one-cycle reset after a ``CTRL`` write, and a one-cycle reset at power-up.
       Two properties compared values sampled before the reset with values after it,
       because ``disable iff`` covers only the cycles in which reset is low, and failed
       although the logic was right.
     - False assertion
     - Properties that sample earlier cycles are held off until every sampled cycle
       lies after reset.
     - Top-level ``reset_one_cycle`` and ``reset_power_up``, and the control test's
       ``power_up`` and ``reset_mid_traffic``, which fail on the properties before the
       fix. The classifier testbench's first reset is one cycle from random state.
   * - N3. A one-byte short table whose 207 (rule, slot) pairs put 19 on one of the 32
       scoreboard banks, 256-byte frames. The bank took an update every cycle, entries
       for it at the lane heads blocked the other banks of its column group, and ingress
       ran at 0.953 beats per cycle over 2,000 beats.
     - Throughput
     - The large build has 64 scoreboard banks, 16 per column group. The small build
       keeps 32. The specification states the limit of 13 pairs a bank.
     - Top-level ``perf_short_bytes_tables`` (eight tables in the large build, four in
       the small one, every frame length). Rule IDs that crowd one residue still
       crowd one bank under this fix, and the placement of rules (P1 to P9) removed
       that dependence.
   * - N4. ``syn/thr_top.sdc`` gave the minimum input delay as the slow corner's 70 ps
       clock-to-output, and ``make pnr`` used it at the fast corner too, where the flop
       gives 34 to 37 ps. Every input-to-register hold check at BC was credited with
       about 36 ps.
     - Hidden hold at BC
     - The minimum input delay is 33 ps, the fast corner's, at both corners.
     - ``make pnr`` of every unit laid out in this release, at both corners.

.. list-table:: Review of the 64-bank scoreboard
   :header-rows: 1
   :widths: 34 10 30 26

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1. 192-byte frames on a one-byte short table bring 6.9 short events a beat on
       average, and a beat with nine or more needs a second transfer of eight, so the
       correlator testbench's event stream gives 0.91 to 0.94 beats per cycle at 128 to
       256 bytes whatever the banks.
     - Throughput
     - None in the correlator. The matcher's short queue lets a beat's events join the
       newest queued transfer of their packet, so a burst waits there. The correlator
       testbench reports its own rate from full transfers.
     - Top-level ``perf_short_bytes`` and ``perf_short_bytes_tables``, both at every
       frame length.
   * - B2. Random rule IDs put more than 13 one-byte pairs on one of 64 banks in about
       one full table in 2,500 (8 of 20,000 tables drawn as full tables), and 15 pairs
       need 1.11 updates a cycle at 192-byte frames.
     - Throughput
     - The specification states the limit of 13 pairs a bank, and rules are now placed
       in banks by load (P1 to P9), so a full table's rule IDs no longer decide it.
     - The correlator testbench's sweep and its run with one bank at the limit, and
       top-level ``perf_short_bytes_tables`` with crowded rule IDs.
   * - B3. The plan's cost figures counted 1,024 finished flags instead of 512 and
       described each old bank as two rows of four macros instead of two rows of two.
     - Figures only
     - Corrected before the RTL was written.
     - ``make synth`` of the correlator (README, section Synthesis).

Review of rule placement
------------------------

N3 left one-byte line rate to the rule IDs, because the scoreboard bank was fixed by the
rule ID, and IDs that share a residue crowd one bank whatever the bank count. The rule
table was therefore made a table of entries that the rule compiler fills, each holding
the rule ID it reports, so that the compiler places rules by bank load. That change was
reviewed before its RTL was written, from the requirements and the changed plan alone.
Findings are numbered P1 to P9.

.. list-table::
   :header-rows: 1
   :widths: 34 10 30 26

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1. A table with the average of 3.27 pairs a string that puts 900 of its pairs
       on the 64 one-byte strings averages 14.1 a bank, so no placement keeps every
       bank within 13. The greedy placement guarantees 13 only up to 643 one-byte
       pairs, and the plan left the small build's limit and the order of tied rules
       open.
     - Throughput
     - The specification gives the condition (643 pairs, small build 739, none above
       832), the small build's limit of 26 pairs and the order of tied rules
       (ascending rule ID). A table beyond the limit runs below line rate by
       backpressure and loses no update.
     - ``make test-tables`` (the builder against an independent greedy and the bound),
       top-level ``perf_short_bytes_tables`` (bound checked on every table, 19 pairs
       forced into one bank with exact verdicts).
   * - P2. At 13 pairs a bank needs 5.77 updates on average in the six cycles of a
       192-byte frame, and a binomial count exceeds six in a third of the frames, so 13
       holds only if the queues ahead of the bank absorb the excess.
     - Throughput
     - The limit is the one the RTL meets with its own queues. The correlator testbench
       loads one bank with 13 (small build 26) one-byte pairs and requires it to keep
       pace with the short events at 160 to 208-byte frames. With every transfer full
       the large build's loaded bank runs 1.058 to 1.167 beats per cycle there, 1.058 at
       192 bytes. The placed one-byte table of the targets holds at most 7 (small build
       5) pairs a bank.
     - ``make test-correlator``, "line rate, one scoreboard bank at 13 one-byte pairs".
   * - P3. The plan gave 207 pairs and a bound of 8. 64 strings at 3.27 pairs are 209
       pairs, and the bound is 7 (small build 52 pairs and 5).
     - Figures only
     - Corrected before the RTL was written.
     - ``make test-tables``.
   * - P4. Entries 5 and 70 both hold rule ID 9 and both fire. The plan left the
       records and verdict unspecified, although the datapath gives two records, a
       count of 2 and 9 twice among the three lowest.
     - Unspecified
     - Each fired entry is one fired rule, so such an ID is reported and counted once
       for each entry.
     - Top-level ``rules_placed`` (one ID in two banks and in one bank), the model
       test, and the cover point ``c_verdict_rule_repeated``.
   * - P5. The bank that reports a rule now follows its entry, so the order of a
       packet's records depends on the placement.
     - Unspecified
     - None. The order of records within a packet was already free, and the testbench
       compares a packet's records as a multiset.
     - Top-level ``swap_traffic``, whose last rounds load the same rules in three
       placements.
   * - P6. 256 rules where string s is named by rules s, s + 64, s + 128 and s + 192.
       Placing by load alone puts all four in bank s, one column, so every one-byte list
       takes four words instead of one.
     - Throughput and list size
     - Among the banks of least load, the builder prefers the column that holds the
       fewest entries of the rule's strings.
     - ``make test-tables``, the 256-rule case (one word a list) and list words
       against the shortest the placement allows on every table.
   * - P7. A column field of 1,024 in column 1 names entry 4,097, and the W0 bits above
       the rule ID had no stated behaviour.
     - Unspecified
     - The column field is the entry number shifted right by two, [12:3] (small build
       [10:3]). Higher bits and the W0 bits above the ID are not stored and read as
       zero.
     - Top-level ``table_access`` (W0 of all ones reads back the model's readable
       bits).
   * - P8. A swap while a crowded bank still holds the updates of an old packet, then
       a write that changes an old entry's rule ID before the entry fires.
     - None
     - None. ``GEN_STATUS.PENDING`` refuses every table command until every packet of
       the old generation has left egress, which is after its verdict and records.
     - Top-level ``generation`` and ``swap_traffic``.
   * - P9. The rule ID widens the entry from 125 to 137 bits (small build 133), so each
       bank's rule table takes three macros instead of two, 64 (small build 32) more.
       One table of entry to rule ID would take about 13.
     - Cost
     - Kept in the banks, because one table would need its own table port and a lookup
       ahead of the three-lowest compare in the verdict builder, with no new path
       between units in the chosen design.
     - ``make synth`` of the rule group block (README, section Blocks of the large
       units).
