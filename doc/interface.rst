Basswood-LLC interface specification
====================================

Basswood-LLC is a shared memory-side last-level cache. It takes requests on
four AXI4 slave ports, keeps every 64-byte line in one home slice, and reaches
memory through one AXI4 master port per slice. It holds data but no coherence
state. Its replacement policy keeps lines whose misses stalled the requesting
core and gives up lines whose misses the core covered with other work. An
APB4 port holds the configuration, status and counters.

This document says what you see at the ports and registers. The slice
pipeline, RAMs and budgets are described in the microarchitecture guide.

Parameters
----------

The default build is 16 MiB. Every parameter below can be set at
elaboration. The width of every port is fixed, so a smaller build keeps the
same slave and APB ports and has ``NUM_SLICES`` memory ports.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Legal values
     - Meaning
   * - ``NUM_SLICES``
     - 8
     - 1 to 8
     - Slices, and memory master ports
   * - ``NUM_WAYS``
     - 16
     - 8 to 16
     - Ways per set
   * - ``NUM_SETS``
     - 2048
     - power of two, 16 or more
     - Sets per slice
   * - ``NUM_MSHRS``
     - 48
     - 16 to 64
     - Misses in flight per slice
   * - ``NUM_PARTS``
     - 16
     - 1 to 16
     - Partitions
   * - ``HIST_ENTRIES``
     - 16384
     - 4096 to 65536, power of two
     - History-table counters per slice

The capacity is ``NUM_SLICES * NUM_SETS * NUM_WAYS * 64`` bytes. Fixed sizes:
four slave ports, 32 cores, 128 read and 64 write reorder entries per slave
port, 16 write-back entries per slice and four read targets per miss.

A build with ``BW_ASAP7_MACROS`` defined maps every RAM of more than 4,096
bits onto ASAP7 macros. The two-port RAMs (state rows, history counters and
read reorder data) are then built from ``fakeregfile_64x64`` macros only,
because the router cannot connect every pin of ``fakeregfile_128x64``. The
mapping changes no behaviour at any port.

Ports
-----

All ports except ``way_power_ack`` are synchronous to ``clk``. Vector ports carry one element per slave
port (index ``p``) or per slice (index ``s``).

.. list-table:: Clock, reset, interrupt and sideband
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 450 MHz target
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low, acted on two cycles later (see
       `Reset and initialization`_)
   * - ``core_issued_count``
     - in
     - 32 x 16
     - Free-running issued-instruction count of each core, element ``c`` for
       requester ``c``
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero
   * - ``way_power_req``
     - out
     - ``NUM_WAYS``
     - Supply request of each way's RAMs in every slice, registered (see
       `Way power-down`_)
   * - ``way_power_ack``
     - in
     - ``NUM_WAYS``
     - Power-good of each way's supply, asynchronous to ``clk``, passed
       through a two-flop synchronizer

.. list-table:: Slave ports ``s_axi_*`` (4 ports)
   :header-rows: 1

   * - Channel
     - Signals
     - Notes
   * - AW
     - ``awvalid awready awid[7:0] awaddr[47:0] awlen[7:0] awsize[2:0]
       awburst[1:0] awlock awcache[3:0] awprot[2:0] awqos[3:0]
       awregion[3:0] awuser[8:0]``
     - ``awlock``, ``awcache``, ``awprot``, ``awqos`` and ``awregion`` are
       ignored. ``awuser[8:6]`` is the stash request (see `Stash writes`_)
   * - W
     - ``wvalid wready wdata[255:0] wstrb[31:0] wlast``
     - ``wlast`` is not checked; the beat count comes from ``awlen``
   * - B
     - ``bvalid bready bid[7:0] bresp[1:0]``
     - OKAY or SLVERR
   * - AR
     - ``arvalid arready arid[7:0] araddr[47:0] arlen[7:0] arsize[2:0]
       arburst[1:0] arlock arcache[3:0] arprot[2:0] arqos[3:0]
       arregion[3:0] aruser[5:0]``
     - as AW
   * - R
     - ``rvalid rready rid[7:0] rdata[255:0] rresp[1:0] rlast``
     - OKAY or SLVERR

.. list-table:: Memory ports ``m_axi_*`` (one per slice)
   :header-rows: 1

   * - Channel
     - Signals
     - Driven values
   * - AW
     - ``awvalid awready awid[5:0] awaddr[47:0] awlen[7:0] awsize[2:0]
       awburst[1:0] awlock awcache[3:0] awprot[2:0] awqos[3:0]
       awregion[3:0]``
     - ``awid`` is the write-back entry (0 to 15), ``awlen`` 1, ``awsize``
       5, ``awburst`` INCR, ``awlock`` 0, ``awcache`` 4'b0011, ``awprot``
       0, ``awqos`` 0, ``awregion`` 0
   * - W
     - ``wvalid wready wdata[255:0] wstrb[31:0] wlast``
     - two beats per line, ``wlast`` on the second
   * - B
     - ``bvalid bready bid[5:0] bresp[1:0]``
     - ``bready`` is high but in reset (see `Reset and initialization`_)
   * - AR
     - ``arvalid arready arid[5:0] araddr[47:0] arlen[7:0] arsize[2:0]
       arburst[1:0] arlock arcache[3:0] arprot[2:0] arqos[3:0]
       arregion[3:0]``
     - ``arid`` is the miss entry (0 to ``NUM_MSHRS``-1), ``arlen`` 1,
       ``arsize`` 5, ``arburst`` INCR, the other fields as AW
   * - R
     - ``rvalid rready rid[5:0] rdata[255:0] rresp[1:0] rlast``
     - ``rready`` is high but in reset (see `Reset and initialization`_)

The memory may answer reads and writes in any order across IDs and may
interleave the R beats of different IDs. The W beats of a memory port follow
its AW order without interleaving, and a beat may be offered before its AW
handshake. A read of a line is issued only after the B of every earlier
write of that line has arrived (see `Write-back buffer`_). An R beat or a B
that no request of the port waits for, such as a late answer to a request
from before a reset, is dropped and logged (see `Unexpected memory
responses`_).

.. list-table:: APB4 port
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``paddr``
     - in
     - 16
     - Byte address, word aligned
   * - ``psel penable pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``, ``pstrb``
     - in
     - 32, 4
     - Write data and byte strobes
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``prdata``
     - out
     - 32
     - Read data
   * - ``pready``, ``pslverr``
     - out
     - 1 each
     - Completion and error

Requests on the slave ports
---------------------------

Every address names one byte. The line address is ``addr[47:6]``. The
requester is ``AxUSER[4:0]`` and ``AxUSER[5]`` marks an I/O requester. Cores
are requesters 0 to 31 with ``AxUSER[5]`` low. ``AWUSER[6]`` asks for a stash
and ``AWUSER[8:7]`` gives its cost (see `Stash writes`_). The partition of a
request is looked up from ``AxUSER[5:0]`` alone.

Each port can accept one AR and one AW in every cycle. A port accepts nothing
while the block is in reset or initializing (``INIT_STATUS``). An AR also
waits for a free read reorder entry. An AW waits for room in the port's
four-entry write address queue, and the write takes its reorder entry when its
last W beat has arrived, in AW order. A reorder entry is freed when its answer
moves into the port's R or B output register. A port whose R channel is
stalled therefore accepts up to 129 reads, and one whose B channel is stalled
up to 70 writes. W beats are accepted only for a write whose AW has been
accepted. The beat count comes from ``AWLEN``. A port stalls while the slice
input that its oldest request needs is full.

Supported bursts
~~~~~~~~~~~~~~~~

A burst is supported when every byte of its address sequence lies in one
64-byte line and ``AxSIZE`` is 5 or less. INCR bursts of any length, WRAP
bursts of 2, 4, 8 or 16 beats with an address aligned to the size, and FIXED
bursts of one beat (treated as INCR) qualify. Narrow and unaligned INCR
bursts follow the AXI4 rules for byte lanes. Exclusive accesses are normal
accesses and are answered OKAY, which AXI defines as a failed exclusive
access. ``AxCACHE`` and the other attributes do not change how the cache
treats a request, and every access may allocate.

Any other burst is unsupported. It is answered with SLVERR and never reaches
the cache: every W beat of a write is taken and one B with SLVERR follows,
and a read returns ``ARLEN + 1`` beats with SLVERR and zero data. An
unsupported burst still takes a reorder entry and keeps its place in the
order of its ID.

A write carries the bytes whose ``WSTRB`` bits are high and whose lanes belong
to its address sequence. A write whose strobes are all low is treated like any
other write. It allocates on a miss and marks the line dirty, but it changes no
byte.

Ordering
~~~~~~~~

Responses with one ID leave each port in the order the port accepted the
requests, separately for reads (R) and writes (B). Responses with different
IDs may leave in any order. R bursts are never interleaved. A stalled R or B
channel on one port never stops another port.

Requests that meet on one line are ordered by their commit in the home slice
(see `Commit record`_). The following pairs are ordered:

.. list-table::
   :header-rows: 1

   * - Pair
     - Order
   * - Two reads, or two writes, with one ID on one port, to one line
     - Acceptance order
   * - A read and a write with one ID on one port, to one line, neither
       accepted after the other's response
     - Free, as AXI4 sets no order between the read and write channels
   * - A read accepted after the B of a write to its line
     - The read sees the write
   * - A read or write accepted after the R or B of another request to its
       line
     - After that request
   * - Requests to one line from different ports, or with different IDs,
       that overlap in time
     - Free; each read returns the data of every write committed before it
       and none after it

A read returns, for each byte, the value of the last write committed to that
byte before the read committed, or the memory value if there was none. A read
target of a miss, the read that allocated it included, is the exception: it is
answered with the line as the fill leaves it, so it also sees every write
merged into that miss after the read and before the fill committed. AXI4 sets no order between a read and a
write, so this is legal, and a read accepted after the write's B always sees
the write. There is no other visible effect of the order, because the block
holds no coherence state.

Address mapping
---------------

The home slice of a line is ``(fold8(line) * NUM_SLICES) >> 8``, where
``fold8`` XORs the six 8-bit pieces of the 42-bit line address (the last piece
has two bits). The set is ``line[log2(NUM_SETS)-1:0]`` and the tag is the rest
of the line address, so the slice bits are not removed from the tag.

Cache behaviour
---------------

Each slice processes one operation per cycle at its decision stage, the
commit point. The outcome of an operation is decided there from the slice's
state at that moment.

.. list-table:: Outcomes at the commit point
   :header-rows: 1

   * - Case
     - Outcome
   * - The line has a live miss entry (MSHR)
     - Merge. A read becomes a target of the entry. An entry holds four read
       targets, counting the read that allocated it, and a fifth read replays.
       A write merges its bytes into the line being filled and is answered.
   * - The line is valid in a way that is looked up (see `Way power-down`_),
       whether or not the way is eligible (hit)
     - A read is answered from the line. A write whose bytes form whole
       64-bit words writes them. A write with a partial 64-bit word starts a
       self-fill (below). Every hit raises the way's cost by one, saturating
       at 3.
   * - Neither (miss)
     - A victim way is chosen, a miss entry is allocated, and the victim's
       line is written back if it is dirty. A read is answered when the line
       arrives. A write is answered now.

A miss fetches the line from the newest write-back entry that holds it (see
`Write-back buffer`_), otherwise from memory. A write that covers all 64
bytes of its line needs no fetch, even when a write-back entry holds the line.
When the line arrives, the fill writes it
into the victim way with its merged writes and answers every read target.

A self-fill handles a write hit that covers part of a 64-bit word, because
each word carries its own check bits. The write is answered at once. The way
is marked pending, so no other miss can take it, and the line is read,
merged with the write and written back. The self-fill writes back only the
words that the write touched, and it keeps the way's cost and partition.

An operation that cannot complete is replayed and changes nothing. The
causes are a fifth read target, no eligible way (every way of the mask
that is on is pending), line order and a tag error. An op that replays for an uncorrectable
tag is the only exception to "changes nothing", because it drops the way (see
`Memory errors and ECC`_). Line order means that another
operation to the same line replayed at an earlier decision and had not yet
committed with another outcome two or more cycles before this decision, so an
operation that commits in the cycle just ahead still counts. A maintenance set
op that replays counts in the same way for every read, write and line op of
its set (see `Maintenance`_). Fills never replay for line order. Replayed
operations of one line commit in the order of their first replay. Replays are
not visible at the ports except as latency and in the commit record.

A slice takes a new request into its pipeline only while it holds a free
MSHR, a free write-back entry and a free replay-queue slot for it beyond those
that the requests already between admission and decision may take. While
a maintenance op waits to enter, a port request also leaves one more slot
free for it (see `Maintenance`_). A miss therefore never waits for an MSHR or
a write-back entry, and a request that finds none of them free waits in its
port queue, which shows at the port as backpressure. A write-back entry is free once its B has arrived and every fill
that takes the line from it has read it (see `Write-back buffer`_), so entries
whose writes have drained are free while the slice is idle.

Replacement
~~~~~~~~~~~

The eligible ways of a miss are the ways of the requester's partition mask
(``WAY_MASK``) that are on (see `Way power-down`_) and not pending. The candidates are the eligible invalid
ways if there are any, otherwise the eligible ways of cost 0. When no
eligible way is at cost 0, every eligible way is first decremented by the
smallest eligible cost, in the same operation, and the ways now at 0 are the
candidates. The victim is the first candidate at or after way
``(lfsr[7:0] * NUM_WAYS) >> 8``, counting upward and wrapping.

Each slice has a 16-bit LFSR with feedback polynomial
x\ :sup:`16` + x\ :sup:`14` + x\ :sup:`13` + x\ :sup:`11` + 1. It shifts left
and takes ``lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]`` into bit 0. Its reset
value is ``16'hACE1 + s`` in slice ``s``. The choice uses the current value,
and the LFSR advances once for every allocation (a miss or a full-line write
miss), never for a hit, merge, replay or self-fill.

A fill sets the way's cost from cost learning. A line stays resident, and can
hit, when a mask shrinks below its way. Masks only limit which ways a miss may
take.

Cost learning
~~~~~~~~~~~~~

Each slice learns on its own, from the misses it fetches from memory. The
method follows "LACS: A Locality-Aware Cost-Sensitive Cache Replacement
Algorithm", Section IV.

* The top registers ``core_issued_count`` once, so the count used in cycle
  ``t`` is the port value sampled at the rising edge that starts cycle ``t``.
* The snapshot of a read is the count of its requester in the cycle of its AR
  handshake. The current count of a fill is the count of the same requester in
  the cycle its last R beat is accepted on the memory port.
* The delta of a fill is ``(current - snapshot) mod 2^16``. A core read miss
  is high cost when its weighted delta (see `Queue depth weighting`_) is
  below the slice's live threshold in the fill's commit cycle, and low cost
  otherwise. At the reset weight of 0 the weighted delta is the delta.
* The history table holds ``HIST_ENTRIES`` two-bit saturating counters, all 1
  after reset. The index is the XOR of the ``log2(HIST_ENTRIES)``-bit pieces of
  the line address (the last piece zero-extended).

.. list-table:: Fill kinds
   :header-rows: 1

   * - Fill
     - History counter
     - Period, high-cost count, issued sum
     - Cost written to the way
   * - Core read miss from memory
     - +1 high, -1 low
     - counted
     - counter after the update
   * - I/O read miss from memory
     - +1 or -1 by ``IO_COST``
     - not counted
     - counter after the update
   * - Write miss, full-line write, fill from the write-back buffer
     - read, unchanged
     - not counted
     - counter as read
   * - Stash that allocated its miss entry (see `Stash writes`_)
     - read, unchanged
     - not counted
     - stash cost, also while CS is off
   * - Self-fill
     - not read
     - not counted
     - unchanged
   * - Any other fill while CS is off
     - as above
     - as above
     - 1

The kind of a fill is set by the operation that allocated its miss entry. A
read that merges into a write miss does not make it a read miss.

A period is ``2^PERIOD`` counted misses. The counted miss that completes a
period ends it, and the end takes effect in the second cycle after that
miss's commit. A fill that commits in the cycle between uses the old
threshold and counts toward the new period. At the end of a period:

#. The threshold moves up by 8 when the high-cost count is below the band's
   low edge, and down by 8 when it is above the high edge. Otherwise ``T``
   takes the live threshold. The step is computed one bit wider and clamped
   to the limits.
#. The average is the issued sum shifted right by ``PERIOD``. In automatic
   mode, CS turns on when this average and the previous period's differ by at
   most ``TOLERANCE``, and off otherwise.
#. The counts and the sum are cleared, and the average is kept as the previous
   one.

The live threshold is ``min(max(T, lower), upper)`` in every cycle, where
``T`` is the stored threshold. A write to the limits therefore takes effect at
once, and the threshold readback always lies within them. Writing
``THRESH_INIT`` sets ``T`` in every slice. After reset ``T`` is 128, the
limits are 16 and 1024, the band is 512 to 1024, ``PERIOD`` is 14, the
tolerance is 1, the automatic CS state is on and the previous average is 0.
Forced modes override the CS state that the fills use. Learning, the
threshold steps and the automatic CS state go on in every mode, so leaving a
forced mode returns to the automatic state as it stands.

Threshold controllers
^^^^^^^^^^^^^^^^^^^^^

Each slice holds ``NUM_PARTS`` threshold controllers, numbered like the
partitions. A controller holds the state that the rules above describe: the
period count, the high-cost count, the issued sum, the stored threshold
``T``, the previous average and the automatic CS state. The settings
(``POLICY_MODE``, ``THRESH_LIMITS``, ``BAND``, ``PERIOD``, ``TOLERANCE`` and
``IO_COST``) are shared by every controller. ``THRESH_SCOPE`` selects the
controller that a fill uses.

.. list-table:: Scopes
   :header-rows: 1

   * - Scope
     - Controller of a fill
   * - Slice (0, after reset)
     - Controller 0 for every fill
   * - Partition (1)
     - Controller ``p``, where ``p`` is the partition of the fill's miss entry

The partition of a miss entry is the partition of the request that allocated
it, as that request was looked up at its port. A ``PART_MAP`` write while the
miss is in flight, and the targets that merge into it, do not change it. The
fill's controller gives everything that the rules above take from the slice:
the live threshold that classifies a core read miss, the period, high-cost
count and issued sum that the miss counts toward, and the effective CS state
that chooses between the counter and 1 for the cost. This holds for every
kind of fill in the table above. A stash still writes its own cost, and a
self-fill takes nothing from a controller. A fill changes no controller but
its own, so in slice scope controllers 1 and up keep their state.

The scope, the limits and the policy mode that a fill uses are those that the
slices see in its commit cycle (the second cycle after the access phase of
the write that set them, see `Registers`_), wherever the fill waited before.
The ordering rules of a period end, a classification and a ``THRESH_INIT``
load in adjacent cycles hold for each controller on its own, where a commit
means a commit of a fill that counts toward that controller. A period end of
one controller never changes another, and ends of two controllers may take
effect in adjacent cycles. A ``THRESH_INIT`` write loads ``T`` of every
controller of every slice, in either scope.

Every accepted ``THRESH_SCOPE`` write restarts every controller of every
slice in its effect cycle ``e``, the second cycle after its access phase,
also when it writes the value that the register already holds. A fill that
commits in cycle ``e`` uses the new scope and the restarted controller: it is
classified against ``min(max(I, lower), upper)``, where ``I`` is the
``THRESH_INIT`` value that the slices see in cycle ``e``, it uses the
automatic CS state on (unless a forced mode overrides it), and it is the first
counted miss of the new period. From cycle ``e + 1`` every controller holds
``T = I``, a previous average of 0, the automatic CS state on, and counts and
a sum that hold only the fills that committed in cycle ``e``. A period end
whose last miss committed in cycle ``e - 1`` or ``e - 2`` is dropped, in the
way that a ``THRESH_INIT`` load replaces a step. The history table is not
touched.

The slice scope after reset gives the behaviour of a single controller per
slice. In partition scope on a build with one partition, every fill uses
controller 0 as well, so the two scopes then give the same victims, costs and
readback.

Queue depth weighting
^^^^^^^^^^^^^^^^^^^^^

A miss that waits behind a deep queue at memory takes longer, and its core
issues more instructions while it waits, so its delta looks small just when a
refetch of its line would cost the most. Each slice therefore counts the
requests that its memory port has in flight, records the count when a miss
is sent to memory, and lowers the delta of the miss by ``QDEPTH_WEIGHT``
issued instructions for every request that was in flight. Only the
classification of core read misses is weighted. The weighting adds no cycle
to any fill, so at the reset weight of 0 every commit order, fill, victim,
cost and read value is that of the unweighted rule for the same pins.

The in-flight count of a slice in cycle ``t`` is the number of its miss
entries that wait for read data in cycle ``t`` plus the number of its writes
that are in flight in cycle ``t``. A miss entry waits for read data as
`Unexpected memory responses`_ defines it, from the cycle after its AR
handshake through the cycle in which its second taken R beat arrives. A
write is in flight from the cycle after its AW handshake through the cycle in
which its B is taken, whether or not its W beats have been accepted. Note
that a write is counted from its AW handshake alone, although its B is taken
only after its second W beat as well.

Only AR and AW handshakes raise the count, and only taken second R beats and
taken Bs lower it, each by one in the next cycle. A first R beat, a W beat,
``rlast`` and every unexpected R beat or B leave it unchanged, because an
unexpected response is dropped. The count therefore never wraps and is at
most ``NUM_MSHRS + 16``. You can compute it from the pins of the slice's
memory port alone:

``count(t) = AR + AW - R2 - B``

where each term is the number of handshakes of its kind in the cycles from
the last reset edge up to cycle ``t - 1``: AR handshakes, AW handshakes,
taken second R beats and taken Bs. The count is 0 after every reset edge,
and the late answers to requests from before a reset are dropped and do not
lower it.

The depth of a miss is the count of its slice in the cycle ``a`` of its AR
handshake on the memory port. The depth belongs to the miss entry (``arid``),
and merges into the entry do not change it. The table gives each handshake
that can meet the miss's own AR in cycle ``a``.

.. list-table:: Handshakes in the cycle of a miss's AR handshake
   :header-rows: 1

   * - Handshake in cycle ``a``
     - Counted in the depth
   * - The miss's own AR
     - No. A port has one AR channel, so no other AR completes in cycle
       ``a``.
   * - An AW
     - No. The write is counted from cycle ``a + 1``.
   * - The taken second R beat of another read
     - Yes. That read waits through cycle ``a``.
   * - A taken B
     - Yes. That write is in flight through cycle ``a``.
   * - A first R beat, a W beat, or an unexpected R beat or B (an R beat
       with the miss's own ``arid`` is unexpected in cycle ``a``)
     - Changes nothing. Every read and write in flight in cycle ``a`` is
       counted once.

The weight of a fill is ``QDEPTH_WEIGHT`` as the slices see it in the cycle
``r`` in which its second R beat is taken, which is the cycle whose issued
count is the current count of the fill. A write to the register takes effect
in the second cycle after its access phase (see `Registers`_), so the weight
in cycle ``r`` is the value of the last accepted write whose effect cycle is
at or before ``r``, or 0 when no write has taken effect since the last reset
edge. A write whose effect cycle is ``r - 1`` or ``r`` gives the fill the new
weight, and one whose effect cycle is ``r + 1`` leaves it the old weight.
The commit cycle of the fill plays no part in its weight.

A core read miss from memory is classified as follows:

#. The delta is ``(current - snapshot) mod 2^16``, so a count that wraps
   during the miss is taken as in the rules above.
#. The discount is ``depth * weight``, without saturation. A depth counts at
   most the other ``NUM_MSHRS - 1`` miss entries and 16 writes, so the
   discount is at most 79 x 255 (20,145) on a 64-MSHR build.
#. The weighted delta is ``delta - discount``, or 0 when the discount is
   larger than the delta.
#. The miss is high cost when its weighted delta is below the live threshold
   ``min(max(T, lower), upper)`` of its controller in the fill's commit
   cycle, and low cost otherwise. A weighted delta equal to the threshold is
   low cost. A discount at or above the delta therefore makes the miss high
   cost, unless the live threshold is 0.

The weighted class is used everywhere the class of a core read miss is used:
the history counter update, the high-cost count of the period of the fill's
controller and the ``HCF`` counter of the miss's partition. The issued sum
of the period adds the delta, not the weighted delta, so the averages that
decide the automatic CS state do not depend on the weight. An I/O read miss
keeps the class that ``IO_COST`` gives it. Write misses, full-line writes,
fills from the write-back buffer, stashes and self-fills are not classified,
so their depth and the weight play no part in them. In partition scope the
weighted delta of a fill is compared with the live threshold of the fill's
own controller. The count is per slice and covers the misses of every
partition, and one weight applies in every slice.

``SLICE_STATUS[s]`` shows the in-flight count of slice ``s`` (see
`Registers`_), so you can choose a weight from the depths that you see. The
weight is 0 and the count of every slice is 0 after reset.

Stash writes
~~~~~~~~~~~~

A stash is a write from an I/O requester that asks the cache to keep its line
at a cost that the writer chooses, so that a buffer filled by a device is
still resident when a core reads it. A write is a stash when, in the cycle of
its AW handshake, ``AWUSER[5]`` and ``AWUSER[6]`` are both high and
``STASH_ENABLE`` bit 0 is set as the slices see it (a register write takes
effect in the second cycle after its access phase, see `Registers`_). Its
stash cost is ``AWUSER[8:7]``. A write with ``AWUSER[6]`` high from a core
(``AWUSER[5]`` low), or any write while stashing is disabled, is an ordinary
write, and ``AWUSER[8:7]`` is then ignored. An unsupported burst is answered
with SLVERR and touches nothing, whether or not it asks for a stash.

A stash differs from an ordinary write only when it allocates the miss entry
of its line:

.. list-table::
   :header-rows: 1

   * - Case at the commit point
     - Ordinary write
     - Stash
   * - Miss of a full-line write (no fetch)
     - Cost from the history counter as read, 1 while CS is off
     - Stash cost
   * - Miss of a partial write, fetched from memory or from a write-back
       entry
     - Cost from the history counter as read, 1 while CS is off
     - Stash cost
   * - Hit, with whole words or partial (self-fill)
     - Cost raised by one
     - As an ordinary write
   * - Merge into a live miss entry
     - The fill's cost does not change
     - As an ordinary write

The stash cost is written when the fill commits, whether CS is on, off or
forced, and it never trains. The miss of a stash reads the history counter
without changing it and is not counted toward the period, the high-cost count
or the issued sum, as for any write miss. A read or write that merges into a
stash's miss entry does not change the cost that the fill writes. The victim
rule, the partition, the LFSR advance, the write-back of a dirty victim and
every order rule are those of any write. A stash that allocates its miss
entry is counted in the ``STASH`` counter of its partition.

Write-back buffer
~~~~~~~~~~~~~~~~~

A dirty victim, or a line that maintenance cleans, goes to one of the slice's
16 write-back entries. The entry writes the line to memory as two beats with
``awid`` equal to its index and is freed when its B arrives. An entry does not
start its write while an older entry for the same line still waits for its B,
so writes of one line reach memory in eviction order.

A miss finds an entry for its line when its decision is made at least one
cycle after the eviction's commit and no later than one cycle after the
entry's B handshake. It then takes the line from the newest such entry and
never reads memory. Outside that window the miss reads memory, which by then
holds the written line. An entry, and so its ``awid``, is reused only after its
B has arrived and every fill that takes the line from it has read it.

Memory errors and ECC
~~~~~~~~~~~~~~~~~~~~~

Tags and data carry SECDED. A single-bit error is corrected on use and a
double-bit error is detected. The state row carries no check bits.

Data errors
^^^^^^^^^^^

Each 64-bit data word carries eight check bits. A slice reads a line from its
data array for a read hit, for a self-fill, for a dirty victim and for a
line that maintenance writes back, and each of these reads checks all eight
words of the line. A word with a single-bit
error is corrected in that read, so the read's answer, the line that a
self-fill merges and writes back, and the line that goes to a write-back
entry (and from there to memory and to any miss that takes the line from the
entry) hold the corrected word. The stored word is not rewritten, so every
later read of the line finds the error again, until a write or a fill
writes the word. Fill buffers and write-back entries hold no check bits and
are not checked.

A 64-bit word with an uncorrectable error, or one that memory returned with
an error response, is poisoned:

* A read that covers a poisoned word is answered with SLVERR on every beat.
* A fill writes a poisoned word back with a check pattern that reads as
  uncorrectable, unless writes merged into the miss covered the whole word.
  A self-fill does the same for the words that its write touched, and leaves
  the other words as they are stored.
* A write-back drives ``wstrb`` low for every poisoned word, so memory keeps
  its own data for it. The write-back is logged with its line address and
  raises the interrupt.
* An error response to a write-back is logged and raises the interrupt.

Every read of a line from the data array counts each of its eight words that
has an error, one per word: a corrected word in ``ERR_CORR_COUNT`` and an
uncorrectable word in ``ERR_UNCORR_COUNT``. A poisoned word reads as
uncorrectable, so it is counted on every read too. An uncorrectable word is
also logged (``ERR_FIRST_LOC``) and sets ``IRQ_STATUS`` bit 1. A slice
reports the words of one read in the fourth cycle after the read's commit.

Tag errors
^^^^^^^^^^

Each way's tag carries its own check bits. A read, write or maintenance op
checks, at the commit point, the tags of the ways of its set that are valid
and not pending. A pending way is skipped, because its fill writes the tag
again. When the op finds an error, it replays and handles the
lowest-numbered way in error:

* A correctable tag is corrected. The slice writes the corrected tag into
  the tag RAM once, counts one corrected tag error in ``TAG_CORR_COUNT`` and
  then wakes the op.
* An uncorrectable tag drops its way. The op's state write makes the way
  invalid and clean, and the way's recorded partition loses one line of
  occupancy. One uncorrectable tag error is counted in
  ``TAG_UNCORR_COUNT``, logged in ``TAG_FIRST_LOC`` and ``TAG_FIRST_SYND``
  with the slice, set and way, and whether the line was dirty, and
  ``IRQ_STATUS`` bit 3 is set. The line's data is lost, and so are the
  writes of a dirty line, which never reach memory.

Each tag error is counted once and handled once, by the first op that
commits with it, even while corrections found by other ops still wait to be
written. Other ops of the same set that read the tags before the corrected
tag was written replay as well, without counting the error again. These are
at most the three ops that the slice commits next after the op that handles
the error. A dropped way is invalid for every op that commits after the
drop, so no other op replays for it. A set with errors in several ways
takes one replay of the op for each way. A fill checks no tag. The slice
reports a tag error in the first cycle after the commit of the op that
handles it.

A correction that does not hold drops its way. The slice keeps the set and
way of its last correction until the next op of that set that reads the tags
after the corrected tag was written has been decided. When that op finds a
correctable error in the same way again, the tag is handled as uncorrectable:
the way is dropped, counted in ``TAG_UNCORR_COUNT`` and logged with the
syndrome that the op found, as described above. A tag bit stuck at the wrong
value therefore costs one correction and one drop for each line that meets
it in its way, and the ops of the set go on. A later error in a way whose
correction held is corrected again.

State errors
^^^^^^^^^^^^

The state row of a set holds the valid, dirty, pending, cost and partition
fields of every way and has no check bits. A changed state bit is not
detected, counted or logged, and the slice uses the row as it finds it:

.. list-table::
   :header-rows: 1

   * - Field changed
     - Outcome
   * - ``valid`` cleared
     - The line is lost without a report. Its occupancy is not given back,
       and a dirty line's writes never reach memory.
   * - ``valid`` set
     - The way's stored tag becomes a line that can hit, with the data that
       the way holds. No occupancy is added.
   * - ``dirty``
     - Set, the line is written back when it is evicted. Cleared, its
       writes are lost on eviction.
   * - ``pending`` set
     - No miss takes the way again. A valid way still hits.
   * - ``cost``, ``part``
     - Taken as written by the next victim choice, and the next eviction
       takes occupancy from the partition now recorded

Unexpected memory responses
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each slice keeps in registers which of its miss entries wait for read data
and which of its write-back entries wait for a B. A miss entry waits for read
data from the cycle after its AR handshake until its second R beat has
arrived. A write-back entry waits for its B from the cycle after the later of
its AW handshake and the handshake of its second W beat, until its B arrives.
A memory that follows the AXI4 rules answers only inside these windows.

An R beat is taken when ``rid`` names a miss entry that waits for read data.
The first beat taken for the entry holds bytes 0 to 31 of the line, and the
second holds bytes 32 to 63, completes the line and ends the wait. ``rlast``
is not used. A first beat with ``rlast`` high is taken as the lower half and
the entry still waits for its second beat, and a second beat with ``rlast``
low completes the line. ``rresp`` of a taken beat poisons its half of the line
as described in `Data errors`_. A B is taken when ``bid`` names a write-back
entry that waits for its B.

Every other R beat and B is unexpected, for example:

* an ``rid`` at or above ``NUM_MSHRS``, or a ``bid`` at or above 16,
* an R beat for a miss entry that is free, that takes its line from a
  write-back entry, a self-fill or a full-line write, or whose AR has not
  completed its handshake,
* a third or later R beat for one AR,
* a B for a write-back entry that is free or still waits for its data, a B
  that comes before both the AW and the second W beat of the entry's write
  have completed their handshakes, and a second B for one write.

An unexpected response is dropped and changes no state of the slice. No fill
buffer, miss entry, write-back entry, order queue or fill queue takes it, and
its ``rdata``, ``rresp``, ``rlast`` and ``bresp`` are ignored, so a dropped
beat poisons no word and a dropped B logs no write-back error. The slice
reports it in the cycle after its handshake (``rready`` and ``bready`` are
always high), and one slice can report an R beat and a B in the same cycle.
Each report is counted in ``STRAY_COUNT``, the first is captured in
``STRAY_FIRST`` with the slice, the channel and the ID, and ``IRQ_STATUS``
bit 4 is set. The register section "Error log" gives the timing.

Because a dropped response changes nothing, a miss entry never has more than
one read order, one copy order or one queued fill, and a write-back entry
never more than one write order. No fill queue or order queue of a slice can
therefore overflow, whatever the memory sends.

The check goes by ID alone. A late response whose ID names an entry that
waits again is taken as that entry's answer. Its data fills the line, or its
B frees the write-back entry while the write is still in flight, so a later
read of the line may reach memory before the write. The real answer then
arrives as an unexpected response and is logged. A logged unexpected
response can therefore mean that data was lost, and the memory should still
be reset with the block.

Error injection for testing
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The testbench injects RAM errors by changing bits of the behavioural RAM
arrays through the simulator's access to design variables. The product has
no port, parameter or define for it. Every array is a ``memory`` variable,
an unpacked array of rows, in instance ``g_array`` of a RAM wrapper, and the
paths below are relative to ``bw_llc``. In builds that map RAMs to macros
the arrays are replaced, and injection is not available there. In the
testbench the arrays are public through its Verilator configuration file.

.. list-table::
   :header-rows: 1
   :widths: 14 50 16 20

   * - RAM
     - Array
     - Row
     - Row width
   * - Tag, way ``w``
     - ``g_slice[s].u_slice.u_pipe.u_lookup.u_tags.g_way[w].u_ram.g_array.memory``
     - ``set``
     - ``TAG_W + TAG_C``
   * - Data, way ``w``
     - ``g_slice[s].u_slice.u_data.g_way[w].u_ram.g_array.memory``
     - ``set``
     - 576
   * - State
     - ``g_slice[s].u_slice.u_pipe.u_lookup.u_state.u_ram.g_array.memory``
     - ``set``
     - ``9 * NUM_WAYS``

``TAG_W`` is ``42 - log2(NUM_SETS)``, and the stored tag is
``line[41:log2(NUM_SETS)]`` (see `Address mapping`_). ``TAG_C``, the number
of tag check bits, is 7, or 6 when ``NUM_SETS`` is 65536. The fields of a row
are as follows, bit 0 being the least significant:

.. list-table::
   :header-rows: 1

   * - RAM
     - Bits
     - Field
   * - Tag
     - ``TAG_W-1:0``
     - Tag
   * - Tag
     - ``TAG_W+TAG_C-1:TAG_W``
     - Check bits ``TAG_C-1`` to 0
   * - Data
     - ``72k+63:72k``
     - Word ``k`` (``k`` = 0 to 7), line bytes ``8k`` to ``8k+7``, byte
       ``8k`` in the low bits
   * - Data
     - ``72k+71:72k+64``
     - Check bits 7 to 0 of word ``k``
   * - State
     - ``9w+8``
     - ``valid`` of way ``w``
   * - State
     - ``9w+7``
     - ``dirty``
   * - State
     - ``9w+6``
     - ``pending``
   * - State
     - ``9w+5:9w+4``
     - ``cost``
   * - State
     - ``9w+3:9w``
     - ``part``

Both codes are Hsiao codes with ``c`` check bits (``TAG_C`` for a tag, 8
for a data word). Data bit ``i`` has a column, an odd-weight value of ``c`` bits: the
columns are taken in order, all values of weight 3 in ascending order, then
all of weight 5 in ascending order, and so on, so data bit 0 has column
``0b111``. Check bit ``j`` is the XOR of the data bits whose column has bit
``j`` set. The syndrome is the stored check bits XOR those computed from the
stored data. A syndrome equal to a data bit's column corrects that bit, a
syndrome with one bit set is an error in that check bit, and any other
nonzero syndrome is uncorrectable. One changed bit in a code word is
therefore corrected and reported with the syndrome of that bit, and two
changed bits are uncorrectable with the XOR of their two syndromes. Three or
more changed bits in one code word have no specified outcome. A poisoned
word is stored with check bits 1 and 0 inverted, so its syndrome is 0x03.

The outcome is specified for a change made while the slice is idle: every
accepted request of the slice has its answer, every miss and self-fill of
the slice has its fill in the commit record, and the slice has shown no
commit record for the last four cycles. A change made while an op of the
same set is in the slice's pipeline has no specified outcome. A change to a RAM of a way that
is not on has no specified outcome, because the RAM loses its contents
while shut down.

A stuck tag bit is the exception. The testbench holds a bit of one tag row
at a fixed value by writing the bit back in every cycle after the row has
been written. Every op of the set then completes, and when the set holds no
other error, ``TAG_CORR_COUNT`` and ``TAG_UNCORR_COUNT`` have grown by the
same number once the traffic ends (see `Tag errors`_). The order in which the ops of the set meet the
bit is not specified.

Partitions
~~~~~~~~~~

``PART_MAP`` maps each of the 64 ``AxUSER`` values to a partition. The
partition of a request is looked up when the request is accepted. A fill
records the partition of the request that allocated the miss, and a self-fill
keeps the partition already recorded.

Maintenance
~~~~~~~~~~~

The maintenance engine cleans, invalidates or cleans and invalidates the
lines of one scope while the slave ports keep running. You write the bounds
(``MAINT_ADDR`` and ``MAINT_END``) when the scope is a range, then write
``MAINT_CMD`` with the operation and the scope, which starts the operation.
``MAINT_STATUS`` shows it busy until it is done, and the done event sets
``IRQ_STATUS`` bit 2.

.. list-table:: Operations
   :header-rows: 1

   * - Operation
     - Effect on a line in scope
   * - Clean
     - A dirty line is written to memory and stays valid and clean. A clean
       line is left alone.
   * - Invalidate
     - The line is dropped. Dirty data is discarded and never written.
   * - Clean-invalidate
     - A dirty line is written to memory and dropped. A clean line is
       dropped.

.. list-table:: Scopes
   :header-rows: 1

   * - Scope
     - Lines in scope
   * - Range
     - Every line from the line of ``MAINT_ADDR`` to the line of
       ``MAINT_END``, both included
   * - Partition
     - Every valid line whose recorded partition (the partition that
       allocated it) equals ``MAINT_CMD.PART``, in any way, whatever the
       way masks say now
   * - All
     - Every valid line

The engine sends maintenance ops into the tag pipelines of the slices, where
they enter stage A round-robin with the four port inputs, behind fills and
replays. An idle slice takes one op per cycle, and under traffic each of the
five inputs keeps its round-robin share. Maintenance ops hold at most four of
the eight replay-queue slots, counting the new ones between stages A and D,
so port requests always have the other four. While the engine offers an op
that may still take a slot, a port request is admitted only when a slot is
left free beyond it, so port requests that wait for the ways of a busy set
cannot take every slot as it frees and hold the walk back. A range of at most ``NUM_SETS *
NUM_WAYS`` lines is sent as one op per line, in ascending line order, each to
the line's home slice. A larger range, and every partition or whole-cache
operation, is a set walk: every slice gets one op for each of its sets in
ascending set order, and the op acts on the ways of the set whose line is in
scope.

A maintenance op is decided at the commit point like any other op. It acts
on a valid way whose tag decodes without error. A way with an uncorrectable
tag is invalid (see `Memory errors and ECC`_) and never in scope. A way is to
be acted on when it is in scope and, for clean, dirty. The op replays, and
changes nothing, in these cases:

* A line op whose line has a live miss entry (a miss or a self-fill), or
  whose line has an older op in the replay queue. It waits for a fill to
  commit in its slice, or for its place in line order, like a read.
* A set op that finds any pending way in its set, in scope or not. It waits
  for a fill of its set to commit. Because the line of a pending way is
  not known until its fill, the op never skips such a way and never frees
  it. While the set op waits, it fences its set: every later read, write
  or line op of the set replays for line order until the set op has
  committed with outcome maintenance (see `Cache behaviour`_), so no new miss
  can make another way of the set pending and the wait ends within one
  memory round trip.
* Either op that finds a tag error on a valid way of the set. It handles
  the error like a read or write does (see `Memory errors and ECC`_).

A line op acts on its line's way. A set op carries a start way, which is 0
for the first op of each set, and acts only on ways at or above it. Among
those, it acts on a group of the ways to be acted on, chosen as follows. The
lead way is the lowest-numbered such way, and the group is every such way
at or above the start way whose recorded partition equals the lead way's.

.. list-table:: What one op does
   :header-rows: 1

   * - Operation
     - Ways changed by one set op
     - Write-back
   * - Clean
     - The lead way becomes clean
     - The lead way
   * - Invalidate
     - Every way of the group becomes invalid and clean
     - None
   * - Clean-invalidate
     - The clean ways of the group, and the lowest-numbered dirty way of the
       group, become invalid and clean
     - That dirty way, if the group has one

When ways to be acted on are left above the lead way after a set op, the
engine sends another op for the same set whose start way is one above the
lead way. A set with several dirty lines in scope is therefore entered once
for each further write-back and once more for each further partition, and
at most ``NUM_WAYS`` times in all, even while traffic writes the ways that
earlier ops of the set cleaned. A way below the start way that traffic makes
dirty again after its op has committed is outside the operation, as the
section below states for every line.
A line that is written back goes to a write-back entry exactly as a dirty
victim does, with its poisoned words (see `Memory errors and ECC`_), and a
later miss on the line takes it from that entry within the window given in
`Write-back buffer`_. An invalidated line keeps its cost bits, which no
victim choice reads while the way is invalid. Maintenance ops change no
cost, no LFSR, no history counter and no hit or miss counter. Every line that
an op invalidates leaves the occupancy of its recorded partition.

The operation is done when every op has committed with outcome maintenance
and every write-back entry that held a line, in any slice, in the cycle
after the last of those commits has received its B. The cycle of done is
the second cycle after the last commit or, when later, the cycle after the
last of those B handshakes. Done therefore also
covers dirty lines of the scope that traffic evicted during the walk. From
the cycle after the cycle of done, ``MAINT_STATUS.BUSY`` is clear and
``MAINT_STATUS.DONE`` and ``IRQ_STATUS`` bit 2 are set, as ``WAY_STATUS``
changes in the cycle after a transition completes. A read or a refusal
check whose setup phase is in the cycle of done still finds ``BUSY`` set. A write-back that receives an error response,
or carries poisoned words with ``wstrb`` low, still counts as written for
done. Such a write-back is logged and raises the interrupt as section
`Memory errors and ECC`_ states, so you read the write-back error log to
learn that memory does not hold that line.

Ports and maintenance on one line
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Maintenance holds no line against traffic, so a read or write of a line in
scope may commit before or after the maintenance op of that line. The order
is free, and each outcome follows the commit order:

.. list-table::
   :header-rows: 1

   * - Request
     - Maintenance op commits first
     - Request commits first
   * - Read
     - After clean, a hit. After an invalidate or a clean-invalidate, a
       miss that fetches the line by the rule of `Write-back buffer`_, so
       from a write-back entry of the line within its window and otherwise
       from memory. After clean-invalidate the data is the line's as the op
       found it, except that a poisoned word read from the write-back entry
       is answered with SLVERR, while memory kept its own data for that
       word. After invalidate of a dirty line, its data is gone.
     - A hit or a miss as usual, and the op then acts on the line as it
       finds it
   * - Write
     - The write makes the line dirty again after a clean, or allocates it
       again after an invalidation
     - The op writes back (clean, clean-invalidate) or discards
       (invalidate) the written data

A read or write accepted after software has seen ``MAINT_STATUS.DONE``
commits after every op of the operation. After done of a clean or
clean-invalidate, memory holds, for every line in scope that was dirty when
its op committed, the data that line held at that commit.

Way power-down
~~~~~~~~~~~~~~

You can power down ways of the cache, and power them up again, while the
ports keep running. A way is powered down in every slice at once. A way that
is off holds no line, takes no allocation, and its tag and data RAMs are shut
down, so that the integration can switch off their supply. ``WAY_ENABLE``
holds the ways that you want on. Every accepted write to it starts a
transition from the ways that are on to the written set. Ways that the write
clears are leaving ways, and ways that it sets are joining ways. A write
may set and clear ways at once, and both halves then run in parallel.

Each way is in one of four states, which ``WAY_STATE`` shows:

.. list-table::
   :header-rows: 1

   * - State
     - Looked up
     - Eligible as victim
     - RAMs
     - ``way_power_req``
   * - On
     - yes
     - yes
     - running
     - high
   * - Draining
     - yes, until the drain is done
     - no
     - running until the drain is done, then shut down
     - high until the drain is done, then low
   * - Off
     - no
     - no
     - shut down
     - low
   * - Waking
     - no
     - no
     - shut down until power-good, then running
     - high

A way that is looked up takes part in the tag compare, so its lines still
hit, take write hits and self-fills, and are acted on by maintenance ops.
A way that is not looked up never hits, and its lines are invalid. The
eligible ways of a miss (see `Replacement`_) are the ways of the requester's
partition mask that are on and not pending. The decrement by the smallest
eligible cost and the victim search take only those ways, and the search
start ``(lfsr[7:0] * NUM_WAYS) >> 8`` still counts over every way of the
build. Tags of ways that are not looked up are never checked, so a woken tag
RAM with unknown contents raises no tag error.

Cycles of a transition
^^^^^^^^^^^^^^^^^^^^^^

Cycle ``t`` below is the access phase of the accepted ``WAY_ENABLE`` write,
the cycle whose closing edge samples ``psel``, ``penable`` and ``pready``
high. The synchronized power-good of a way in cycle ``c`` is the value of
its ``way_power_ack`` bit sampled at the edge that starts cycle ``c - 1``.
An op that leaves the decision stage in cycle ``c`` (its commit record's
cycle) uses the way states of cycle ``c - 1``, as it uses the way masks.

* From cycle ``t + 1``, ``WAY_ENABLE`` reads the new value,
  ``WAY_STATUS.BUSY`` is set, the leaving ways are draining and the joining
  ways are waking. An op that commits in cycle ``t + 2`` or later therefore
  never chooses a leaving way as its victim. ``way_power_req`` of a joining
  way rises in cycle ``t + 2``.
* The maintenance engine then runs a drain, a clean-invalidate set walk of
  every slice that acts on the leaving ways only. Its ops are set ops as
  section `Maintenance`_ describes them, with every rule given there: a set
  op acts on a valid leaving way whose tag decodes without error, waits and
  fences its set while any way of the set is pending, and re-enters a set
  until no leaving way of it is valid. A leaving way that is pending when the
  walk reaches its set is therefore written back, or dropped when clean,
  after its fill. The drain's ops appear in the commit record like the ops
  of a software set walk. The drain is done in cycle ``X``, which is
  ``C + 2`` or, when later, the cycle after the last B handshake of the
  write-back entries that held a line, in any slice, in cycle ``C + 1``.
  ``C`` is the cycle in which the last op of the drain commits with outcome
  maintenance. A software operation's done is decided by the same rule. No
  leaving way then holds a valid line. With no request at the slave ports
  from cycle ``t`` on and none outstanding, a drain in which every set of
  every slice takes one op, no op replays and the leaving ways of a slice
  hold at most one dirty line has its last op commit by cycle
  ``t + 6 + NUM_SETS``.
* From cycle ``X + 1`` the leaving ways are no longer looked up and their
  RAMs are shut down in every slice. Their ``way_power_req`` falls in cycle
  ``X + 2``. A leaving way is off from cycle ``c + 1``, where ``c`` is the
  first cycle at or after ``X + 1`` in which its synchronized power-good is
  low.
* Let ``P`` be the first cycle at or after ``t + 1`` in which the
  synchronized power-good of a joining way is high. Its RAMs leave shutdown
  in cycle ``P + 1``, and the way is on, looked up and eligible, from cycle
  ``P + 1 + WAKE``, where ``WAKE`` is the value of ``WAY_WAKE`` in cycle
  ``P``. The first op that can choose it as a victim commits in cycle
  ``P + 2 + WAKE`` or later. Its lines are invalid, because a drain leaves
  every line of a way invalid and the reset walk clears every way.
* The transition completes in cycle ``Q``, the first cycle at or after
  ``t + 1`` in which no way is draining or waking. From cycle ``Q + 1``
  ``WAY_STATUS.BUSY`` is clear, ``WAY_STATUS.DONE`` is set and
  ``IRQ_STATUS`` bit 5 is set. A write that neither sets nor clears a way
  completes in cycle ``t + 1``.

A transition with no leaving way runs no drain. A transition waits for
power-good without a limit, and ``WAY_STATE`` and ``WAY_POWER`` show which
way it waits for. The drain sets neither ``MAINT_STATUS.BUSY`` nor
``MAINT_STATUS.DONE`` nor ``IRQ_STATUS`` bit 2.

Power-good changes the state of a way in two cases only: a draining way
whose RAMs are shut down becomes off when it falls, and a waking way whose
RAMs are shut down leaves shutdown when it rises. The integration must keep
the supply of a way on while its ``way_power_req`` is high, and may switch it
off only after the request falls. The changes listed in section
`Supply faults`_ are supply faults, and any other change is ignored.

No data is lost in a transition. A draining way takes only two kinds of
fill: the fill of a miss that chose it as its victim and committed by cycle
``t + 1``, and the self-fill of a line that it holds. Every dirty line it
holds is written back through the write-back buffer before its RAMs are
shut down. After the drain has passed a set, the leaving ways of that set
are invalid and stay invalid.

Supply faults
^^^^^^^^^^^^^

A supply fault is one of the following changes of the synchronized
power-good of way ``w`` between cycle ``c - 1`` and cycle ``c``:

* a fall while, in cycle ``c``, the way is on, draining with its RAMs still
  running (``c`` at most ``X``), or waking with its RAMs out of shutdown
  (``c`` at least ``P + 1``),
* a rise while, in cycle ``c``, the way is off.

A fault sets bit ``w`` of ``WAY_FAULT`` and ``IRQ_STATUS`` bit 6 from cycle
``c + 2``, where the edge that first samples the new value on the
``way_power_ack`` pin starts cycle ``c - 1``. A fault and a write that clears
its bit in one cycle leave the bit set. A fault changes nothing else. The way
keeps its state, a transition goes on by the cycles above, and the falls and
rises that the handshake expects are read as before.

The block cannot tell whether the supply really failed, so it goes on using
the RAMs of a way whose power-good fell. Its lines still hit, and their tags
and data are what the RAMs return. When the supply did fail, those contents
are lost, and tag and data errors found in them are handled, counted and
logged as section `Memory errors and ECC`_ describes. To take such a way out
of use, write ``WAY_ENABLE`` without it. The drain then invalidates its clean
lines and writes back its dirty lines with the data that the RAMs return,
poisoned where a word is uncorrectable, so that the write-back is logged. The
way becomes off in cycle ``X + 2``, because its power-good is already low
when its RAMs are shut down. Once the supply is good again, clear the bit and
write ``WAY_ENABLE`` with the way set: it wakes as any joining way does, with
every line invalid. A rise while a way is off needs no action. The way stays
off, and a later write that makes it join finds its power-good high, so its
``P`` is ``t + 1``.

Refused writes
^^^^^^^^^^^^^^

The checks below use the register values of the setup phase, as for every
register, so a check in the transfer right after an accepted ``WAY_ENABLE``
write already sees the transition busy. ``ON`` is the value that
``WAY_ENABLE`` held before the last accepted write, and ``NEW`` the value it
holds now. While no transition is busy they are equal. A way that is on and
not draining is a way of ``ON & NEW``.

A write to ``WAY_ENABLE`` is refused with PSLVERR, and changes nothing,
when:

* a transition is busy (``WAY_STATUS.BUSY``),
* a maintenance operation is busy (``MAINT_STATUS.BUSY``),
* ``INIT_STATUS`` bit 0 is clear,
* the merged value has no way of the build set,
* some partition ``p`` below ``NUM_PARTS`` would keep no way that is on both
  before and after the transition, that is ``WAY_MASK[p] & ON & value`` is
  zero.

A write to ``WAY_MASK[p]`` is refused when the merged value has no way of
``ON & NEW``. A write to ``MAINT_CMD`` is refused while a transition is
busy, as it is while another operation runs. Together these rules keep an
eligible way in every partition's mask in every cycle, so a miss never waits
for a way that only a later event could make eligible.

Power ports
^^^^^^^^^^^

``way_power_req`` and ``way_power_ack`` have one bit per way of the build,
each shared by that way's RAMs in every slice. ``way_power_req`` is
registered. ``way_power_ack`` comes from the end of the integration's switch
chain and is synchronized by two flops before any logic reads it, so it may
change at any time. Its setup and hold are not timed. A way's RAMs may have
their supply switched off only while its ``way_power_req`` is low, and
``way_power_ack`` must rise only once the supply is good. ``WAY_WAKE`` must
cover the time from power-good to a RAM that can be accessed. The block
contains no supply switch and has one supply in its layout. The switches
and their power intent belong to the integration.

While its RAMs are shut down, a way's RAM wrappers hold the chip enable of
the RAMs low and drive zero on their read data, so a switched-off RAM never
reaches the way multiplexer or the tag compare. A RAM loses its contents
while shut down.

Reset
^^^^^

At every reset edge each way becomes waking, and ``way_power_req`` is high
from the cycle after it. A reset in mid-transition abandons the transition
with the traffic, and a way's RAMs stay shut down until its power-good is
seen again. After reset every way wakes as a joining way does, with ``P``
the first cycle at or after cycle 1 in which its synchronized power-good is
high. ``WAKE`` is the value of ``WAY_WAKE`` in cycle ``P``, which is the
reset value 64 unless a write has changed it by then. ``INIT_STATUS`` bit 1
is set from cycle ``W + 1``, where ``W`` is the first cycle in which every
way is on.
``WAY_STATUS.BUSY`` stays clear and no interrupt is raised for this wake.

Registers
---------

The register map is in the register section below. Every register is 32 bits
wide at a word-aligned offset. A write whose value is refused, a write to a
read-only register and an access to an unmapped offset complete with PSLVERR
and change nothing. A write takes effect in the second cycle after the cycle
in which ``psel``, ``penable`` and ``pready`` are all high.

.. include:: registers.rst

Reset and initialization
------------------------

The block has one clock and one reset, and no part of it can be reset alone.
Reset clears every control state. ``rst_n`` is sampled at the rising edge of
``clk`` and passes two registers before it reaches the logic, so an edge that
samples ``rst_n`` low resets the logic at the edge two cycles later. Such an
edge is called a reset edge below. One edge that samples ``rst_n`` low is
enough to reset the block, also from an unknown state. The testbench holds it
low for eight cycles. Every transaction in flight is abandoned, also on the
memory ports (see `Ports`_).

The ports close before the logic behind them is reset. The outputs in the
table are low in the two cycles after every edge that samples ``rst_n`` low,
so no handshake completes in those cycles, although the logic still runs in
the first of them. No port completes a handshake at a reset edge, and no port
shows state from before a reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Outputs low in the two cycles after every edge that samples ``rst_n``
       low
   * - Slave ports
     - ``awready``, ``wready``, ``arready``, ``bvalid``, ``rvalid``
   * - Memory ports
     - ``awvalid``, ``wvalid``, ``arvalid``, ``bready``, ``rready``
   * - APB port and interrupt
     - ``pready``, ``irq``

From an unknown state, these outputs are known from the cycle that starts at
the first edge that samples ``rst_n`` low, and ``rlast`` and ``pslverr`` from
the cycle after the first reset edge. Outside reset the memory ports' ``bready`` and
``rready`` are high.

An APB transfer that meets a reset waits in its access phase with ``pready``
low. The block decodes a transfer in its setup phase, and decodes it again in
the first access cycle after a reset edge, because a decision taken at a reset
edge is lost. The transfer then completes after the reset as any other
transfer does, with the register contents of the cycle in which it was
decoded. The master must hold ``paddr``, ``pwrite``, ``pwdata`` and ``pstrb``
through the access phase, as APB requires.

After reset each slice writes every state row invalid and every history
counter to 1. Cycle 0 below is the cycle that starts at the first edge that
samples ``rst_n`` high. The outputs in the table are low up to cycle 0. The
last reset edge ends cycle 0, and the logic runs from the edge that ends
cycle 1. In cycle 1 the logic is in its reset state, so the valids, ``irq``,
the slave port readys and ``pready`` are low, and ``bready`` and ``rready`` of
the memory ports are high. ``pready`` is high from cycle 2. An APB transfer
whose setup phase is in cycle 0 or 1 therefore completes in cycle 2, the first
cycle whose closing edge samples ``psel``, ``penable`` and ``pready`` high,
and one whose setup phase is in cycle 2 completes in cycle 3. The slave ports
accept nothing until every slice has finished and every
way is on (``INIT_STATUS`` bit 0, see `Way power-down`_). An AR or AW held
valid from cycle 0 is accepted in cycle ``max(max(NUM_SETS, HIST_ENTRIES / 32)
+ 3, W + 2)``, the cycle whose closing edge samples both ``valid`` and
``ready`` high, where ``W`` is the first cycle in which every way is on.
When every ``way_power_ack`` bit is high through the reset, ``W`` is 66 and
the first term decides in every build that the tests run. A maintenance start is refused until ``INIT_STATUS`` bit 0 is set, and a
reset abandons a running maintenance operation.

When ``rst_n`` is low at one edge only, that edge starts the cycle before
cycle 0, and the edge that ends cycle 0 is the only reset edge. Every rule and
figure above holds for this case too.

Commit record
-------------

Each slice exposes the record of the operation that leaves its decision stage
in every cycle. It is the testbench's observation point and has no port. The
signals are ``commit_valid`` and ``commit`` in instance
``g_slice[s].u_slice`` of ``bw_llc``. Because the logic runs until the first
reset edge, ``commit_valid`` can be high in the two cycles after the first
edge that samples ``rst_n`` low. Those records belong to operations that the
reset abandons, and after a reset of one cycle they fall in the cycle before
cycle 0 and in cycle 0. ``commit`` is a packed ``bw_pkg::commit_t``, most
significant field first:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``kind``
     - 3
     - 0 read, 1 write, 2 fill, 3 maintenance
   * - ``outcome``
     - 3
     - 0 hit, 1 merge, 2 miss, 3 self-fill, 4 replay, 5 fill, 6 maintenance
   * - ``src``
     - 2
     - For a miss and a fill, where the line comes from: 0 memory, 1
       write-back buffer, 2 self-fill, 3 full-line write
   * - ``evict``
     - 1
     - A dirty victim was sent to the write-back buffer
   * - ``line``
     - 42
     - Line address
   * - ``tag``
     - 10
     - Response tag: port (2), write (1), reorder entry (7)
   * - ``seq``
     - 12
     - Acceptance number of the request on its port and direction, counted
       from 0 after reset, AR and AW separately, wrapping
   * - ``way``
     - 4
     - Way hit, chosen or filled
   * - ``mshr``
     - 6
     - Miss entry allocated, merged into or filled
   * - ``stash``
     - 1
     - For a write, the write is a stash (see `Stash writes`_), whatever
       its outcome, a self-fill included. For a fill, the miss of a stash
       allocated the entry, so the fill writes the stash cost. Zero for
       reads, maintenance ops and the fill of a self-fill.

``way`` and ``src`` are defined for hits, misses, self-fills and fills. For a
merge, ``mshr`` names the entry and the other two fields carry no meaning.

A maintenance op has kind 3 and outcome 6, or 4 when it replays. ``src`` is 0
for a line op and 1 for a set op. For a line op, ``line`` is its line. For a
set op, ``line`` holds the set in its low ``log2(NUM_SETS)`` bits, the start
way in the next four bits and zero above. ``evict`` marks a write-back and ``way`` then names the way written
back. Otherwise ``way`` names the lead way, or is 0 when the op acted on no
way. ``tag``, ``seq`` and ``mshr`` are 0.

A replayed operation appears with outcome replay every time it reaches the
decision stage. Every accepted supported request appears exactly once with
another outcome. A fill appears once with kind fill, and a maintenance op
once with outcome maintenance.
