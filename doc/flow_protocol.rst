Flow context protocol
=====================

The flow context manager keeps a fully associative cache of flow contexts in
front of the context memory, which it reaches through a 256-bit AXI4 master. A
context is 128 bytes and moves as one four-beat burst. Packets look up their
context in arrival order, and each packet changes its context at exactly one
point, its end record. Two Murphi models fix the rules on this page: one of
the messages between the cache and memory, and one of the pipeline that reads
the cache state and later writes it. You run both with ``make model``.

Cache entries
-------------

Every cache entry is in one of four states.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Leaves on
   * - Free
     - Holds no index
     - Allocation by a miss
   * - Wait write-back
     - Allocated to an index whose write-back is not yet acknowledged, no read issued
     - BRESP of that write-back, then AR when a read slot is free
   * - Fill
     - AR issued on a read slot, R beats arriving
     - RLAST of its read slot
   * - Valid
     - Holds the context of its index, clean or dirty
     - Eviction by the clock hand when no packet pins it

Lookup pins the entry for every packet that hits or misses on it. A packet
keeps its pin until it leaves the window matcher, after its tail write has
landed, because an entry can otherwise be evicted with a context or tail
write still on its way. The clock hand picks the victim among entries with no
pin. An entry in Wait write-back or Fill always has a pin.

Every index is held by at most one entry. The context-index CAM takes two
cycles, so the second cycle's allocation is not yet visible to the compare of
the packet one cycle behind it. The second cycle therefore forwards its
allocation to the first: a packet in the first cycle with the same index
takes the new entry as a hit, and a packet whose compare hit the victim
becomes a miss.

Read slots and write-back
-------------------------

A miss issues a four-beat read whose ARID names a free read slot. Reads may
return in any order and their beats may interleave. The slot is freed at
RLAST and not before, and an R beat on an idle slot is a protocol error.
When every read slot is busy, the miss waits in the second lookup cycle.

A dirty victim is copied to the write-back buffer when it is allocated. Writes
use one AWID, so they complete in order. A buffer entry is held until its
BRESP arrives, because it is the only record that a write of its index is in
flight. A dirty victim waits while the buffer is full.

Read after write on one index
-----------------------------

A miss on an index whose write-back has not yet been acknowledged does not
read memory. The entry goes to Wait write-back and issues its AR only after
the BRESP of that write-back. AXI4 gives no order between a read and a write
on different IDs, so an earlier AR can return the context as it was before
the write.

Taking the data from the write-back buffer instead was rejected for three
reasons. Waiting keeps a single fill path into the key, sequence and tail
arrays. With forwarding, a later write error leaves memory stale behind a
clean cache copy, which is then lost silently on its next eviction. The case
is rare, since it needs a flow to return within one write latency of its own
eviction, and it delays only that packet and those behind it at resolve,
while lookup keeps running ahead.

Resolve, bypass and commit
--------------------------

Lookup runs ahead and issues misses without waiting. The resolve stage takes
packets in order and waits until the head packet's entry is Valid. It
classifies the packet against the key, valid bit and next sequence number of
the entry, using the first matching row of the sequence table in the
specification, including the row for an empty segment before next (a TCP
keep-alive or a repeated FIN), which carries no tail, does not advance and
sets no flag.

A packet commits at its end record. It writes key, valid and next sequence
number only if its row advances and the end record shows no MAC error or
truncation. The array write lands one cycle after the commit, so resolve
reads the entry through a bypass from the packets ahead of it: the commit of
this cycle first, then the array write in flight, then the array. The read
error mark is part of the valid state and goes through the same bypass,
so a packet behind a commit that cleared the mark is not reported as a
context error.

Tail forwarding
---------------

A packet that carries starts from the tail of the last packet of its cache
entry that advanced. The matcher keeps the tail writes of the packets inside
it, tagged by cache entry, and forwards the youngest write with the same
entry at restore. A tail write that lands in the array in the same cycle is
still forwarded, because the array read of that cycle returns the old value.
A packet writes its tail only if its row advances and its last payload beat
shows no MAC error or truncation, which is the same decision as its commit.

Errors and reset
----------------

An R beat with an error response marks the whole fill as a read error. The
entry becomes Valid and clean with no context, and the next packet classified
against it takes the read-error row and creates the context from itself. If
that packet does not commit, the mark stays and the next packet of the entry
takes the same row. An entry with the mark is never written back, so memory
keeps the context it had.

A write error frees the write-back buffer entry as a normal BRESP does, is
counted and sets the sticky error bit. Memory keeps the older context, and the
next fill of that index returns it.

Reset clears every entry, read slot and the write-back buffer, with reads and
writes outstanding, and the memory port is reset with it, so no response
arrives for a request made before it. Memory keeps its contents. Software
clears the context region before it sets ``CTRL.FLOW_EN`` again.

Models
------

``dv/murphi/thr_flow_messages.m`` has two entries, three indexes, two read
slots, one write-back buffer entry and two packets. Data is abstracted to one
bit per copy that tells whether it holds the last committed value. It checks
that an index has at most one entry, that pins equal the packets in flight,
that no read of an index is outstanding while its write-back is, that no
Valid entry and no fill holds a stale context, that the last committed value
is always somewhere unless a write failed, and that from every state all
packets can leave. A message that a state does not expect stops the run.
It takes one reset, and the state after it equals the start state, so the
liveness check covers every state without using the reset to escape.

``dv/murphi/thr_flow_pipeline.m`` runs the pipeline cycle by cycle: two
lookup cycles, the resolve queue, the commit stage, the array write, the
matcher queue, the matcher front and one matcher stage before the tail
write lands. A reference updated in packet order at each commit gives the
row every packet must get and the tail every carrying packet must restore.
It also checks pins, ownership of each index, that packets never pass each
other, and that from every state all packets can leave.

.. list-table::
   :header-rows: 1

   * - Model
     - Left out
   * - Messages
     - Sequence classification and tails (a packet either commits or not), more
       than one write-back buffer entry, W beats (AW and its four W beats are
       one step), AXI handshakes below the message level
   * - Pipeline
     - Memory ordering (memory is coherent and a fill reads it when it
       completes, as the messages model shows it is), reset, matcher stalls
       from a full candidate queue (a packet still held at the matcher front
       until its end record gives the same delays), RST, FIN, SYN with
       payload, more than one matcher stage, the tail hit vector (one tail
       value stands for tail bytes and vector)

Sequence numbers are taken modulo 4 and payload lengths are 0 or 2 bytes, so
every row of the sequence table is reachable. A tail is the number, modulo 4,
of the packet that wrote it, and at most three packets are in flight.

Results
-------

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - Messages
     - 262,712
     - 1,251,754
     - 6 s
     - no error, every cover point reached, liveness proved
   * - Pipeline
     - more than 5,650,000 explored
     - more than 5,400,000
     - stopped at 280 s
     - no error in the part explored, not complete

The pipeline model does not yet finish within five minutes at the size given
above, even with two packets in flight. It must be cut further before its
result counts as a proof, and until then it is a search for counterexamples
only.

Counterexamples
---------------

The committed models found no counterexample in the rules on this page. The
faults below were planted in scratch copies of the messages model to show
that its checks can fail, and every one was caught.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Failing trace
     - Rule it breaks
   * - A miss reads memory while its index has a write-back outstanding
     - An index is evicted dirty, looked up again and read before the write
       lands
     - Read after write on one index
   * - The clock hand ignores pins
     - A packet pins the only unpinned entry and the next miss evicts it
     - Pins
   * - A read slot is freed at its first R beat
     - A second miss reuses the ARID while the first burst is still
       returning
     - Read slots
   * - The memory port is not reset with the block
     - Reset with a read outstanding, then a new AR on the same ARID
     - Reset
   * - The write-back buffer is freed when the write is sent
     - A BRESP arrives with no write-back outstanding
     - Write-back

Directed tests
--------------

The RTL testbench must include these cases, each with the context memory
model returning reads out of order:

* A flow evicted dirty and looked up again before the BRESP of its write-back,
  with the write response delayed past the read latency. The packet must see
  the context its predecessor committed.
* Two packets of different indexes one cycle apart in the two lookup cycles,
  where the first allocates the entry that the second hit, and a variant
  where both have the same index and both miss.
* Reads on every read slot returning in reverse order with interleaved beats,
  and an error response on the first, a middle and the last beat.
* A read error followed by a packet that commits and a packet right behind
  it, and a read error whose packet has a MAC error followed by a second
  packet of the flow.
* A write error on a write-back, then a miss on the same index.
* Reset with every read slot busy and a write-back outstanding, then a packet
  in the first cycle after reset.
* Back-to-back segments of one flow on a hit and behind an outstanding fill,
  so that resolve depends on the commit of the same cycle and on the array
  write in flight.
* Flow F, flow G, flow F back to back with 64-byte segments, where F's first
  tail write lands in the cycle F's second packet restores.
* A carried segment after a MAC-error segment and after a truncated segment
  of the same flow, and after a keep-alive and a repeated FIN.
