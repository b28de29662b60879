Theremin-DPI interface specification
====================================

Theremin-DPI inspects one Ethernet receive stream at one beat per clock. Every frame
that enters on the ingress stream leaves on the egress stream unchanged and in order,
with a 64-bit verdict on its last beat. A second stream lists every rule that fired.
Tables are loaded through an AXI4-Lite register slave into a shadow bank and take
effect at a generation swap. Flow contexts live in external memory behind an AXI4
master.

The block has one clock (``i_clk``, 425 MHz in the reference flow) and one
synchronous active-low reset (``i_rst_n``).

Builds
------

Both builds come from the same source. The small build is selected with the macro
``THR_SMALL``, which changes only the constants in ``thr_pkg``.

.. list-table::
   :header-rows: 1

   * - Constant
     - Large
     - Small
   * - Beat width (bytes, ``BEAT_BYTES``)
     - 32
     - 16
   * - Short-string entries (``SHORT_ENTRIES``)
     - 64
     - 16
   * - Strings per Bloom class (``CLASS_STRINGS``)
     - 1,024
     - 256
   * - Bloom hash width (``BLOOM_HASH_W``), bits per hash table
     - 13, 8,192
     - 11, 2,048
   * - Strings in all (``STRINGS``), string ID width
     - 3,136, 12
     - 784, 10
   * - Header classes, address entries, port ranges
     - 256, 64, 64
     - 64, 16, 16
   * - Rules (``RULES``), rule-list words
     - 4,096, 8,192
     - 1,024, 2,048
   * - Signature buckets per class (``BUCKETS``)
     - 256
     - 64
   * - Flow contexts, index width (``FLOW_INDEX_W``)
     - 65,536, 16
     - 16,384, 14
   * - Cache entries, read slots (``READ_SLOTS``, also the ID range)
     - 512, 64
     - 128, 32
   * - Verifier lanes
     - 4
     - 2

Both builds admit 64 packets between the first ingress beat and the verdict, hold
1,024 beats in the packet buffer and 256 beats in the payload queue.

Ports
-----

Every AXI channel follows the AXI4 and AXI4-Stream handshake rules: a transfer takes
place in a cycle in which valid and ready are both high, and a source never drops
valid or changes its payload before the transfer.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - ``i_clk``
     - 1
     - in
     - Clock
   * - ``i_rst_n``
     - 1
     - in
     - Synchronous reset, active low
   * - ``i_s_axis_tvalid``, ``o_s_axis_tready``
     - 1, 1
     - in, out
     - Ingress handshake
   * - ``i_s_axis_tdata``
     - 8 x ``BEAT_BYTES``
     - in
     - Ingress bytes, byte *i* of the beat in bits 8i+7:8i
   * - ``i_s_axis_tkeep``
     - ``BEAT_BYTES``
     - in
     - Ingress byte enables
   * - ``i_s_axis_tlast``
     - 1
     - in
     - Last beat of a frame
   * - ``i_s_axis_tuser``
     - 1
     - in
     - MAC error flag of this beat
   * - ``o_m_axis_tvalid``, ``i_m_axis_tready``
     - 1, 1
     - out, in
     - Egress handshake
   * - ``o_m_axis_tdata``, ``o_m_axis_tkeep``, ``o_m_axis_tlast``
     - as ingress
     - out
     - Egress beat
   * - ``o_m_axis_tuser``
     - 65
     - out
     - Bit 0 is the MAC error flag of this beat, bits 64:1 hold the verdict on the last
       beat and are zero on every other beat
   * - ``o_match_axis_tvalid``, ``i_match_axis_tready``
     - 1, 1
     - out, in
     - Match stream handshake
   * - ``o_match_axis_tdata``
     - 32
     - out
     - Match record
   * - ``o_match_axis_tlast``
     - 1
     - out
     - Always high, every record is a packet of its own
   * - ``o_m_axi_aw*``, ``o_m_axi_w*``, ``i_m_axi_b*``
     - see below
     - 
     - Context write channels (``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
       ``wdata``, ``wstrb``, ``wlast``, ``bid``, ``bresp``)
   * - ``o_m_axi_ar*``, ``i_m_axi_r*``
     - see below
     - 
     - Context read channels (``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``,
       ``rid``, ``rdata``, ``rresp``, ``rlast``)
   * - ``i_s_axil_*``, ``o_s_axil_*``
     - see below
     - 
     - Register slave (``awaddr``, ``wdata``, ``wstrb``, ``bresp``, ``araddr``, ``rdata``,
       ``rresp``)

The context master has 64-bit addresses, 256-bit data and an ID width of
log2(``READ_SLOTS``) bits. The register slave has 16-bit byte addresses and 32-bit
data.

Ingress frames
--------------

A frame is a sequence of beats ending with ``tlast``. Every beat but the last carries
``BEAT_BYTES`` bytes with every ``tkeep`` bit set. The last beat carries 1 to
``BEAT_BYTES`` bytes, with its ``tkeep`` bits set from lane 0 upward. The frame length is
the number of bytes so delivered. It starts with the destination MAC address and holds
no FCS. Frames of 1 to 9,216 bytes are supported. A frame counts as having a MAC error
when ``tuser`` is set on any of its beats.

Egress frames
-------------

Each frame leaves in the order in which it arrived, with the same number of beats, the
same ``tkeep`` on every beat and the same bytes in every lane whose ``tkeep`` bit is set.
Lanes whose ``tkeep`` bit is clear are zero. ``tuser[0]`` of each egress beat repeats
``tuser`` of the matching ingress beat. ``tuser[64:1]`` of the last beat holds the
verdict. Every frame leaves with exactly one verdict.

Verdict
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 12:0
     - ``RULE_COUNT``
     - Number of rules that fired for this packet
   * - 24:13
     - ``RULE_ID0``
     - Lowest rule ID that fired, zero if none
   * - 36:25
     - ``RULE_ID1``
     - Second lowest rule ID, zero if fewer than two fired
   * - 48:37
     - ``RULE_ID2``
     - Third lowest rule ID, zero if fewer than three fired
   * - 49
     - ``OVERFLOW``
     - More than three rules fired
   * - 50
     - ``NOT_INSPECTED``
     - The payload was not searched
   * - 51
     - ``UNSUPPORTED``
     - EtherType, IP version or L4 protocol not handled
   * - 52
     - ``FRAGMENT``
     - IPv4 fragment, first or not
   * - 53
     - ``LENGTH_ERROR``
     - Header lengths inconsistent
   * - 54
     - ``TRUNCATED``
     - The frame ends before the headers or before the IP length
   * - 55
     - ``MAC_ERROR``
     - ``tuser`` was set on a beat of the frame
   * - 56
     - ``NEW_FLOW``
     - The flow context was created by this packet
   * - 57
     - ``GAP``
     - The sequence number was ahead of the expected one
   * - 58
     - ``RETRANSMISSION``
     - The segment repeats bytes already seen
   * - 59
     - ``CONTEXT_ERROR``
     - The context read returned an error
   * - 60
     - ``GEN``
     - Bit 0 of the generation number the packet was stamped with
   * - 63:61
     - reserved
     - Zero

Match records
^^^^^^^^^^^^^

Each fired rule produces one record on the match stream.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - Packet number
   * - 27:16
     - Rule ID
   * - 31:28
     - Zero

The packet number counts frames at ingress from zero after reset and wraps at 65,536.
All records of a packet leave before any record of a later packet. Their order within a
packet is free. The match stream and the egress stream are independent, and a record
can leave before or after its packet. Backpressure on the match stream holds only the
rule correlator, and through it, once its queues fill, ingress. No record is dropped.

Parsing
-------

The parser reads the headers of every frame and decides whether its payload is
searched. Offsets below are byte offsets from the start of the frame.

#. Ethernet II. The EtherType is at offset 12. While it is 0x8100 or 0x88A8 and fewer
   than two tags have been skipped, the parser skips four bytes and reads the next
   EtherType. A third tag is unsupported.
#. EtherType 0x0800 is IPv4 and 0x86DD is IPv6. Any other EtherType is unsupported.
#. IPv4. A version other than 4 is unsupported. IHL below 5, or a total length below
   IHL x 4, is a length error. The IP end is the IP offset plus the total length. A
   fragment offset other than zero makes a non-first fragment, which is flagged
   ``FRAGMENT`` and not searched. A non-first fragment is not checked for its protocol,
   and the parser reads nothing beyond its IP header. MF set with offset zero makes a
   first fragment, which is flagged ``FRAGMENT`` and parsed on. A protocol other than 6
   (TCP) or 17 (UDP) is unsupported. Options are skipped.
#. IPv6. A version other than 6 is unsupported. A next header other than 6 or 17 is
   unsupported, which covers every extension header. The IP end is the IP offset plus
   40 plus the payload length.
#. TCP. An IP payload below 20 bytes, a data offset below 5, or a data offset x 4 above
   the IP payload is a length error. UDP. An IP payload below 8 bytes is a length
   error. The UDP length field is not checked.
#. The payload runs from the end of the L4 header to the IP end or the end of the frame,
   whichever comes first. Ethernet padding beyond the IP end is never searched.

The parser reads header bytes in the following order, decides on the fields of each
group once the whole group is present and stops at the first decision that ends the
parse: the EtherType at each tag level, byte 0 of the IP header (version), bytes 0 to 3
of an IPv4 header and then, unless IHL or the total length is in error, the whole
IHL x 4 bytes, or the 40 bytes of an IPv6 header, then the IP payload length, then for
TCP byte 12 of its header and the whole data offset x 4 bytes, or for UDP 8 bytes. A
frame ends inside its headers when it ends before a byte that the parser reads.

A frame is ``TRUNCATED`` when it ends inside its headers, or when it ends before the IP
end. A frame that ends inside its headers is not searched.
One that ends after its L4 header but before the IP end is searched over the bytes
present.

A packet is ``NOT_INSPECTED`` when any of these holds: ``CTRL.INSPECT_EN`` was clear
or no generation was valid when its first beat was accepted, it is unsupported, it has
a length error, it is a non-first fragment, or it ends inside its headers. Its payload
is empty, no string can match and no rule fires, but it travels the whole path in order
and leaves with its verdict. Flags are independent bits, and a packet can carry several
(for example ``UNSUPPORTED`` with ``TRUNCATED`` and ``MAC_ERROR``).

Header fields
^^^^^^^^^^^^^

The header classifier and the flow manager see these fields of each packet.

.. list-table::
   :header-rows: 1

   * - Field
     - Valid when
     - Value
   * - IP valid
     - 
     - The whole IPv4 header (IHL x 4 bytes, options included) or IPv6 header is in the
       frame with the right version, and for IPv4 IHL is 5 or more. A total-length
       error leaves IP valid
   * - Family
     - IP valid
     - IPv4 or IPv6
   * - Addresses
     - IP valid
     - 128-bit values. Address byte 0 (first on the wire) is bits 127:120. An IPv4
       address a.b.c.d is held as ::ffff:a.b.c.d
   * - Protocol
     - IP valid
     - IPv4 protocol or IPv6 next header
   * - L4 valid
     - 
     - IP valid, protocol TCP or UDP, not a non-first fragment, no length error, and the
       whole L4 header is in the frame
   * - Ports
     - L4 valid
     - Source and destination port
   * - TCP flags, sequence number
     - L4 valid and TCP
     - Byte 13 of the TCP header, bytes 4 to 7 of the TCP header
   * - Payload length
     - L4 valid
     - IP end minus the end of the L4 header

Header classes
--------------

Each packet receives a class vector of ``HDR_CLASSES`` bits, computed from the class,
address and port-range tables of its generation. Class *c* is set when its entry is
valid and every one of its conditions holds.

.. list-table::
   :header-rows: 1

   * - Condition
     - Holds when
   * - Family
     - ``FAMILY`` is 0 (any frame), or IP is valid and ``FAMILY`` is 1 for an IPv4
       packet, 2 for an IPv6 packet or 3 for either
   * - Protocol
     - ``PROTO_ANY`` is set, or IP is valid and the protocol equals ``PROTO``
   * - Source address
     - ``SRC_ADDR_ANY`` is set, or address entry ``SRC_ADDR`` matches the source
       address, inverted when ``SRC_ADDR_INV`` is set
   * - Destination address
     - The same with the ``DST_ADDR`` fields
   * - Source port
     - ``SRC_RANGE_ANY`` is set, or port range ``SRC_RANGE`` holds the source port,
       inverted when ``SRC_RANGE_INV`` is set
   * - Destination port
     - The same with the ``DST_RANGE`` fields
   * - TCP flags
     - ``FLAGS_MASK`` is zero, or L4 is valid, the packet is TCP and its flags ANDed
       with ``FLAGS_MASK`` equal ``FLAGS_VALUE``

An address entry matches when it is valid, IP is valid, the packet family equals the
entry family and the first P bits of the two 128-bit values agree, where P is the
prefix length plus 96 for IPv4 entries and the prefix length for IPv6 entries. Prefix
lengths above 32 (IPv4) or 128 (IPv6) count as 32 or 128. A port range holds a port
when L4 is valid and ``LOW`` <= port <= ``HIGH``. When IP or L4 is not valid, an entry
or range does not match, so an inverted one does.

Strings and rules
-----------------

Strings
^^^^^^^

A string is 1 to 64 bytes, compared exactly. Its ID decides where it is loaded.

.. list-table::
   :header-rows: 1

   * - String IDs (large build)
     - Length
     - Loaded into
   * - 0 to 1,023
     - 4 to 7
     - Bloom class 0 (4-byte window)
   * - 1,024 to 2,047
     - 8 to 15
     - Bloom class 1 (8-byte window)
   * - 2,048 to 3,071
     - 16 to 64
     - Bloom class 2 (16-byte window)
   * - 3,072 to 3,135
     - 1 to 3
     - Short comparator entry (ID - 3,072)

In the small build the ranges are 0 to 255, 256 to 511, 512 to 767 and 768 to 783.
Every string carries a lower bound ``LO`` and an upper bound ``HI`` on its end
position, and a rule list. A Bloom-class string keeps its bounds and the pointer and
word count of its rule list in its signature entry, and a short string keeps them in
its short entry.

A short string is loaded when its short entry has a length of 1 to 3. A Bloom-class
string is loaded when a valid signature entry holds it with a length inside its class's
range, the four Bloom bits of its first W bytes are set, and the entry lies in the
chain of buckets that the lane rule of the Verifier tables section walks from its
first bucket. Only loaded strings are searched for. An entry of the store of class *c*
loads its string only when the string ID lies in the ID range of class *c* and the
length in the length range of class *c*. Any other valid entry loads nothing, so it
never confirms an occurrence, but it still counts as a valid entry for the link rule of
the Verifier tables section.

The rule compiler gives every string ID at most one valid entry in the store of its
class in a bank. If two valid entries of one store and bank load the same ID, the rules
fired and the match records of the packets inspected under that bank are not specified,
and every frame still leaves unchanged, in order and with one verdict.

Search
^^^^^^

Positions count payload bytes of the packet from 0. A packet that carries a tail
(see Flow tracking) has the tail's *t* bytes in front of its payload at positions -t to
-1. Let *n* be the number of payload bytes present. An occurrence of string *s* ends at
position *e* when the bytes at positions e - len(s) + 1 to *e* equal the string, with
e - len(s) + 1 >= -t and 0 <= e <= n - 1.

For each packet and each loaded string *s*, the event of *s* is its first occurrence
with *e* >= ``LO``, and it exists only when that *e* <= ``HI``. A string has at most one
event per packet. An occurrence that lies wholly in the tail belongs to an earlier
packet and is not reported again.

Rules
^^^^^

A rule has up to four slots and one header class. The rule compiler can place each rule
in any entry of the rule table. The entry gives the valid bit, the slot mask, the class,
a window [``LO``, ``HI``] of end positions for each slot and the rule ID. The rule list
of string *s* (pointer and count in its signature or short entry) holds the (entry,
slot) pairs that name *s*. Slot *k* of entry *n* is satisfied when some string whose
list holds (*n*, *k*) has an event at a position *e* with ``LO`` <= e <= ``HI`` of the
slot. Entry *n* fires when it is valid, its slot mask is not empty, every slot of its
mask is satisfied and its class bit is set in the packet's class vector. An entry fires
at most once per packet, and each fired entry is one fired rule, reported with the rule
ID it holds.

The rule compiler gives every slot that names a string the string's lower bound as its
``LO`` and gives the string the highest ``HI`` of those slots. Content used at two
offsets is loaded as two strings, and every valid entry holds a rule ID of its own.
These are conventions of the compiler, not checks of the block, and the rule above
defines the result for any table. If two fired entries hold the same rule ID, the ID is
reported and counted once for each of them and can take two of the three lowest places.

The verdict holds the number of fired rules, the three lowest of their IDs and the
overflow bit. The match stream holds one record for each fired rule.

Flow tracking
-------------

Only TCP packets that are searched use a flow context, and only while ``CTRL.FLOW_EN``
is set. A first fragment never uses one. Other packets keep their place in order and
carry no tail.

Flow hash
^^^^^^^^^

The context index is the low ``FLOW_INDEX_W`` bits of CRC-32 over 37 bytes: the source
address (16 bytes, byte 0 first), the destination address (16 bytes), the source port
and the destination port (two bytes each, high byte first) and the protocol. The CRC is
the one of IEEE 802.3 (reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF, final
inversion), the same as zlib's ``crc32``. The tuple is directional, so the two
directions of a connection have their own contexts. The context lives at
``CTX_BASE`` + index x 128.

Context layout
^^^^^^^^^^^^^^

A context is 128 bytes, read and written as one burst of four 32-byte beats. Byte *j*
of beat *k* is at context byte 32k + j and in bits 8j+7:8j of the data bus. Integers
other than the ports are little-endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 15
     - Source address, byte 0 first
   * - 16 to 31
     - Destination address
   * - 32, 33
     - Source port, high byte first
   * - 34, 35
     - Destination port, high byte first
   * - 36
     - Protocol
   * - 37
     - Bit 0 valid, bit 1 IPv6
   * - 40 to 43
     - Next expected sequence number
   * - 44 to 47
     - Generation number of the tail hit vector
   * - 48 to 55
     - Tail hit vector, bits 57:0
   * - 56
     - Valid tail length, 0 to 63
   * - 64 to 126
     - Tail bytes. Byte 64 + i holds stream position i - 63, so the last payload byte is
       at byte 126
   * - 38, 39, 57 to 63, 127
     - Zero

After a reset, software clears the context region before it first sets ``CTRL.FLOW_EN``.
A context with the valid bit clear is empty.

With a valid tail length of L (byte 56), stream positions -L to -1 hold the last L bytes
of the flow's stream and bytes 64 to 126 - L are zero.

The tail hit vector records which Bloom windows of the tail hit, so that a string that
starts in the tail and ends in the next segment is found without hashing the tail again.
Vector bit b is bit b mod 8 of byte 48 + b / 8. Each bit stands for the W-byte window of
its class that starts at position s and covers positions s to s + W - 1, so every window
ends at position -1 or before.

.. list-table::
   :header-rows: 1

   * - Bits
     - Bloom class
     - W
     - Window start s
   * - 2:0
     - 0
     - 4
     - b - 6, that is -6 to -4
   * - 9:3
     - 1
     - 8
     - b - 17, that is -14 to -8
   * - 57:10
     - 2
     - 16
     - b - 73, that is -63 to -16
   * - 63:58
     - 
     - 
     - Zero

A bit is set when its window lies inside the valid tail (s >= -L) and all four Bloom bits
of the window are set, as defined in Matcher tables, in the Bloom tables and H3 seeds of
the generation named in bytes 44 to 47. Those are the contents of bank (generation mod 2)
while that generation was in force. Every other bit is zero, in particular the bit of a
window that starts before -L, whatever the tables hold. The vector therefore follows from
the tail bytes, L and the generation in bytes 44 to 47, and the generation always names
the tables that computed the vector.

Bytes 44 to 127 change only when a packet commits (Sequence classification), as follows.

.. list-table::
   :header-rows: 1

   * - Packet
     - Bytes 44 to 47
     - Tail (bytes 56 and 64 to 126)
   * - Created or restarted (rows 1, 2, 5 and 8)
     - Generation of the packet
     - The last min(63, length) payload bytes
   * - Continued with payload (row 4)
     - Generation of the packet
     - The last min(63, L + length) bytes of the old tail followed by the payload
   * - FIN without payload (row 4)
     - Unchanged
     - Unchanged
   * - Length 0 without FIN (row 4)
     - Unchanged, the packet does not commit
     - Unchanged
   * - RST (row 3)
     - Unchanged
     - Unchanged
   * - Rows 6 and 7, or ``MAC_ERROR`` or ``TRUNCATED`` set
     - Unchanged, the packet does not commit
     - Unchanged

An in-order segment of length 0 carries no tail, raises no Bloom candidate and does not
compute the vector again, even when the stamp names an older generation. When it commits (a FIN
without payload), bytes 44 to 127 keep the stamp, vector bits and tail they held, so the
stamp still names the generation whose tables computed the bits. No event is lost,
because every string that lies wholly in the stored tail was found in the segment that
carried it. A created or restarted segment of length 0 writes the packet's generation, an
empty tail and a zero vector, as the table says. The matcher also raises no tail-vector
candidate for a packet whose frame holds no payload bytes (a ``TRUNCATED`` segment whose
IP length claims payload), which never commits.

After a context read error the block does not write the index back until a packet
commits with row 1, and the image it then writes comes wholly from that packet. Until then
memory keeps the image it had. A write that ends with a write error is not repeated, so
the next read of the index returns what memory kept, normally the image of the last write
that succeeded.

Sequence classification
^^^^^^^^^^^^^^^^^^^^^^^

The length of a segment is its payload length. SYN and FIN each take one more sequence
number. Comparisons use serial-number arithmetic on 32 bits, so seq is ahead of next
when (seq - next) mod 2^32 is between 1 and 2^31 - 1 and before it when the difference
is 2^31 or more. The first row that applies decides.

.. list-table::
   :header-rows: 1

   * - Row
     - Case
     - Carry tail
     - Advances the context
     - Flag
   * - 1
     - Context read returned an error
     - no
     - yes, created from this packet
     - ``CONTEXT_ERROR``
   * - 2
     - Context not valid, key (family, addresses, ports, protocol) differs, or SYN set
     - no
     - yes, created from this packet
     - ``NEW_FLOW``
   * - 3
     - RST set
     - no
     - yes, invalidated
     - none
   * - 4
     - seq equal to next
     - yes, except at length 0
     - yes, continued, except at length 0 without FIN
     - none
   * - 5
     - seq ahead of next
     - no
     - yes, restarted at this packet
     - ``GAP``
   * - 6
     - length 0 and seq before next
     - no
     - no
     - none
   * - 7
     - length above 0 and seq + length at or before next
     - no
     - no
     - ``RETRANSMISSION``
   * - 8
     - seq before next and seq + length beyond it
     - no
     - yes, restarted at this packet
     - ``RETRANSMISSION``

Row 6 covers keep-alives and repeated FINs without data, which must not disturb a tail
that a string in flight depends on. An in-order segment of length 0 carries no tail. Without
FIN (a pure ACK) it does not commit, so its context stays as it was. With FIN it commits,
and only next changes.

A packet changes its context only at its end, and only when its row advances and the
frame has neither ``MAC_ERROR`` nor ``TRUNCATED``. Every field changes at that point
or none does. The new context is:

- Created or restarted: key and valid from the packet, next = seq + length + SYN + FIN,
  tail = the last min(63, length) payload bytes.
- Continued: next = next + length + FIN, tail = the last min(63, t + length) bytes of
  the old tail followed by the payload. At length 0 the tail, the tail hit vector and its
  generation are left as they were.
- Invalidated: valid bit clear, every other field unchanged.

A packet carries a tail only when its row says so, and then it is searched with the
tail of its context in front of its payload. Its flags appear in its verdict whether or
not it commits. Every packet is classified against the context as left by all earlier
packets of the same index, including packets still inside the block.

Two flows on one index share the context. The one that arrives takes it over with
``NEW_FLOW``, and the other one's next packet does the same.

Context memory
^^^^^^^^^^^^^^

Contexts are cached on chip. The cache is transparent. Every packet sees the result of
every earlier packet as though contexts were read and written in memory one packet
after another. The block reads a context with ``arlen`` 3, ``arsize`` 5 and
``arburst`` INCR, with an ``arid`` below ``READ_SLOTS``, and writes it back with the
same burst shape, ``awid`` 0 and every ``wstrb`` bit set. Read data of different IDs can
return in any order and interleave. A response other than OKAY on any beat of a read is
a read error, and one in ``bresp`` is a write error. The rules for a read of an index
whose write-back is not yet acknowledged are set in Flow context protocol, section
"Same-index read after write".

Tables
------

Every table has two banks. Software writes and reads only the shadow bank, through
indirect table access. Packets use the bank of their generation. Each table entry is
one to 19 data words (``TABLE_DATA0`` to ``TABLE_DATA18``, W0 to W18 below). Bits
not named in a format must be written as zero and read back as zero. Fields that name
an entry of another table (the address and range indexes of a class, the class of a
rule, the rule-list pointer and the entry field of a rule-list column) are stored with the
width of the table they name, and higher bits are dropped. The string ID of a signature
entry is stored with the string ID width of the Builds table (12 or 10 bits), and the
rule-list word count keeps all 13 bits.

.. list-table::
   :header-rows: 1

   * - ``TABLE_SEL``
     - Table
     - Entries (large, small)
   * - 0x01
     - Address
     - 64, 16
   * - 0x02
     - Port range
     - 64, 16
   * - 0x03
     - Class
     - 256, 64
   * - 0x10
     - H3 seeds
     - 896, 896
   * - 0x11
     - Short strings
     - 64, 16
   * - 0x20 + 4c + h
     - Bloom table of class *c*, hash *h*
     - 256, 64 words
   * - 0x30 + c
     - Displacement of class *c*
     - 256, 64
   * - 0x34 + c
     - Signature store of class *c*
     - 1,280, 320
   * - 0x38 + c
     - Bucket links of class *c*
     - 256, 64
   * - 0x41
     - Rule list
     - 8,192, 2,048
   * - 0x42
     - Rule table
     - 4,096, 1,024

Classifier tables
^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Table
     - Word
     - Bits and fields
   * - Address
     - W0 to W3
     - Address value, bits 31:0 in W0 up to bits 127:96 in W3
   * - Address
     - W4
     - [7:0] prefix length, [8] IPv6, [31] valid
   * - Port range
     - W0
     - [15:0] ``LOW``, [31:16] ``HIGH``
   * - Class
     - W0
     - [0] valid, [2:1] ``FAMILY``, [3] ``PROTO_ANY``, [15:8] ``PROTO``
   * - Class
     - W1
     - [7:0] ``SRC_ADDR``, [8] ``SRC_ADDR_ANY``, [9] ``SRC_ADDR_INV``, [23:16]
       ``DST_ADDR``, [24] ``DST_ADDR_ANY``, [25] ``DST_ADDR_INV``
   * - Class
     - W2
     - [7:0] ``SRC_RANGE``, [8] ``SRC_RANGE_ANY``, [9] ``SRC_RANGE_INV``, [23:16]
       ``DST_RANGE``, [24] ``DST_RANGE_ANY``, [25] ``DST_RANGE_INV``
   * - Class
     - W3
     - [7:0] ``FLAGS_VALUE``, [15:8] ``FLAGS_MASK``

Matcher tables
^^^^^^^^^^^^^^

Bloom class *c* has a window of W = 4, 8 or 16 bytes. Its four H3 hashes each take the
8W bits of a window (bit b of window byte j is input bit 8j + b) and give
``BLOOM_HASH_W`` bits. Hash *h* is the XOR of the seed rows *r* of class *c* for which
input bit *r* is set. The seed rows of class 0 are H3 entries 0 to 31, those of class 1
entries 32 to 95 and those of class 2 entries 96 to 223, and hash *h* adds 224 x h to
the entry index. A seed entry holds W0[``BLOOM_HASH_W``-1:0].

A string of a Bloom class is loaded by setting, in each of the four Bloom tables of its
class, the bit its hash selects for the window of its first W bytes. Hash value v
selects bit v mod 32 of word v / 32 of the table. A Bloom table entry is one 32-bit word
(W0), and a write updates every copy the block keeps of it.

.. list-table::
   :header-rows: 1

   * - Table
     - Word
     - Bits and fields
   * - Short strings
     - W0
     - [7:0] byte 0, [15:8] byte 1, [23:16] byte 2, [25:24] length (0 for an unused
       entry)
   * - Short strings
     - W1
     - [13:0] ``LO``, [29:16] ``HI``
   * - Short strings
     - W2
     - [12:0] rule-list pointer, [28:16] rule-list word count
   * - Bloom
     - W0
     - 32 table bits

Verifier tables
^^^^^^^^^^^^^^^

A candidate of class *c* is verified in a chain of buckets. Its first bucket is (H0 xor
``DISP[H1 mod BUCKETS]``) mod ``BUCKETS``, where H0 and H1 are hashes 0 and 1 of its
window. Each bucket holds five signature entries, and a signature entry index is bucket
x 5 + slot. A valid entry that loads its string (see Strings) confirms the string when
its bytes equal the packet bytes from the candidate's start, the whole string lies
within the bytes present and its end position is 0 or more. The lane then follows the
bucket's link when the link is valid and at least one valid entry of the bucket has the
candidate's window as its first W bytes. A chain holds at most eight buckets, and the
verifier does not follow a link out of the eighth bucket of a chain (see Errors). The
rule compiler places every string of a class with the same first W bytes in one chain,
in consecutive buckets from its first bucket, so a prefix group can hold up to 40
strings. A bucket can hold strings of several groups, and a chain can pass through
buckets that hold other groups' strings, as long as every bucket from the first one to
the last one that holds a string of the group holds at least one string of the group.

A lane reads the buckets of a chain one per cycle while their links are valid, up to
eight, before it knows whether the previous bucket held the window, and a read past a
bucket without the window confirms nothing. A candidate therefore costs its lane one
cycle for each bucket from its first bucket to the first bucket without a valid link.
This is the cost of prefix entry with five-entry buckets. A candidate whose prefix group
fills *b* buckets needs *b* reads, one for a group of up to five strings and eight for a
group of 40.

Every string that one read confirms reaches the rule correlator in the same cycle,
because the confirmed-event stream has five event slots per lane (20 in the large
build, 10 in the small one). The events of a packet leave the verifier in the order of
their candidates.

.. list-table::
   :header-rows: 1

   * - Table
     - Word
     - Bits and fields
   * - Displacement
     - W0
     - [``BUCKET_W``-1:0] displacement, where ``BUCKET_W`` is 8 (large) or 6 (small)
   * - Signature store
     - W0
     - [0] valid, [7:1] length, [27:16] string ID
   * - Signature store
     - W1 to W16
     - String bytes, byte 0 in W1[7:0]. Class 0 keeps bytes 0 to 6, class 1 bytes 0 to
       14, class 2 all 64. Bytes beyond the length are zero
   * - Signature store
     - W17
     - [12:0] rule-list pointer, [28:16] rule-list word count
   * - Signature store
     - W18
     - [13:0] ``LO``, [29:16] ``HI``
   * - Bucket links
     - W0
     - [``BUCKET_W``-1:0] next bucket, [31] valid

Correlator tables
^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Table
     - Word
     - Bits and fields
   * - Rule list
     - W0
     - [15:0] column 0, [31:16] column 1
   * - Rule list
     - W1
     - [15:0] column 2, [31:16] column 3
   * - Rule table
     - W0
     - [0] valid, [4:1] slot mask, [15:8] class, [27:16] rule ID (small build [25:16])
   * - Rule table
     - W1 to W4
     - Window of slot 0 to 3, [13:0] ``LO``, [29:16] ``HI``

A rule-list column holds [0] valid, [2:1] slot and [12:3] (small build [10:3]) the entry
number shifted right by two. Column *i* names entry (field x 4) + i, so a word names at
most one entry of each residue mod 4. Word *i* of the list of a string is the rule-list
word at (``pointer`` + *i*) mod 8,192 (2,048), for *i* from 0 to ``count`` - 1, so a
list can wrap past the last word, and a count of 0 is an empty list. An upper bound or
window end of 16,383 places no limit.

Registers
---------

All registers are 32 bits wide at 32-bit aligned byte addresses. ``wstrb`` is ignored
and every write is a full word. Bits not named read as zero. An access to an address
not listed, a write to a read-only register and a read of a write-only one answer SLVERR
and change nothing. The cycle of a read, in which its value is taken, is the cycle before
``o_s_axil_rvalid`` rises for it. It comes later than the address handshake when a write
goes first.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x54485231
     - Block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - [31:16] major, [15:0] minor
   * - 0x008
     - ``CONFIG``
     - RO
     - build
     - [7:0] beat bytes, [11:8] verifier lanes, [16] small build
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - [0] ``INSPECT_EN``, [1] ``FLOW_EN``
   * - 0x018
     - ``CTX_BASE_LO``
     - RW
     - 0
     - Context region address bits 31:7
   * - 0x01C
     - ``CTX_BASE_HI``
     - RW
     - 0
     - Context region address bits 63:32
   * - 0x020
     - ``GEN_CTRL``
     - WO
     - 
     - [0] ``SWAP``
   * - 0x024
     - ``GEN_STATUS``
     - RO
     - 0
     - [0] ``PENDING``, [1] ``VALID``
   * - 0x028
     - ``GEN_NUMBER``
     - RO
     - 0
     - Current generation number
   * - 0x030
     - ``ERR_STATUS``
     - RW1C
     - 0
     - [0] ``AXI_READ``, [1] ``AXI_WRITE``, [2] ``TABLE_CMD``, [3] ``SWAP``, [4]
       ``TABLE_CHAIN``
   * - 0x040
     - ``TABLE_SEL``
     - RW
     - 0
     - [7:0] table
   * - 0x044
     - ``TABLE_INDEX``
     - RW
     - 0
     - [15:0] entry
   * - 0x048
     - ``TABLE_CMD``
     - WO
     - 
     - 1 writes the entry, 2 reads it
   * - 0x04C
     - ``TABLE_STATUS``
     - RO
     - 0
     - [0] ``ERROR``, set when the last command was refused
   * - 0x080 to 0x0C8
     - ``TABLE_DATA0`` to ``TABLE_DATA18``
     - RW
     - 0
     - Entry words
   * - 0x100 to 0x1B4
     - Counters
     - RO
     - 0
     - See Counters

Control
^^^^^^^

``CTRL.INSPECT_EN`` turns the payload search on, and ``CTRL.FLOW_EN`` turns flow
tracking on for the packets that are searched. The write response of a register write
is issued in the first cycle in which ``o_s_axil_bvalid`` is high for it, whether or not
``i_s_axil_bready`` is high in that cycle. A read of ``CTRL`` that follows the response
returns the written value.

The parser reads ``INSPECT_EN`` in the cycle in which it accepts a packet's first beat.
A new value applies to every packet whose first beat is accepted after the cycle in
which the write response is issued. A packet whose first beat is accepted in that cycle
or earlier keeps the old value, the same rule as for a swap.

Flow tracking reads ``FLOW_EN`` when the parsed headers of a packet reach it, which can
be any number of cycles after the first beat because flow tracking waits for context
memory. The headers reach it in packet order, so a new value takes effect at one
packet. Every packet before that one uses the old value, and that packet and every
later one use the new value. The packet lies between these two bounds:

- A packet whose first beat is accepted after the cycle in which the write response is
  issued uses the new value.
- A packet whose last egress beat is transferred in or before that cycle used the old
  value.

A packet between the two can use either value. For example, when a write clears
``FLOW_EN`` and its response is issued in the cycle in which the last beat of segment S1
of flow F is accepted, S1 may or may not use and update the context of F, and the
segments of F that follow use none. To change ``FLOW_EN`` at an exact packet, you first
clear ``INSPECT_EN``, because a packet that is not inspected uses no context whatever
``FLOW_EN`` holds. Once every packet whose first beat was accepted before that write
response has left egress, you write the new ``FLOW_EN`` together with ``INSPECT_EN`` set.
No register shows when those packets have left. Counter 0 counts the packets that have
left egress, and you can compare it with the number of frames sent to ingress.

Clearing ``FLOW_EN`` neither writes back nor invalidates the contexts cached on chip. A
context that a packet has changed reaches memory only when its cache entry is taken for
another index, so while ``FLOW_EN`` is clear, memory can hold an older image of a
cached context. When you set ``FLOW_EN`` again without a reset, flow tracking resumes
with every context as the last tracked packet of its index left it.

You must not write the context region from the first time ``FLOW_EN`` is set after a
reset until the next reset. The block does not see a context cleared in memory while its
index is cached, and it writes the cached image over the cleared one when the entry is
taken for another index. To start flow tracking again from empty contexts, you reset
the block, clear the context region, write ``CTX_BASE``, load the tables, swap and then
set ``FLOW_EN``.

Indirect table access
^^^^^^^^^^^^^^^^^^^^^

To write an entry, you set ``TABLE_SEL``, ``TABLE_INDEX`` and the data words, then
write 1 to ``TABLE_CMD``. To read one, you set the selector and index and write 2; the
entry's words then replace ``TABLE_DATA0`` to ``TABLE_DATA18``, with zero in words the
table does not use. The write response to ``TABLE_CMD`` returns only when the command
has completed, so you can read the data or issue the next command at once.

A command is refused when the table selector is unknown, the index is at or above the
table's entry count, the command value is neither 1 nor 2, or ``GEN_STATUS.PENDING``
is set. A refused command writes nothing, answers SLVERR, sets
``TABLE_STATUS.ERROR`` and ``ERR_STATUS.TABLE_CMD``. A command that completes clears
``TABLE_STATUS.ERROR``.

Generations
^^^^^^^^^^^

After reset no generation is valid, ``GEN_NUMBER`` is 0 and every packet is
``NOT_INSPECTED``. Bank 1 is the shadow bank. Writing 1 to ``GEN_CTRL.SWAP``
increments ``GEN_NUMBER``, sets ``GEN_STATUS.VALID`` and ``GEN_STATUS.PENDING``, and
makes the shadow bank active. A write with ``SWAP`` clear does nothing and answers OKAY,
also while ``PENDING`` is set. Bank (``GEN_NUMBER`` mod 2) is active. Each packet is
stamped with the generation in force when its first beat is accepted, and every unit
uses the tables of the packet's bank, so packets of both generations can be inside the
block at once. A packet whose first beat is accepted in or before the cycle in which the
swap's write response is issued belongs to the old generation.

``PENDING`` clears once every packet of the old generation has left egress, within three
cycles of the last egress beat of the old generation or, when no packet of the old
generation is inside, of the swap's write response. Until then a table command or a
second swap is refused. A refused swap answers SLVERR, sets ``ERR_STATUS.SWAP`` and
changes nothing. The new shadow bank holds the tables of two generations ago, so
software writes every entry it relies on before the next swap.

The tail hit vector stored in a context carries the 32-bit number of the generation
that produced it. It can come round again only after 2^32 swaps, so a stale vector is
never trusted in practice. The first packet with payload of a flow after a swap costs at
most ceil(48 / ``BEAT_BYTES``) extra matcher cycles (two in the large build and three in
the small one). In-order segments without payload cost none and keep the old stamp.

Counters
^^^^^^^^

Counters are 64 bits wide at 0x100 + 8i (low word) and 0x104 + 8i (high word). Reading
the low word copies the high word into a holding register, which a read of the high
word returns, so a low read followed by a high read gives one consistent value. There is
one holding register for all counters, so a high read returns the counter whose low word
was read last. An event in the cycle of the low read or in the three cycles before it
may or may not be counted. Counters clear only at reset.

.. list-table::
   :header-rows: 1

   * - i
     - Counter
     - i
     - Counter
   * - 0
     - Packets left egress
     - 12
     - Gap flags
   * - 1
     - Bytes left egress
     - 13
     - Retransmission flags
   * - 2
     - Packets with at least one rule
     - 14
     - Context error flags
   * - 3
     - Rules fired
     - 15
     - Unsupported flags
   * - 4, 5, 6
     - Bloom candidates of class 0, 1, 2
     - 16
     - Fragment flags
   * - 7
     - Confirmed Bloom-class strings
     - 17
     - Length error flags
   * - 8
     - Short-string events
     - 18
     - Truncated flags
   * - 9
     - Cache hits
     - 19
     - MAC error flags
   * - 10
     - Cache misses
     - 20
     - AXI read errors
   * - 11
     - New-flow flags
     - 21, 22
     - AXI write errors, not-inspected flags

Counters 0 to 3, 11 to 19 and 22 count packets as they leave egress, so they follow from
the verdicts. Counter 1 adds the bytes of every egress beat, which sum to the frame
lengths. Counters 20 and 21 count read bursts answered with an error and write responses
with an error. Counters 4 to 10 count internal events and are checked only for
consistency:

- Counters 4 to 6 count the candidates of each class that the matcher passes to the
  candidate queue.
- Counter 7 counts strings confirmed by the verifier lanes. A string confirmed from
  several candidates of one packet counts each time, so the counter can exceed the
  number of Bloom-class events.
- Counter 8 counts short-string events as defined under Search.
- Counters 9 and 10 count cache lookups. Every packet that uses a flow context counts
  once, as a miss when its context must be read or wait for a write-back of its index
  and as a hit otherwise. A packet whose index is already being read for an earlier
  packet counts as a hit.

Errors
------

No error stops traffic. A read error marks the packet's context as in error (row 1),
counts, and sets ``ERR_STATUS.AXI_READ``. A write error counts and sets
``ERR_STATUS.AXI_WRITE``. A write error is taken in the cycle of its ``bresp``
handshake, and a read error when the ``rlast`` beat of the failing burst leaves the
four-beat read-data queue, at most 67 cycles after the handshake of that beat, because
the context writes of up to 63 earlier packets go ahead of it. The ``ERR_STATUS`` bit is
set from the next cycle, and counter 20 or 21 counts the error as an event of the cycle
in which it is taken (see Counters).

A candidate sets ``ERR_STATUS.TABLE_CHAIN`` when the eighth bucket of its chain holds
its window and has a valid link. Strings of its prefix group beyond the eighth bucket
are not found. Register errors answer SLVERR as described above. ``ERR_STATUS`` bits
stay set until software writes 1 to them.

Reset
-----

One cycle of ``i_rst_n`` low is a complete reset. Reset clears every piece of control
state, empties every queue and the context cache, returns every register to its reset
value and leaves no generation valid. Table contents in RAM are kept but unused until
software loads and swaps. While ``i_rst_n`` is low, every ready output
(``o_s_axis_tready``, ``o_m_axi_bready``, ``o_m_axi_rready``, ``o_s_axil_awready``,
``o_s_axil_wready``, ``o_s_axil_arready``) and every valid output is low. In the first
cycle after reset, ``o_s_axis_tready`` and the three register-slave ready outputs are
high, and ``o_m_axi_bready`` and ``o_m_axi_rready`` are high. The context memory and the
register master share the reset, so no response arrives for a request made before it.
Before setting ``CTRL.FLOW_EN`` after a reset, software clears the context region,
because a context written before the reset can hold a generation number that becomes
valid again.

Flow control and order
----------------------

Packets never pass each other. At most 64 packets are between their first ingress beat
and the moment their verdict is queued for egress. A verdict is queued once its
packet's match records are in the eight-record match queue, whether or not they have
left. At most 512 packets and 1,024 beats wait in the packet buffer, and up to two more
packets or beats wait in the registers before and after it, so with egress held the
block takes 514 one-beat packets and 1,026 beats. Ingress is held while any of these
limits is reached, while the payload queue is full, and for one cycle after a one-beat
frame, because the parser accepts a new frame every two beats. A full candidate queue
holds the matcher and, through the payload queue, ingress. Egress ``tready`` holds only
egress and, once the packet buffer fills, ingress.

Where requests meet
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A register read and a register write waiting in the same cycle
     - The slave performs one access at a time, the write first
   * - A register access while a ``TABLE_CMD`` write is in progress
     - It waits until the command's write response has been issued
   * - A table command or a swap while ``PENDING`` is set
     - Refused as described under Generations
   * - A counter read within three cycles of an event it counts
     - The event may or may not be in the value read
   * - Back-to-back segments of one flow, including while its context read is
       outstanding
     - Each is classified against the context as the previous one left it
   * - A miss on an index whose write-back is outstanding
     - The read returns the written-back context (Flow context protocol)
   * - Match records of one packet
     - Order free, all before the records of the next packet
   * - A write of ``CTRL`` while traffic flows
     - ``INSPECT_EN`` applies to packets whose first beat is accepted after the cycle in
       which the write response is issued, and a first beat accepted in that cycle
       keeps the old value. ``FLOW_EN`` changes at one packet within the bounds given
       under Control
   * - Setting ``FLOW_EN`` again without a reset
     - Flow tracking resumes with the cached and stored contexts. The context region
       must not be written in between (see Control)
   * - A write of ``CTX_BASE`` while ``FLOW_EN`` is set or contexts are cached
     - Not supported. You change it only after reset and before setting ``FLOW_EN``

Performance
-----------

.. list-table::
   :header-rows: 1

   * - Target
     - Condition
   * - One beat every cycle
     - Frames of 64 to 9,000 bytes of random payload, full tables, 512 (large) or 128
       (small) active flows
   * - One beat every cycle
     - Frames of 256 bytes and more, every context missing, 100-cycle memory latency
   * - Bloom candidates per offset per class at most 1.5 x (1/8)^4
     - Random payload, full tables
   * - Throughput above 4% of line rate, no missed or false rule
     - Every offset hits in every class
   * - 64-byte frame leaves within 48 cycles of its first ingress beat
     - Cache hit, no candidate, alone or back to back

Full tables are every table at its entry count: distinct strings of random bytes,
lengths uniform within each Bloom class (4 to 7, 8 to 15, 16 to 64), no bounds on
strings or slots, every rule with one to four distinct strings chosen at random and a
random class, and every header class, address entry and port range valid with random
fields. The short table may hold any mix of lengths from 1 to 3, and a short table of
64 (small build 16) distinct one-byte strings is a full table too. On random payload
every one-byte string occurs in nearly every long frame, and each short string has at
most one event per packet (see Search).

The short-event transfer and the rule-list walk of each build are sized for that
demand. The demand takes a one-byte short table on random payload, with 54 bytes of
headers, and the rule lists of full tables, in which a string's list is 1.78 rule-list
words and 3.27 scoreboard updates on average. The capacity is the most that the rule
correlator can take in one cycle. The sustained rate that its own testbench measures is
given in the README.

.. list-table::
   :header-rows: 1

   * - Short events and rule-list walk
     - Large
     - Small
   * - Short events a transfer from the matcher, capacity
     - 8
     - 4
   * - Short events per cycle, demand (peak at 192 and 208-byte frames)
     - 4.45
     - 0.56
   * - Rule-list expanders (short and Bloom), rule-list banks
     - 8 and 8, 32
     - 4 and 4, 16
   * - Rule-list words per cycle, demand and capacity (one a bank)
     - 7.9, 32
     - 0.99, 16
   * - Scoreboard banks
     - 64
     - 32
   * - Scoreboard updates per cycle, demand and capacity (one a bank)
     - 14.6, 64
     - 1.82, 32

The throughput targets assume the rule lists of full tables, in which a string is named
by 3.27 (entry, slot) pairs on average, and fewer than one fired rule per cycle, because
the match stream carries one record per cycle. A table that names one-byte strings in
far more rules than that, or traffic that fires more rules, can run below one beat
every cycle. The verdicts and match records stay exact, and the match stream then holds
the rule correlator and, through it, ingress.

Entry *n* of the rule table is kept in scoreboard bank *n* mod 64 (small build *n* mod
32), and a bank takes one (entry, slot) update a cycle. On random payload a one-byte
string needs up to 0.074 updates a cycle for each pair that names it in the large build
(160 and 192-byte frames) and 0.037 in the small build (176-byte frames). The targets
therefore hold while no scoreboard bank holds more than 13 (small build 26) pairs that
name one-byte strings. The correlator testbench loads one bank with exactly that many
and checks that the rule correlator keeps pace with the short events at 160 to 208-byte
frames. A table beyond the limit runs below one beat every cycle by backpressure, and no
update is lost.

The rule compiler must place rules in entries to stay within the limit. The following
greedy placement does so while the table is not too large. It takes the rules in descending order of their pairs that
name one-byte strings, then of all their pairs, then in ascending rule ID, and puts each
at the lowest free row of the bank with the fewest one-byte pairs that has a free row.
Ties go to the bank whose column (bank mod 4) holds the fewest entries already named by
the rule's strings, which keeps their lists short, then to the fewest pairs in all, then
to the lowest bank. For a table of *P* such
pairs no bank then holds more than (*P* - 4) / 64 rounded down, plus 4 (small build
(*P* - 4) / 32), which keeps the limit while *P* is at most 643 (small build 739). Above
832 pairs no placement keeps it. The one-byte table of the targets (209 pairs, small
build 52) gets at most 7 (small build 5) in a bank. The table builder of the testbenches
places rules this way.

Latency
^^^^^^^

The table gives the cycle in which a 64-byte TCP frame with a cache hit and no
candidate crosses each unit boundary in the large build, counted from its first ingress
beat as cycle 0. In the small build the frame takes four beats, so the header record
and the last egress beat each come two cycles later. The top-level test ``latency_64``
measures only the total, 43 cycles in the large build and 47 in the small one. The
cycles in between are the design's split of that total among the units, and no test
measures them, except that the correlator testbench checks that the verdict follows
the end marker of the confirmed events within 13 cycles.

.. list-table::
   :header-rows: 1

   * - Boundary
     - Cycle
     - Unit
   * - Last ingress beat
     - 1
     - 
   * - Header record to the classifier and the flow context manager
     - 5
     - Parser
   * - Last payload beat into the payload queue
     - 9
     - Parser
   * - Class vector into its FIFO
     - 11
     - Header classifier
   * - Packet descriptor to the matcher
     - 12
     - Flow context manager
   * - Tail read, tail response
     - 13, 14
     - Flow context manager
   * - Last payload beat into the matcher
     - 15
     - Payload queue
   * - End marker of the short events
     - 20
     - Window matcher
   * - End marker of the candidates
     - 22
     - Window matcher
   * - End marker of the confirmed events
     - 27
     - Candidate queue and verifier lanes
   * - Verdict into the verdict FIFO
     - 40
     - Rule correlator
   * - First egress beat, last egress beat
     - 42, 43
     - Packet buffer and egress

The descriptor path sets the pace, and the payload waits for it in the payload queue.

Combinational port paths
^^^^^^^^^^^^^^^^^^^^^^^^

Each unit is laid out as a block of its own, and ``syn/thr_top.sdc`` gives each side of
a unit port 700 ps of the 2,353 ps period on the assumption that the unit on the other
side registers the port. The tables below show where that assumption does not hold. An
in-to-out path is an output that an input port reaches through combinational cells
only. An output is counted as not driven by a flop when any cell lies between its last
flop or RAM macro output pin and the port. Buffers and inverters count as logic, and
outputs whose only logic is a buffer or an inverter are named apart. Outputs tied to a
constant are counted on their own and are not in either count.

The figures come from the netlist of the stock flow's synthesis (``1_2_yosys.v`` of
``make pnr``'s first step), read with ``syn/macro_inputs.py --ports``. ``make pnr``
writes the same list to ``port_paths.txt`` in each run folder. The flow adds a buffer at
every port during placement, so after layout at least that buffer lies between every
port and its flop.

The rows of the rule correlator and the small verifier come from the netlists of
``make synth``, read in the same way, because those units are too large for ``make
pnr``.

The classifier and the matcher have no list. The flow's synthesis stops on both before
mapping, because Yosys infers arrays of flops in them as memories above the flow's
limit of 4,096 bits (``SYNTH_MEMORY_MAX_BITS``). The largest is 6,656 bits in the small
classifier, 30,720 bits in the large classifier and 8,064 bits in the small matcher. A
``make pnr`` run of either unit will stop at the same point.

.. list-table:: Small build
   :header-rows: 1

   * - Unit
     - In-to-out outputs (bits)
     - Input-output port pairs
     - Outputs not driven by a flop (bits)
     - Constant outputs (bits)
   * - Parser
     - 8 (8)
     - 8
     - 10 (435)
     - 0
   * - Flow context manager
     - 12 (12)
     - 14
     - 14 (80)
     - 8 (63)
   * - Verifier
     - 0
     - 0
     - 1 (1)
     - 1 (25)
   * - Rule correlator
     - 2 (2)
     - 2
     - 9 (224)
     - 4 (487)
   * - Egress
     - 6 (10)
     - 9
     - 8 (75)
     - 0
   * - Control
     - 6 (6)
     - 6
     - 8 (9)
     - 3 (9)

.. list-table:: Large build
   :header-rows: 1

   * - Unit
     - In-to-out outputs (bits)
     - Input-output port pairs
     - Outputs not driven by a flop (bits)
     - Constant outputs (bits)
   * - Parser
     - 8 (8)
     - 8
     - 10 (435)
     - 0
   * - Flow context manager
     - 12 (12)
     - 14
     - 15 (682)
     - 8 (64)
   * - Rule correlator
     - 2 (2)
     - 2
     - 9 (236)
     - 4 (475)
   * - Egress
     - 6 (11)
     - 9
     - 8 (76)
     - 0
   * - Control
     - 6 (6)
     - 6
     - 8 (9)
     - 3 (9)

The large matcher and verifier have not been run. The large rule correlator drives all
61 bits of ``o_verdict``, ``o_match_axis_tdata[27:0]`` and 141 bits of ``o_table_rdata``
through logic after their last register. In the large build
the flow context manager also drives ``o_tail_rsp[599:0]`` through the read mux of its
RAM tiles, and its ``o_desc`` is 69 bits wide. Egress has one more bit of
``o_leave_bytes``. Otherwise the large lists match the small ones given below.

Most in-to-out paths start at ``i_rst_n``, which holds the valid and ready outputs low
during reset. The table lists every path by signal name.

.. list-table::
   :header-rows: 1

   * - Unit
     - Outputs
     - Inputs that reach them
   * - Parser
     - ``o_s_axis_tready``, ``o_frame_valid``, ``o_payload_valid``,
       ``o_class_header_valid``, ``o_flow_header_valid``, ``o_end_valid``
     - ``i_rst_n``
   * - Parser
     - ``o_pkt_start_valid``
     - ``i_s_axis_tvalid``
   * - Parser
     - ``o_pkt_start_bank``
     - ``i_gen[0]``
   * - Flow context manager
     - ``o_header_ready``, ``o_end_ready``, ``o_desc_valid``, ``o_tail_read_ready``,
       ``o_tail_rsp_valid``, ``o_tail_write_ready``, ``o_m_axi_awvalid``,
       ``o_m_axi_wvalid``, ``o_m_axi_bready``, ``o_m_axi_arvalid``, ``o_m_axi_rready``
     - ``i_rst_n``
   * - Flow context manager
     - ``o_axi_write_error``
     - ``i_rst_n``, ``i_m_axi_bvalid``, ``i_m_axi_bresp[1:0]``
   * - Rule correlator
     - ``o_verified_ready``
     - ``i_verified_valid``
   * - Rule correlator
     - ``o_match_axis_tvalid``
     - ``i_rst_n``
   * - Egress
     - ``o_frame_ready``, ``o_verdict_ready``, ``o_m_axis_tvalid``
     - ``i_rst_n``
   * - Egress
     - ``o_credit_return``
     - ``i_rst_n``, ``i_verdict_valid``
   * - Egress
     - ``o_pkt_leave_valid``, ``o_leave_bytes``
     - ``i_rst_n``, ``i_m_axis_tready``
   * - Control
     - ``o_s_axil_awready``, ``o_s_axil_wready``, ``o_s_axil_bvalid``,
       ``o_s_axil_arready``, ``o_s_axil_rvalid``, ``o_table_req_valid``
     - ``i_rst_n``

Every output of an in-to-out path is also not driven by a flop. The table lists the
other outputs with logic after their last register.

.. list-table::
   :header-rows: 1

   * - Unit
     - Logic after the last register
     - Buffer or inverter only
   * - Parser
     - ``o_header[408:0]``, ``o_end[17:0]``
     - None
   * - Flow context manager
     - ``o_desc[66:0]``, ``o_axi_read_error``
     - None
   * - Verifier
     - ``o_cand_ready``
     - None
   * - Rule correlator
     - ``o_class_ready``, ``o_short_ready``, ``o_verdict_valid``, 55 bits of
       ``o_verdict``, ``o_match_axis_tdata[25:0]``, ``o_table_ack``, 137 bits of
       ``o_table_rdata``
     - None
   * - Egress
     - None
     - ``o_leave_verdict[60]``, ``o_m_axis_tuser[64:1]``
   * - Control
     - None
     - ``o_gen[32]``, ``o_table_req[633:632]``
