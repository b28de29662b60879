Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and saw
only the requirements and the plan. Each finding below came with a concrete failing
case, was checked against the plan and led to a change in it. A second review of the
plan added the cases in the second table. The last column names the test or run that
covers each finding, or says that it has not landed yet.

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
       reads. The second review widened buckets to four entries.
     - Verifier testbench (``make test-verifier``): every offset hits with unique
       prefixes and groups of two and four, 24.1 cycles per beat. Not yet measured at
       the top level.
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
     - Not covered yet. The top-level swap under 512-flow traffic is not written.
   * - 11. 64 one-byte short strings and random 1,514-byte frames. Each string was
       walked at every hit.
     - Throughput
     - Every string has one lower bound, and only its first occurrence at or after it is
       walked.
     - Correlator testbench (``make test-correlator``): full tables at 7.32 cycles per
       8-beat frame, and the all-one-byte table at 16.2, listed as a known issue.
   * - 12. 4,096 rules of four strings need more rule-list words than the plan had.
     - Capacity
     - The rule list has 8,192 words (2,048 in the small build).
     - ``make test-tables`` (word count of the worst spread) and the correlator
       testbench's full-table load at the worst spread that fits.
   * - 13. Small-build Bloom tables are under the macro threshold and would become flops.
     - Area
     - Bloom tables map to macros in both builds.
     - The Bloom RAM instances force macro mapping (two fakeram7_64x21 per table in
       the small build). ``make synth`` of the small matcher has not finished, so the
       macro count is not confirmed.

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
     - Correlator testbench: full tables on 256-byte frames at 7.32 cycles per 8 beats.
       The top-level figure is not measured yet.
   * - C. Payload of all 'A' with nested strings of 4, 5, 8, 9, 16 and 17 bytes. Each
       candidate confirms two strings, and the event filter took only four a cycle.
     - Throughput
     - Buckets hold four entries, and the filter takes every confirmed event of every
       lane each cycle (16 large, 8 small).
     - Verifier testbench: nested groups of 4, 5, 8, 9, 16 and 17 'A's at 24.1 cycles
       per beat, and the correlator testbench with every offset hitting.
   * - D. A keep-alive (length 0, seq one before next) or a repeated FIN matched no row
       of the sequence table, and a default row could clear a tail a string depended on.
     - Missed alert
     - Row 6 of the sequence table: length 0 before next carries nothing, changes
       nothing and sets no flag.
     - Top-level ``rules_basic`` case ``flow_segments``, flow manager scenario
       ``keep-alive``, ``make test-model``.
   * - E. Five strings with the prefix "/cgi-bin" in the 8-byte class, or one content at
       five offsets. Two buckets could hold only four.
     - Missed alert
     - Four-entry buckets in chains of up to eight buckets, so a prefix group holds up to
       32 strings. A longer chain sets ``ERR_STATUS.TABLE_CHAIN``.
     - ``make test-tables``, the verifier testbench (groups of one to five and longer)
       and top-level ``rules_basic`` case ``flow_nested``.
   * - F. Small build, a swap, and a 64-byte string that starts 60 bytes before the next
       segment. Two lookup cycles of 16 offsets missed the oldest tail windows.
     - Missed alert
     - The rebuild takes ceil(48 / beat bytes) cycles, two large and three small.
     - Matcher testbench test ``swaps``. A swap at every tail start position is not
       written yet.
   * - G. Found by the pipeline Murphi model. A hits and pins entry 0, a short packet B
       on index 2 misses and evicts entry 1, and in the same cycle C on index 1, one
       cycle behind B, compares and hits entry 1, which now belongs to index 2.
     - Wrong context
     - The second lookup cycle forwards its allocation to the first, so C becomes a
       miss (Flow context protocol, sections Cache entries and Counterexamples).
     - ``make model`` (the planted fault without the bypass is caught) and the flow
       manager scenario ``full cache, a miss evicting the entry that the packet right
       behind it hit``.
