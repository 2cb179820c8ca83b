The register block is an APB4 slave with no wait states outside reset.
``pready`` is high in every cycle but those around a reset (see `Reset and
initialization`_), so each transfer takes one setup and one access cycle. The
block decodes the address and samples the read data in the setup phase, and
returns them, with ``pslverr``, in the access phase. A read therefore returns
the register contents of the setup-phase cycle. A transfer that a reset
stalls is decoded again after it. ``pprot`` is not checked.

A write with some ``pstrb`` bits low keeps the unselected bytes of the
register, and the checks below apply to the merged value. Reserved bits read
as zero and ignore writes. A write is refused with PSLVERR, and the register
keeps its value, when:

* the offset is unmapped or not word aligned (reads answer PSLVERR too),
* the register is read-only,
* the merged value breaks a rule given in the tables below.

An accepted write takes effect in the second cycle after the access phase,
when the new configuration reaches the slices. The register itself holds the
new value from the cycle after the access phase, so a read or a check in the
next transfer already sees it.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 16 40

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x4257_4C43
     - Block identifier ("BWLC")
   * - 0x004
     - ``BUILD``
     - RO
     - by build
     - Build parameters, see below
   * - 0x008
     - ``INIT_STATUS``
     - RO
     - 0
     - Bit 0: every slice has finished its reset walk and every way is on
       after reset. Bit 1: every way is on after reset. Bits 8 + s: slice s
       has finished. Bits of slices at or above ``NUM_SLICES`` read as zero.
       Every bit stays set until the next reset, also while ways are
       powered down.
   * - 0x00C
     - ``QDEPTH_WEIGHT``
     - RW
     - 0
     - Bits 7:0, discount of a core read miss in issued instructions for
       each request in flight at its memory read (see the interface
       specification, section "Queue depth weighting"). Every value is
       accepted.
   * - 0x010
     - ``POLICY_MODE``
     - RW
     - 0
     - Bits 1:0: 0 automatic, 1 CS forced on, 2 CS forced off. 3 is refused.
   * - 0x014
     - ``THRESH_INIT``
     - RW
     - 128
     - Bits 15:0. Every accepted write loads the value into the stored
       threshold of every slice, also when the value is unchanged. A read
       returns the last accepted value, not the live threshold.
   * - 0x018
     - ``THRESH_LIMITS``
     - RW
     - 0x0400_0010
     - Bits 15:0 lower limit (16), bits 31:16 upper limit (1024). A lower
       limit above the upper one is refused.
   * - 0x01C
     - ``BAND``
     - RW
     - 0x0400_0200
     - Bits 15:0 low edge (512), bits 31:16 high edge (1024) of the
       high-cost count. A low edge above the high edge is refused.
   * - 0x020
     - ``PERIOD``
     - RW
     - 14
     - Bits 4:0, log2 of the period in counted misses. Values outside 4 to 16
       are refused.
   * - 0x024
     - ``TOLERANCE``
     - RW
     - 1
     - Bits 15:0, largest difference of two period averages that leaves CS on
       in automatic mode
   * - 0x028
     - ``IO_COST``
     - RW
     - 0
     - Bit 0: I/O read misses are high cost (1) or low cost (0)
   * - 0x02C
     - ``STASH_ENABLE``
     - RW
     - 1
     - Bit 0: I/O writes may ask for a stash (see the interface
       specification, section "Stash writes")
   * - 0x030
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Interrupt causes, see below. Writing 1 clears a bit.
   * - 0x034
     - ``IRQ_ENABLE``
     - RW
     - 0
     - One enable per ``IRQ_STATUS`` bit
   * - 0x038
     - ``THRESH_SCOPE``
     - RW
     - 0
     - Bit 0: the threshold controller of a fill is controller 0 (0, slice
       scope) or that of the partition of its miss entry (1, partition
       scope). Every accepted write restarts every controller, also when the
       value is unchanged (see the interface specification, section
       "Threshold controllers").
   * - 0x03C
     - ``THRESH_SELECT``
     - RW
     - 0
     - Bits 3:0, the partition whose controller ``SLICE_STATUS`` shows in
       partition scope. A value at or above ``NUM_PARTS`` is refused.
   * - 0x040 + 4p
     - ``WAY_MASK[p]``
     - RW
     - all ways
     - Bits ``NUM_WAYS``-1:0, ways that misses of partition p may take.
       Higher bits read as zero. A mask without a way that is on and not
       draining is refused (see below). For p at or above ``NUM_PARTS`` the register reads as zero
       and every write is refused.
   * - 0x080 + 4r
     - ``PART_MAP[r]``
     - RW
     - 0
     - r = 0 to 7. Bits 4f+3:4f hold the partition of ``AxUSER`` value
       8r + f. A write with any field at or above ``NUM_PARTS`` is refused.
   * - 0x0C0 + 4s
     - ``SLICE_STATUS[s]``
     - RO
     - 0
     - s = 0 to 7. Bits 15:0 live threshold and bit 16 effective CS state of
       the controller that misses of partition ``THRESH_SELECT`` use in
       slice s, bit 17 reset walk finished, bits 24:18 in-flight count of
       the slice's memory port. Slices at or above ``NUM_SLICES`` read as
       zero.
   * - 0x100
     - ``MAINT_CMD``
     - RW
     - 0
     - Maintenance command. An accepted write starts an operation, see
       below.
   * - 0x104
     - ``MAINT_ADDR_LO``
     - RW
     - 0
     - Range start, byte address bits 31:0. Bits 5:0 read as zero.
   * - 0x108
     - ``MAINT_ADDR_HI``
     - RW
     - 0
     - Bits 15:0 hold range start address bits 47:32
   * - 0x10C
     - ``MAINT_END_LO``
     - RW
     - 0
     - Range end, byte address bits 31:0. Bits 5:0 read as zero.
   * - 0x110
     - ``MAINT_END_HI``
     - RW
     - 0
     - Bits 15:0 hold range end address bits 47:32
   * - 0x114
     - ``MAINT_STATUS``
     - RO, W1C
     - 0
     - Bit 0 ``BUSY`` (RO), bit 1 ``DONE`` (W1C). Writes are accepted and
       leave ``BUSY`` alone.
   * - 0x140
     - ``ERR_CORR_COUNT``
     - RW
     - 0
     - Corrected data words, saturating. A write clears the count.
   * - 0x144
     - ``ERR_UNCORR_COUNT``
     - RW
     - 0
     - Uncorrectable data words, saturating. A write clears the count.
   * - 0x148
     - ``ERR_FIRST_LOC``
     - RO
     - 0
     - First uncorrectable data word: bits 15:0 set, 19:16 way, 22:20 word,
       26:24 slice
   * - 0x14C
     - ``ERR_FIRST_SYND``
     - RO
     - 0
     - Bits 7:0, syndrome of the first uncorrectable data word
   * - 0x150
     - ``ERR_STATUS``
     - W1C
     - 0
     - Error log flags, see below
   * - 0x154
     - ``WB_ERR_ADDR_LO``
     - RO
     - 0
     - Byte address bits 31:0 of the first logged write-back error (bits 5:0
       read as zero)
   * - 0x158
     - ``WB_ERR_ADDR_HI``
     - RO
     - 0
     - Bits 15:0 hold address bits 47:32
   * - 0x160
     - ``TAG_CORR_COUNT``
     - RW
     - 0
     - Corrected tag errors, saturating. A write clears the count.
   * - 0x164
     - ``TAG_UNCORR_COUNT``
     - RW
     - 0
     - Uncorrectable tag errors, saturating. A write clears the count.
   * - 0x168
     - ``TAG_FIRST_LOC``
     - RO
     - 0
     - First uncorrectable tag error: bits 15:0 set, 19:16 way, 26:24 slice,
       bit 28 the dropped line was dirty
   * - 0x16C
     - ``TAG_FIRST_SYND``
     - RO
     - 0
     - Bits 7:0, syndrome of the first uncorrectable tag error
   * - 0x170
     - ``TAG_ERR_STATUS``
     - W1C
     - 0
     - Tag error log flags, see below
   * - 0x174
     - ``STRAY_COUNT``
     - RW
     - 0
     - Unexpected memory responses (R beats and Bs), saturating. A write
       clears the count.
   * - 0x178
     - ``STRAY_FIRST``
     - RO
     - 0
     - First unexpected memory response: bits 5:0 ID, bit 8 channel (0 R,
       1 B), bits 14:12 slice
   * - 0x17C
     - ``STRAY_STATUS``
     - W1C
     - 0
     - Unexpected response log flags, see below
   * - 0x180
     - ``WAY_ENABLE``
     - RW
     - all ways
     - Bits ``NUM_WAYS``-1:0, ways that you want on. An accepted write
       starts a transition (see the interface specification, section "Way
       power-down"). Higher bits read as zero. The refusals are listed
       below.
   * - 0x184
     - ``WAY_STATUS``
     - RO, W1C
     - 0
     - Bit 0 ``BUSY`` (RO): a transition is in progress. Bit 1 ``DONE``
       (W1C): the last transition has completed. An accepted ``WAY_ENABLE``
       write clears ``DONE`` too. Writes are accepted and leave ``BUSY``
       alone.
   * - 0x188
     - ``WAY_STATE``
     - RO
     - waking
     - Bits 2w+1:2w, state of way w: 0 off, 1 waking, 2 draining, 3 on.
       Ways at or above ``NUM_WAYS`` read as zero.
   * - 0x18C
     - ``WAY_POWER``
     - RO
     - requests set, power-good by pins
     - Bits 15:0 ``way_power_req``, bits 31:16 synchronized power-good, one
       bit per way. Ways at or above ``NUM_WAYS`` read as zero.
   * - 0x190
     - ``WAY_WAKE``
     - RW
     - 64
     - Bits 15:0, settle time in cycles between a way's RAMs leaving
       shutdown and its first access
   * - 0x194
     - ``WAY_FAULT``
     - W1C
     - 0
     - Bits ``NUM_WAYS``-1:0, one per way: a supply fault was seen on the
       way's power-good (see the interface specification, section "Supply
       faults"). Writing 1 clears a bit. Higher bits read as zero.
   * - 0x1000 + 32p
     - partition counters
     - RO
     - 0
     - See below
   * - 0x1200 + 8p
     - ``STASH_LO[p]``, ``STASH_HI[p]``
     - RO
     - 0
     - Stash allocations of partition p, see below

Any offset not listed answers PSLVERR.

.. list-table:: ``BUILD`` fields
   :header-rows: 1

   * - Bits
     - Value
   * - 3:0
     - ``NUM_SLICES``
   * - 8:4
     - ``NUM_WAYS``
   * - 13:9
     - log2(``NUM_SETS``)
   * - 20:14
     - ``NUM_MSHRS``
   * - 25:21
     - ``NUM_PARTS``
   * - 30:26
     - log2(``HIST_ENTRIES``)

Cost learning settings
~~~~~~~~~~~~~~~~~~~~~~

``POLICY_MODE``, ``THRESH_LIMITS``, ``BAND``, ``PERIOD``, ``TOLERANCE`` and
``IO_COST`` act in every slice from the second cycle after the access phase,
and so does the stored threshold written through ``THRESH_INIT``.
``QDEPTH_WEIGHT`` reaches the slices in the same cycle, but a fill takes the
weight of the cycle in which its last R beat is taken, not that of its
commit cycle.

A period ends at the counted miss that brings the count to ``2^PERIOD`` or
beyond, with ``PERIOD`` as it is in that miss's commit cycle. When you lower
``PERIOD`` so that ``2^PERIOD`` is at most one above the count already
reached, the next counted miss ends the period.
The period end is computed from the values of that commit cycle: the live
threshold, the limits and the band for the step, ``PERIOD`` for the average
and ``TOLERANCE`` for the comparison. The new stored threshold and the new
automatic CS state take effect in the second cycle after the commit. A
``THRESH_INIT`` write that takes effect in the first or second cycle after the
commit replaces the stepped threshold. One that takes effect in the commit
cycle itself gives the live threshold from which the step is taken. The
automatic CS state is decided at every period end, also while a forced mode is
selected, so it is current when you return to automatic mode.

``THRESH_SCOPE`` and ``THRESH_SELECT`` also act in every slice from the
second cycle after the access phase. The interface specification, section
"Threshold controllers", says which controller a fill uses and what a scope
write restarts.

``SLICE_STATUS`` and ``INIT_STATUS`` show each slice's state as the register
block registered it in the cycle before the setup phase. The in-flight count
that a read with its setup phase in cycle ``t`` returns is therefore the
count of cycle ``t - 1``, as the interface specification defines it in
section "Queue depth weighting". In partition scope
``SLICE_STATUS[s]`` shows controller ``THRESH_SELECT`` of slice s, and in
slice scope controller 0, whatever the select. The live threshold and CS
state registered in a cycle are those that a fill of the selected partition
committing in that cycle would use. A read whose setup phase is in the cycle
after a restart or a ``THRESH_INIT`` load takes effect, or later, therefore
shows the new values. A read whose setup phase is in cycle ``a + 3`` or
later, where ``a`` is the access phase of a ``THRESH_SELECT`` or
``THRESH_SCOPE`` write, shows the new choice, and the transfer right after the
write still shows the old one.

Interrupts
~~~~~~~~~~

The ``irq`` output is high while any bit of ``IRQ_STATUS`` and the same bit of
``IRQ_ENABLE`` are both set. A status bit is set in the second cycle after the
event that a slice reports. When an event and a write that clears its bit meet
in one cycle, the bit stays set. A write to ``IRQ_STATUS`` or ``IRQ_ENABLE``
changes ``irq`` in the first cycle after the access phase.

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE`` bits
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - A write-back carried poisoned words or received an error response
   * - 1
     - An uncorrectable data error was found
   * - 2
     - A maintenance operation is done
   * - 3
     - An uncorrectable tag error was found
   * - 4
     - An unexpected memory response was dropped
   * - 5
     - A way power transition has completed
   * - 6
     - A supply fault was seen on a way's power-good (``WAY_FAULT``)

Maintenance registers
~~~~~~~~~~~~~~~~~~~~~

The operations and scopes are described in the interface specification,
section "Maintenance".

.. list-table:: ``MAINT_CMD`` fields
   :header-rows: 1

   * - Bits
     - Name
     - Values
   * - 1:0
     - ``OP``
     - 1 clean, 2 invalidate, 3 clean-invalidate
   * - 5:4
     - ``SCOPE``
     - 0 range, 1 partition, 2 all
   * - 11:8
     - ``PART``
     - Partition, used by the partition scope

A write to ``MAINT_CMD`` is refused with PSLVERR, and changes nothing, when
``BUSY`` is set, when a way power transition is busy (``WAY_STATUS.BUSY``),
when ``INIT_STATUS`` bit 0 is clear, when ``OP`` is 0, when
``SCOPE`` is 3, when the scope is partition and ``PART`` is at or above
``NUM_PARTS``, or when the scope is range and the end line is below the
start line. The checks use the state of the setup phase, as a read in the
same phase would return it. The start and end lines are the lines held in
``MAINT_ADDR`` and ``MAINT_END`` then, whatever the scope of earlier
commands. An accepted write sets ``BUSY`` at once, so the next transfer
already sees it and a start in that transfer is refused, and clears
``DONE``. The operation uses exactly the start and end lines that the
checks used, even when a write to ``MAINT_ADDR`` or ``MAINT_END`` takes
effect between the setup phase and the start. Writes to ``MAINT_ADDR`` and
``MAINT_END`` while ``BUSY`` is set are accepted and act on the next
operation only.

A read of ``MAINT_CMD`` returns the last accepted command with its reserved
bits at zero, and 0 after reset. The byte strobes merge a write with that
command, so a write with every strobe low repeats it.

When the operation is done, ``BUSY`` falls and ``DONE`` and ``IRQ_STATUS``
bit 2 are set in the same cycle. ``DONE`` stays set when the done event and
a write of 1 to it meet in one cycle, as ``IRQ_STATUS`` does. A reset
abandons a running operation and clears every maintenance register.

Error log
~~~~~~~~~

The log keeps data errors, tag errors, write-back errors and unexpected
memory responses apart. The interface specification, section "Memory errors
and ECC", says which errors are counted and when a slice reports them. Each
kind has its own capture of the first error, which it keeps until you clear
its valid bit: ``ERR_FIRST_LOC`` for uncorrectable data words,
``TAG_FIRST_LOC`` for uncorrectable tags, ``WB_ERR_ADDR`` for write-back
errors and ``STRAY_FIRST`` for unexpected responses.

The counts add every error that every slice reports in a cycle, and they
saturate at 0xFFFF_FFFF. When several errors of one kind are reported in one
cycle, the capture takes the one from the lowest-numbered slice, and within
that slice's report the lowest-numbered word, or the R beat before the B. A
capture whose valid bit is set takes no error. The overflow bit of a kind is
set when an error of that kind is counted and not captured, and only then:
either another error of the same cycle was captured or the valid bit was
already set. An error reported in the setup phase of the write that clears
the valid bit, or later, is captured, and one reported earlier finds the bit
set. A tag error and a data error reported together, by one slice or by two,
each fill their own capture.

The capture fields, valid bits and overflow bits change in the second cycle
after the report, and the counts in the third. Clearing a valid bit leaves
the capture fields as they are until the next error of that kind is
captured. When an overflow and a write that clears its bit meet in one
cycle, the bit stays set.

Any accepted write to a count clears the whole count, whatever ``pwdata`` and
``pstrb`` hold. Writes to the counts and to ``ERR_STATUS``,
``TAG_ERR_STATUS`` and ``STRAY_STATUS`` act in the first cycle after the
access phase. A write to a count that meets an increment in the same cycle
leaves the increment in the count.

A write-back is reported once, in the cycle after its B handshake, when it
carried poisoned words, received an error response, or both.
``WB_POISON`` and ``WB_RESP_ERR`` show which of the two the captured
write-back had.

.. list-table:: ``ERR_STATUS`` bits
   :header-rows: 1

   * - Bit
     - Name
     - Access
     - Meaning
   * - 0
     - ``UNCORR_VALID``
     - W1C
     - ``ERR_FIRST_LOC`` and ``ERR_FIRST_SYND`` hold an error. Clearing it
       lets the next error be logged.
   * - 1
     - ``UNCORR_OVERFLOW``
     - W1C
     - An uncorrectable data word was not logged
   * - 8
     - ``WB_VALID``
     - W1C
     - ``WB_ERR_ADDR_LO`` and ``WB_ERR_ADDR_HI`` hold an error
   * - 9
     - ``WB_OVERFLOW``
     - W1C
     - A write-back error was not logged
   * - 10
     - ``WB_POISON``
     - RO
     - The logged write-back carried poisoned words
   * - 11
     - ``WB_RESP_ERR``
     - RO
     - The logged write-back received an error response

.. list-table:: ``TAG_ERR_STATUS`` bits
   :header-rows: 1

   * - Bit
     - Name
     - Access
     - Meaning
   * - 0
     - ``TAG_VALID``
     - W1C
     - ``TAG_FIRST_LOC`` and ``TAG_FIRST_SYND`` hold an error. Clearing it
       lets the next error be logged.
   * - 1
     - ``TAG_OVERFLOW``
     - W1C
     - An uncorrectable tag error was not logged

An unexpected memory response is reported once, in the cycle after its
handshake, and a slice can report an R beat and a B in one cycle, which count
as two. ``STRAY_COUNT`` counts each of them, including those that the capture
does not take.

.. list-table:: ``STRAY_STATUS`` bits
   :header-rows: 1

   * - Bit
     - Name
     - Access
     - Meaning
   * - 0
     - ``STRAY_VALID``
     - W1C
     - ``STRAY_FIRST`` holds a response. Clearing it lets the next one be
       logged.
   * - 1
     - ``STRAY_OVERFLOW``
     - W1C
     - An unexpected response was not logged

Partition counters
~~~~~~~~~~~~~~~~~~

Each partition p has a block of eight words at 0x1000 + 32p. Hits and misses
count the requests that a slice decides as a hit or a miss, by the partition
of the request. A self-fill counts as a hit, a merge into a miss entry counts
as a miss, and replays are not counted. High-cost fills count fills classified high cost (core and I/O
read misses from memory), by the partition of the miss. In partition scope
that partition's own controller classified them. These three counters
are 48 bits wide and wrap. Reading a low half latches the high half of the
same counter, and a read of the high half returns the latched value, so you
read the low half first. Each counter has its own latch, which reads as
zero until its low half has been read after reset. Occupancy is the number of valid lines allocated by
the partition, summed over slices (32 bits). Blocks of partitions at or above
``NUM_PARTS`` read as zero.

.. list-table::
   :header-rows: 1

   * - Offset in block
     - Name
   * - 0x00, 0x04
     - ``HIT_LO``, ``HIT_HI`` (bits 15:0)
   * - 0x08, 0x0C
     - ``MISS_LO``, ``MISS_HI``
   * - 0x10, 0x14
     - ``HCF_LO``, ``HCF_HI``
   * - 0x18
     - ``OCCUPANCY``
   * - 0x1C
     - unmapped

Each partition p also has a 48-bit stash counter at 0x1200 + 8p, with
``STASH_LO`` at offset 0 and ``STASH_HI`` (bits 15:0) at offset 4. It counts
the stashes of the partition that allocated a miss entry, and it reads, wraps
and latches its high half like the counters above. Counters of partitions at
or above ``NUM_PARTS`` read as zero.

An event that a slice reports in cycle ``t`` is included in reads whose setup
phase is in cycle ``t + 3`` or later.

Way power registers
~~~~~~~~~~~~~~~~~~~

``WAY_ENABLE``, ``WAY_STATUS``, ``WAY_STATE``, ``WAY_POWER`` and
``WAY_WAKE`` control way power-down, which the interface specification
describes in section "Way power-down" with the cycles of a transition. A
write to ``WAY_ENABLE`` is refused with PSLVERR, and changes nothing, when
a transition or a maintenance operation is busy, when ``INIT_STATUS`` bit 0
is clear, when the merged value has no way of the build, or when some
partition p below ``NUM_PARTS`` has no way in ``WAY_MASK[p]`` that is on
both before and after the transition. A write to ``WAY_MASK[p]`` is refused
when the merged value has no way that is on and not draining. While a
transition is busy, these are the ways set in ``WAY_ENABLE`` both before and
after its last accepted write, and otherwise the ways set in ``WAY_ENABLE``
(``ON & NEW`` in the interface specification, section "Refused writes"). The
checks read the register values of the setup phase, never the way states, so
a joining way that is already on counts only once ``WAY_STATUS.BUSY`` has
cleared.

``WAY_STATE`` and ``WAY_POWER`` return the values of the setup-phase cycle.
``WAY_FAULT`` keeps a bit set from the cycle the interface specification
gives for a supply fault until you write 1 to it. Writes of 1 act in the
first cycle after the access phase, as for ``IRQ_STATUS``.
``WAY_WAKE`` takes any value, and a value of zero lets a way be accessed in
the cycle its RAMs leave shutdown. A write to ``WAY_WAKE`` acts on ways whose
power-good is seen after it, never on a way that is already counting.
``DONE`` stays set when the completion and a write of 1 to it meet in one
cycle, as ``IRQ_STATUS`` does. A reset abandons a transition and returns
every way power register to its reset value.
