Basswood-LLC microarchitecture guide
====================================

Basswood-LLC is built from four port edges and ``NUM_SLICES`` slices on one
clock (``clk``) and one synchronous active-low reset (``rst_n``). A request
enters at its port's ingress, crosses the request crossbar to its home slice
and is decided in that slice's tag pipeline. The answer leaves the slice as a
whole line, crosses the response crossbar to its port and is put back into
AXI order by the port's response unit. Each slice owns its tags, state, data,
misses, write-backs, history table and memory master, and slices do not
exchange data with each other. The register block sends one configuration
(``bw_pkg::cfg_t``) to every unit and collects status, events and error
reports.

What you see at the ports and registers is defined in the interface
specification. This guide describes how the RTL produces it. Names in
``code`` are RTL identifiers, and file names are relative to ``rtl/``.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 10 34 38

   * - Unit
     - Instances
     - Files
     - Interfaces (modport)
   * - Ingress
     - 1 per slave port
     - ``ingress/bw_ingress.sv``, ``ingress/bw_wr_collect.sv``,
       ``ingress/bw_burst_decode.sv``
     - ``bw_axi_slave_if`` (ingress), ``bw_rob_alloc_if`` (ingress),
       ``bw_req_if`` (src)
   * - Request crossbar
     - 1 per slave port
     - ``ingress/bw_req_xbar.sv``
     - ``bw_req_if`` (dst in, src out per slice)
   * - Slice
     - 1 per slice
     - ``slice/bw_slice.sv``, with two-entry input FIFOs per port
       (``common/bw_fifo.sv``)
     - ``bw_req_if`` (dst) and ``bw_rsp_if`` (src) per port,
       ``bw_axi_mem_if`` (master), ``bw_maint_if`` (slice)
   * - Tag pipeline
     - 1 per slice
     - ``slice/bw_tag_pipe.sv``, ``bw_tag_pipe_admit.sv``,
       ``bw_tag_pipe_lookup.sv``, ``bw_tag_pipe_tags.sv``,
       ``bw_tag_pipe_state.sv``, ``bw_tag_pipe_decide.sv``,
       ``bw_tag_pipe_commit.sv``, ``bw_tag_pipe_fix.sv``,
       ``bw_tag_pipe_back.sv``, ``bw_tag_pipe_pkg.sv``
     - ``bw_fill_if`` (dst), ``bw_data_if`` (pipe), ``bw_fb_if`` (pipe),
       ``bw_wb_if`` (pipe), ``bw_fetch_if`` (src), ``bw_classify_if`` (pipe)
   * - MSHR file
     - 1 per slice
     - ``slice/bw_mshr.sv``
     - ports of the tag pipeline
   * - Replay queue
     - 1 per slice
     - ``slice/bw_replay_q.sv``
     - ports of the tag pipeline
   * - Replacement
     - 1 per slice
     - ``slice/bw_repl.sv``, ``common/bw_lfsr.sv``, ``common/bw_pick_from.sv``
     - ports of the slice
   * - Cost learning
     - 1 per slice
     - ``cost/bw_cost.sv``, ``cost/bw_cost_period.sv``
     - ``bw_classify_if`` (cost_unit)
   * - Data array
     - 1 per slice
     - ``slice/bw_data_array.sv``
     - ``bw_data_if`` (array)
   * - Fill buffers
     - 1 per slice
     - ``slice/bw_fill_buf.sv``
     - ``bw_fb_if`` (buffer), ``bw_fb_wr_if`` (buffer), ``bw_fill_if`` (src)
   * - Write-back buffer and memory master
     - 1 per slice
     - ``slice/bw_writeback.sv``
     - ``bw_wb_if`` (wbuf), ``bw_fetch_if`` (dst), ``bw_fb_wr_if`` (src),
       ``bw_axi_mem_if`` (master)
   * - Output queues
     - 4 per slice
     - ``slice/bw_out_q.sv``
     - ``bw_rsp_if`` (src)
   * - Response crossbar
     - 1 per slave port
     - ``resp/bw_rsp_xbar.sv``
     - ``bw_rsp_if`` (dst per slice, src out)
   * - Response unit
     - 1 per slave port
     - ``resp/bw_resp.sv``, ``resp/bw_rob_order.sv``
     - ``bw_axi_slave_if`` (resp), ``bw_rob_alloc_if`` (resp), ``bw_rsp_if``
       (dst)
   * - Register block
     - 1
     - ``regs/bw_regs.sv``, ``regs/bw_regs_counters.sv``,
       ``regs/bw_regs_errlog.sv``, ``regs/bw_regs_maint.sv``,
       ``regs/bw_regs_ways.sv``, ``regs/bw_regs_cost.sv``
     - APB4 ports, ``cfg_t``, ``slice_status_t``, ``slice_evt_t``,
       ``tag_err_t``, ``data_err_t``, ``wb_err_t``, ``mem_stray_t``,
       maintenance start and status, way power start and status
   * - Maintenance engine
     - 1
     - ``maint/bw_maint.sv``, ``common/bw_fifo.sv``
     - flat ports, joined to each slice's ``bw_maint_if`` (engine) in the
       top level
   * - Way power controller
     - 1
     - ``top/bw_way_power.sv``, ``common/bw_sync.sv``
     - flat ports, one ``way_power_t`` per slice
   * - Top level
     - 1
     - ``top/bw_llc.sv``
     - flat ports
   * - Shared
     -
     - ``pkg/bw_pkg.sv``, ``common/`` (RAM wrappers, SECDED encoder and
       decoder, FIFO, round-robin arbiter, LFSR, rotating priority pick,
       reset copies, two-flop synchronizer),
       ``macros/`` (PDK macro tiling)
     -

The maintenance engine feeds the maintenance port of every slice (see
`Maintenance engine`_). The slice side is described in `Maintenance ops`_.

The top registers ``core_issued_count`` once (``issued_q``). The ingress takes
the snapshot from it, and each slice's write-back unit takes the current count
of a fill from it. The ingress is enabled by ``init_done`` from the register
block, so no slave port accepts a request while a slice still walks its state
RAM or history table. The request crossbar decodes the home slice
combinationally. The response crossbar has an output register and takes one
line per cycle, round-robin over the slices.

Reset distribution
~~~~~~~~~~~~~~~~~~

The reset port feeds one register, ``u_reset_edge`` in the top level. Every
unit takes its reset from a second register that copies the output of the
first, so every reset path but the one from the port runs between registers
and is timed as data. The copies are instances of ``bw_reset_pipe``
(``common/bw_reset_pipe.sv``), registers with no reset of their own. The
table lists where they sit. Each unit takes its copy on its ``rst_n`` port.

.. list-table::
   :header-rows: 1

   * - Instance
     - Copy of
     - Units reset by its copies
   * - ``u_reset_top`` in ``bw_llc``
     - ``u_reset_edge``
     - the top's own registers (``issued_q``, ``part_map_q``), the register
       block, the maintenance engine
   * - ``g_port[p].u_reset_port`` in ``bw_llc``
     - ``u_reset_edge``
     - the port's ingress, response crossbar and response unit
   * - ``u_reset`` in ``bw_slice``
     - the slice's ``rst_n`` (``u_reset_edge``)
     - the tag pipeline, the victim selection, the fill buffer, the
       write-back unit, the cost unit, and one copy for the slice's own
       registers, its port FIFOs, its output queues and the data array

Every copy is two registers from the port, so every unit leaves reset at the
same edge. This is the reset latency of two cycles that the specification
gives. A slice laid out alone sees its ``rst_n`` input at ``u_reset`` only.

Before the copies, ``rst_n`` reached almost every register from the port. In
the third to sixth layout runs of the 256 KiB slice, 72,271 to 72,825 of its
76,584 registers failed hold after the clock tree, because each reset was an
input path with 20 ps of minimum input delay against a clock tree of 623 to
794 ps, and the repair added 86,236 to 91,200 hold buffers.

The ports must not complete a handshake at an edge that resets the logic
behind them, and must not show state from before a reset. The top level
therefore closes every handshake output and ``irq`` with ``ports_open``, the
AND of ``u_reset_edge`` and the top's own copy, which is low in the two cycles
after every low sample of ``rst_n``. The logic still runs in the first of
those cycles, and after a reset of one cycle it runs in the second on its
state from before the reset, so without the gate a port could offer an old
transfer to a master that has already left reset. Inside the units, the
readys that the RTL builds with the reset (``arready`` and ``awready`` of the
ingress, ``wready`` of the write collector) read the unit's copy, and
``bready`` and ``rready`` of the memory port are the write-back unit's copy
itself. The register block holds ``pready`` low while its copy is low and in
the cycle after (``ready_q``). Because the reset clears the decision
registered in the setup phase, the block decodes again in an access cycle that
has ``ready_q`` low, so a stalled transfer completes normally after the reset.
A transfer that a unit takes while ``ports_open`` is low is not seen by the
other side, and the reset that follows clears it.

Synthesis joins copies that hold the same value. In two runs of ``make
synth-llc_min`` on commits ``e72ebb0`` and ``12a825d``, the 21 copies of the
min build came out as two and as four registers behind ``u_reset_edge``, each
driving a buffer tree, and ``rst_n`` fed that one register. The resets still
run between registers, so the hold problem above does not come back, but the
copies are not placed near their units.

Ingress
~~~~~~~

An AR is decoded in its handshake cycle (line, home slice, byte mask, burst
legality), and the partition and snapshot are looked up in the same cycle.
An AW is decoded and stored in a four-entry address queue, and its W beats are
gathered into one line of data with a 64-bit byte mask. A read and a finished
write share one request register. When both are ready, the port alternates
between them, so it sends at most one request per cycle to the slices. An
unsupported burst takes its reorder entry marked in error and is not sent
to a slice. Each slice has a two-entry input FIFO per port that falls through
when empty. The slice refuses requests in the first cycle after reset.

The AW handshake also decides whether the write is a stash. The top level
registers ``STASH_ENABLE`` from the register block beside the requester map,
so the ingress sees a register write in the same cycle as the slices. A write
is a stash when ``AWUSER[5]``, ``AWUSER[6]`` and that enable are all set in the
handshake cycle. The address queue stores the flag and ``AWUSER[8:7]`` as the
stash cost, and the cost is zero for an ordinary write. The finished write
carries both in the request to the slice (``req_t.stash`` and
``req_t.stash_cost``). The partition is looked up from ``AWUSER[5:0]`` as for
any request.

Slice pipeline
--------------

The tag pipeline takes one operation (op) per cycle. Its decision stage D is
the only place where the slice's state changes, and the commit record is
taken there. The stages are A, T, C, D, M, E and O.

.. list-table::
   :header-rows: 1
   :widths: 6 64 30

   * - Stage
     - Work
     - RAM access
   * - A
     - Picks a fill if one is ready, otherwise the oldest ready replay,
       otherwise a new request (round-robin over the four port FIFOs and the
       maintenance port).
       Checks the reservations. A fill reads its MSHR's fixed fields and
       starts its history lookup.
     - history table read (fills)
   * - T
     - Reads the tags of the ways that are looked up and the state row. A
       fill reads no tags and writes its tag into its way. A waiting tag
       correction uses an empty T slot.
     - tag RAMs (read the ways looked up, or write one way), state RAM read
   * - C
     - Compares the stored tags raw with the op's tag while the SECDED
       syndromes are decoded alongside. Matches the line against the MSHR
       file, the write-back buffer and older replay-queue entries. Notes
       whether the op ahead has the same line or set. Compares the line of
       each way with the range of a set walk. Forwards the state row from
       the ops in M and E and sorts the ways for victim choice.
     -
   * - D
     - Forwards the row of the op one ahead, rechecks against it, decides the
       outcome, chooses the victim, allocates the MSHR and write-back entry,
       sends the fetch order and the fill classification, and emits the
       commit record. The LFSR steps when a miss leaves D.
     -
   * - M
     - Writes the new state row, with the fill cost from cost learning
       inserted. Makes at most one data RAM access. Merges write bytes into a
       fill buffer. A fill reads its fill buffer here.
     - state RAM write, data RAM read or write
   * - E
     - Registers the raw codewords of the line read in M, undecoded, and the
       fill buffer copy of a fill.
     -
   * - O
     - Decodes and corrects the data words. A self-fill writes the corrected
       line into its fill buffer (only bytes that no write merged) and marks
       uncorrectable words as poisoned. Reports data errors. Pushes answers
       into the output queue of each destination port. Sends the data of a
       dirty victim to its write-back entry.
     -

The stages are placed in the modules below. ``bw_tag_pipe`` connects them and
holds the MSHR file and the replay queue.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Stages
     - Module
   * - A
     - ``bw_tag_pipe_admit``
   * - T and C
     - ``bw_tag_pipe_lookup``, with the tag RAMs in ``bw_tag_pipe_tags`` and
       the state RAM in ``bw_tag_pipe_state``
   * - D
     - ``bw_tag_pipe_decide`` (outcome, victim and rechecks),
       ``bw_tag_pipe_commit`` (unit updates, commit record and reports) and
       ``bw_tag_pipe_fix`` (tag correction queue)
   * - M, E and O
     - ``bw_tag_pipe_back``

The outcomes are those of the interface specification, section "Cache
behaviour". The RAM work of each outcome is as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outcome
     - Data path
   * - Read hit
     - Line read in M, registered in E, corrected and answered in O.
   * - Write hit of whole 64-bit words
     - Enabled words written in M with fresh check bits, B answer in O.
   * - Write hit with a partial word (self-fill)
     - MSHR allocated for the line, way marked pending, line read in M and
       written into the fill buffer in O, write bytes merged in M, B answer in
       O. The fill op writes back only the words that merges touched.
   * - Merge into a live MSHR
     - A read is added as a target. A write merges its bytes into the fill
       buffer in M and is answered in O.
   * - Miss
     - MSHR allocated, victim state set invalid and pending. A dirty victim
       gets a write-back entry in the same decision, and its line is read in M
       and handed over in O. A full-line write puts its bytes into the fill
       buffer and needs no fetch. A write miss is answered in O.
   * - Fill
     - Tag written in T, state written in M, data written in M from the fill
       buffer, read targets answered in O from the fill-buffer copy
       registered in E.

Fills
~~~~~

A fill is ready when its line is complete in the fill buffer. The fill
buffer queues ready events in order (memory last beats, self-fill lines and
full-line writes, up to three in one cycle) in a queue of ``NUM_MSHRS``
entries that falls through when empty. Because an MSHR has at most one
pending event, the queue cannot overflow. The fill op sets the way valid,
clears pending, and sets dirty when the miss was a write or any write merged
into it. It writes the cost from cost learning and the MSHR's partition,
except that a self-fill keeps both. Cost learning passes on the MSHR's stash
cost for the fill of a stash (see "Cost learning"). A fill writes all eight
words, and a self-fill only the words that merges touched. A poisoned word is
written with its check bits inverted by ``POISON_FLIP`` (``8'h03``), which
reads back as uncorrectable, unless merges covered the whole word.

Maintenance ops
~~~~~~~~~~~~~~~

The maintenance engine sends ops to a slice on ``bw_maint_if``. Stage A
serves the maintenance port as the fifth source of the round-robin that
serves the port FIFOs, so it waits behind fills and replays like a new
request. An op is admitted like a new request, and ``ready`` is high in the
cycle it is taken. Maintenance ops may hold at most four replay-queue slots
(``MAINT_SLOTS``). The replay queue counts its maintenance entries
(``maint_count``), and stage A adds the new maintenance ops in T, C and D
(``reserved_maint``). A maintenance op is admitted only while that sum is
below four (``maint_room``). While ``valid`` is high and ``maint_room`` holds,
a port request needs one free slot more than usual (``admit_port``), so the
last free slot is kept for the maintenance op. Without it, reads that wait
for the ways of one busy set take each slot as it frees, and the walk of that
slice stalls for as long as such reads keep coming. An idle slice takes one op
per cycle. Stages C and D read
a registered copy of ``cfg``, which keeps the input off their paths. The
engine must therefore drive ``cfg`` from the cycle in which it offers the
first op and hold it until the last op has reported ``done``.

An op moves through the stages with kind ``OP_MAINT``. A line op carries its
line. A set walk has ``set_walk`` set and carries its set in the low line
bits and its start way in the next four bits, with zeros above. Because a set
walk has no line, it is kept out of every line match. C clears its MSHR,
write-back and replay-queue matches, and the same-line flag for the recheck
in D is cleared when either op is a set walk. A line op takes part in all of
them like a read.

A set walk in the replay queue fences its set. The queue matches it against
the set of every other op in C, and links a later op of the set behind it, so
that op replays for line order until the set walk leaves the queue. The op
directly behind a set walk that replays in D is caught by the recheck in D
(``d_fence_ahead``). Fills are decided before line order and pass the fence.

Stage C compares the line of each way (the raw stored tag joined with the
set bits) with ``cfg.first`` and ``cfg.last`` for the range filter, drops the ways
below the start way and registers the result for D, because these compares
do not fit in D. The partition
filter is applied in D to the forwarded row, because a fill one ahead can
change the partition of a way.

D decides a maintenance op in the following order.

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - Line op with line order (as a read)
     - replay, ``WAIT_LINE``
   * - Line op whose line has a live MSHR, or whose op ahead allocated one
     - replay, ``WAIT_FILL``
   * - Set walk that finds a pending way in its set
     - replay, ``WAIT_FILL``
   * - Correctable error in the tag of a valid way
     - replay, ``WAIT_TAG``, the corrected tag is queued
   * - Otherwise
     - maintenance

The ways to act on, the lead way and its group are those of the interface
specification, section "Maintenance". A line op has at most its line's way in
scope. A write-back takes the dirty-victim path. D allocates a write-back
entry for the line of the way, M reads the line, and O hands the corrected
data and its poison mask to the entry. The result carries ``evict_dirty`` and
the way, so a miss on that line directly behind takes the line from the entry
through the recheck in D. The op writes the state row in M with each
invalidated way invalid and clean and a cleaned way clean. Costs,
partitions and pending bits are kept. A maintenance op allocates no MSHR,
fetches nothing, sends no classification, does not step the LFSR and counts
no hit or miss.

.. list-table:: Reports on ``bw_maint_if``
   :header-rows: 1

   * - Signal
     - Timing
   * - ``ready``
     - In the cycle stage A takes the op
   * - ``done``
     - Registered, high in the cycle after an op leaves D with outcome
       maintenance, never after a replay
   * - ``again``
     - With ``done``, when ways to act on are left in the set after the op.
       Always low for a line op.
   * - ``done_line``
     - With ``done``, the line field of the op. For a set walk with
       ``again``, the start way is replaced by the lead way plus one, so the
       field is that of the next op of the set.
   * - ``wb_busy[e]``
     - Decoded from the state flops of write-back entry ``e``. High while the
       entry is filling, queued or writing, that is from the cycle after the
       commit that allocated it through the cycle of its B handshake.

An entry drains for at least one cycle after its B and can only be allocated
once it is free, so ``wb_busy[e]`` is low for at least two cycles before the
entry holds another line.

Hazards and ordering
--------------------

State row forwarding
~~~~~~~~~~~~~~~~~~~~

The state RAM is read in T and written in M, and it returns the old row when
one address is read and written in the same cycle. The row that D uses is
therefore the newest row written to the same set since that read. The
writers are the three ops ahead, and the youngest wins. Stage C takes the
rows of the two older ones, which are in E (wrote in the cycle of the read)
and M (writes in this cycle) while the op is in C, and registers the result.
D replaces it with the row of the op one ahead, now in M, when that op wrote
the same set. All stages advance together, so the rows that C sees are those
that D would see in O and E. Tags need no forwarding, because only a fill or
a tag correction writes a tag, and both do so in T.

Recheck in D
~~~~~~~~~~~~

Stage C matched the MSHR file, the write-back buffer and the replay queue as
they stood at the start of its cycle. The op one ahead, which was in D during
that cycle and is in M now, may have changed them. D compares its op with
that op's result (``m_res``):

* If the op ahead allocated an MSHR for the same line, the op sees a live
  MSHR and uses that index.
* If the op ahead replayed on the same line, a new op replays for line order.
* If the op ahead sent a dirty victim to the write-back buffer and this op's
  raw tag matched that way, a miss takes the line from that entry.
* If the op ahead was the fill that freed the matched MSHR, the live-entry
  check in D fails and the op goes on to the tag check, where it finds the
  fill's row through forwarding.

Admission and reservations
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every op except a fill enters T only when the free MSHR count and the free
write-back entry count are both larger than the number of non-fill ops in T,
C and D. A new request also needs a free replay-queue slot beyond the new ops
in T, C and D, and a port request leaves one more slot free for a waiting
maintenance op (see "Maintenance ops"). A replay keeps its queue entry and
needs no new slot. A
miss therefore does not wait for an MSHR or a write-back entry, and an op that
replays always finds room in the queue. The free counts drop in the cycle
after an allocation, which is also the cycle in which the allocating op
leaves the count of ops in flight. Stage A also stops while the reset walks
run and while a tag correction waits for its T slot.

Replay causes and wake-up
~~~~~~~~~~~~~~~~~~~~~~~~~

The replay queue holds ``RQ_DEPTH`` (8) ops with an age matrix and a
same-line matrix. The oldest ready entry is issued to stage A. An issued
entry stays in the queue until its op leaves D with another outcome, so an op
that replays again keeps its place among the ops of its line.

.. list-table::
   :header-rows: 1

   * - Cause
     - Wait state
     - Ready when
   * - Line order (an older op of the line or an older set walk of the set
       is in the queue, or the op ahead replayed on the line or was a set
       walk of the set that replayed)
     - ``WAIT_LINE``
     - no older entry of the same line, and no older set walk of the set, is
       left in the queue
   * - Fifth read target of an MSHR
     - ``WAIT_FILL``
     - any fill op leaves D in this slice
   * - No eligible way
     - ``WAIT_FILL``
     - any fill op leaves D in this slice
   * - Correctable tag error (the op reports it, or the correction of that
       way is queued)
     - ``WAIT_TAG``
     - every queued correction has been written
   * - Uncorrectable tag error, or a tag error that the last correction has
       already mended
     - ``WAIT_LINE``
     - no older entry of the same line is left in the queue
   * - Maintenance line op whose line has a live MSHR
     - ``WAIT_FILL``
     - any fill op leaves D in this slice
   * - Maintenance set walk that finds a pending way
     - ``WAIT_FILL``
     - a fill op of its set leaves D

For line order, stage C matches the op's line against the valid queue
entries, or for a replayed op against the entries older than its own. An
entry is released at the end of the cycle in which its op commits, so an op
whose C runs in that cycle still replays. C also gives a second match that
leaves out the entry released in its cycle, and D takes that one once its op
has waited a cycle (``d_rq_kept``), because the commit is then two cycles
before the decision. The interface specification states the resulting rule
in section "Cache behaviour".

MSHR lifetime
~~~~~~~~~~~~~

D allocates the lowest free MSHR for a miss or a self-fill and writes its
fixed fields (line, requester, I/O flag, snapshot, partition, way, fill kind,
source, write flag, stash flag and stash cost). The stash fields are written
from the request only by a write miss, which is a full-line write or a partial
write fetched from memory or from the write-back buffer. A self-fill, a read
miss and an ordinary write miss write them as zero. A merge or a hit of a
stash changes no MSHR field, so the fill of an entry sees the stash fields
of its allocation. A read miss is its first target, later reads add
targets up to four, and a write merge sets the entry's merged flag. C matches
the line against all valid entries. The entry is freed when its fill op
leaves D, because the fill op carries the targets on to O. A younger op of
the line then hits, so a line cannot have two live MSHRs. The MSHR index is
the memory read's ``arid`` and the fill buffer index.

Self-fill line write
~~~~~~~~~~~~~~~~~~~~

A self-fill that commits in D in cycle c reads its line in M (c + 1), holds
the raw codewords in E (c + 2) and writes the corrected line into its fill
buffer in O (c + 3). The line write also raises the fill event, so the fill op
of the MSHR enters stage A in c + 3 at the earliest and reads the buffer in M
in c + 7 at the earliest.

Every write that finds the MSHR live merges into the fill buffer in M,
beginning with the self-fill's own bytes and, through the recheck in D, the
op directly behind it. The table gives the result of a merge in each cycle
around the line write.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Merge in M
     - Op
     - Result
   * - c + 1
     - the self-fill itself
     - The merge mask is set before the line write, which skips those bytes.
   * - c + 2
     - the op directly behind
     - The merge mask is set before the line write, which skips those bytes.
   * - c + 3
     - the second op behind
     - The merge wins the byte, and the line write skips the bytes merged in
       that cycle.
   * - c + 4 and later
     - the third op behind and later ops
     - The merge overwrites the line's bytes and sets the mask.

In every case the merged bytes hold the newest merge and the other bytes hold
the corrected line. The line's poison is added to the entry in every case. A
word whose bytes were all merged reads as good at the fill op's read, whether
its merges came before or after the line write.

No other writer or reader meets the entry in these cycles. A self-fill sends
no fetch, so no memory beat or write-back copy targets the entry, and the
entry cannot be allocated again before its fill op has left D. The fill op's
read in M is the only read of the entry, and its earliest cycle is four
cycles after the line write. Ops ahead of the fill op merge in M before the
fill op reaches M, and ops behind it find the MSHR freed and hit the line
after the fill op has written it. In the data array, nothing writes the line
between the self-fill's read and its line write, because writes ahead of the
self-fill wrote in M before it, and writes behind it merge into the fill buffer.

The data error report is registered in O and is seen in the fourth cycle after
the read's commit (interface specification, section "Data errors"). Every
report follows its commit by the same number of cycles, so reports keep the
order of their reads. The test ``tag_pipe::merge_around_self_fill`` merges
into a self-filled line in the cycle before, in and after the line write, and
reads the line back after its fill.

Write-back entry lifetime
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Entered when
     - Matchable
   * - ``ENTRY_FILLING``
     - a dirty victim, or a line that a maintenance op writes back, is
       allocated in D
     - yes
   * - ``ENTRY_QUEUED``
     - the victim data arrives from O
     - yes
   * - ``ENTRY_WRITING``
     - its AW is loaded
     - yes
   * - ``ENTRY_DRAINING``
     - its B arrives
     - no
   * - ``ENTRY_FREE``
     - it may be released (below)
     -

Only the newest entry of a line matches. Stage C sees it from the cycle after
the eviction's decision through the cycle of its B handshake, and the op
directly behind the eviction sees it through the recheck in D. A hold from
stage O can keep a miss in D after that, so D also requires the matched entry
to be ``findable``, that is not past its B or past it by one cycle
(``b_last_q``). Otherwise the miss reads memory. At D this is the window
given in the interface specification, section "Write-back buffer". A
draining entry is released only when no copy ordered from it is
unread, no copy is being ordered in the same cycle, and no op in C or D can
still name it. For the last rule, a valid op in C (``match_valid``) marks the
newest entry that its line hits and an entry allocated for its line, and the
mark stays while C holds an op of that line (``seen_now``, ``seen_last_q``).
When the pipeline advances, the op takes its marks into D (``seen_held_q``),
where they stay until it leaves. A bubble marks nothing, so in an idle slice
a drained entry whose copies have been read is released after one cycle in
``ENTRY_DRAINING`` and counts as free for admission. A set walk in C presents
its set number as the match line, so it can mark an entry whose line has that
number. This only delays the release of that entry.

An entry does not load its AW while an older entry of the same line waits for
its B. Ready entries load AW round-robin, and the W beats follow in AW order
from a 16-entry order queue. A copy to a fill buffer waits for the victim
data and for a cycle without a memory read beat.

The memory side tracks which responses it waits for in registers, with no
search. For each miss entry, ``read_wait_q`` is set at the AR handshake and
``upper_next_q`` selects the half of the line that the next beat fills. The
second beat clears both and queues the fill, whatever ``rlast`` says. An entry
in ``ENTRY_WRITING`` takes its B only when ``aw_sent_q`` and ``w_sent_q``
show that its AW and its second W beat have been accepted. This is needed
because an entry freed by an earlier B could be allocated again while it still
sits in the W order queue. Every other R beat and B is dropped before the R
register and reported in the next cycle on the slice's ``stray`` output, which
the error log counts and captures like the other error reports. The fill-ready
queue and the three order queues therefore keep one event or order per entry.

Hold from stage O
~~~~~~~~~~~~~~~~~

Stage O raises ``hold`` when an answer cannot be pushed, either because its
output queue is full or because a fill has two targets for one port and sends
one per port per cycle. The hold freezes all stage registers from A to O.
RAM enables, MSHR and replay-queue updates, fill-buffer merges, write-back
allocation, the fetch order, the classification and the LFSR step are all
qualified with ``advance``, so no stage repeats a RAM access or a state change
while held. The RAM wrappers keep their read data until the next read, so E
still registers the right codewords when the hold ends, and the self-fill line
write and the data error report of the op in O happen once, in the cycle it
leaves. Memory beats keep arriving during a
hold, and their fill events wait in the fill-ready queue.

Tag errors
~~~~~~~~~~

Stage D looks for tag errors before any other outcome, in the ways that are
valid and not pending in the forwarded row. A pending way is left alone
because its fill writes the tag again. When there is an error, the op
replays and handles only the lowest such way:

* A correctable tag is appended to the fix queue, and stage A stops issuing
  while the queue holds a correction. The head is written in the next empty
  T slot, and the write that empties the queue wakes every ``WAIT_TAG``
  entry.
* An uncorrectable tag is dropped by the op's own state write, which clears
  valid and dirty. The slice event carries ``occ_drop`` with the way's
  partition. Ops behind it see the cleared way through row forwarding, so
  none of them finds the error again.

A correction that does not hold drops its way. The set and way of the last
written correction are kept, and ``fix_check_q`` is set by the write. It is
cleared when the next op of that set that read its tags after the write
leaves D, or when a new correction is requested. If that op finds a
correctable error in the same way (``error_again``), D treats it as
uncorrectable and drops the way. This bounds a stuck tag bit to one
correction and one drop per line.

Up to three ops can read the tags before a correction is written: the ones
in C and T when the fix is requested and the one that enters T in the next
cycle. An op whose error is in a way with a queued correction replays on
``WAIT_TAG`` without reporting. An op that finds a correctable error that is
not queued reports it and appends its own correction, even while others
wait. The queue has four entries, one for the requesting op and one for
each op behind it, and a checker asserts that a request always finds room.
The op that moves from C to D in the cycle of a fix write carries
``d_before_fix``. If its error is in the set and way just written, it
replays on ``WAIT_LINE``, again without a report, and finds the mended tag
on its next pass. Each tag error therefore gives one report on ``tag_err``
and one tag write, and a set with errors in several ways takes one pass per
way.

Data errors are reported on ``data_err``, one bit per word, from stage O of
every op that read the data array (a read hit, a self-fill, a dirty victim
and a line that maintenance writes back). The two reports go to the register block on separate ports, so a
tag error and a data error in the same cycle are both counted.

Replacement and cost learning
-----------------------------

The rules are in the interface specification, sections "Replacement" and
"Cost learning". This section gives where and when the RTL applies them.

Replacement
~~~~~~~~~~~

A way is valid when its state says so, its tag was read for the op and the
tag is not uncorrectable. It is eligible when it is in the requester's
``WAY_MASK``, on, below ``NUM_WAYS`` and not pending. ``bw_repl_eligible`` sorts the eligible valid ways into the four
cost levels and finds the lowest level present. The candidates are the
eligible invalid ways if any, otherwise the eligible ways at that lowest
level, which are exactly the ways that reach zero after the decrement. The
pick therefore needs no subtraction. The decrement is applied to the row
(``cost_after``) only when no eligible way is invalid or at zero.

The sort is done in stage C, on the row forwarded there and with the mask
and the ways on that D will use, and registered with the op. Stage C does not
know yet which tags are uncorrectable. ``bw_repl`` in D therefore adds every
eligible way that has turned invalid to the invalid candidates, which then
win. D sorts again from its own row in two cases: the op one ahead wrote the
same set, or the op's mask or the ways on changed while the op was held in
D. The victim is the first
candidate at or after the start way, found by ``bw_pick_from``. No candidate
means the op replays.

Each slice registers ``cfg_t`` at its edge. Stage C reads the way masks
before that register, because a mask read in C applies to the op's next
cycle in D.

The slice's ``way_power`` input carries three vectors from the way power
controller, each a register there. Stage C reads ``eligible`` as it reads the
way masks. D keeps its own register of it, which follows the input while the
op is held, like the mask, and which feeds ``bw_repl`` as ``on``, so the
decrement and the pick use the same ways. Stage T reads the tag RAM of a way
only while ``lookup`` is set for it, and the op carries that vector to C and
D. A way that was not read counts as invalid there, with no match and no
syndrome, so it never hits, raises no tag error and is never in the scope of
a maintenance op, whatever its state row holds. ``shutdown`` goes to the tag
and data RAM wrappers of each way. The fill and correction writes and the
data RAM accesses are not gated. No op reaches them for a way that is not
looked up, and the bound checkers assert it.

A set walk with the way filter (the drain of the leaving ways) has a way in
scope when ``maint_cfg.ways`` names it. The filter is applied in stage C with
the start way and the range compare, and every other set walk rule applies
unchanged. The register block drives its stored registers without a
register of its own, so a write still reaches stage D in the second cycle
after the access phase.

.. list-table::
   :header-rows: 1

   * - Item
     - RTL
   * - LFSR
     - ``bw_lfsr``, 16 bits, next value ``bw_pkg::lfsr_next`` (shift left,
       bit 0 takes ``lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]``)
   * - Seed
     - ``LFSR_SEED_BASE + SLICE_INDEX`` (``16'hACE1 + s`` in slice ``s``)
   * - Step
     - once in each cycle in which an op leaves D with outcome miss
   * - Start way
     - ``bw_pkg::lfsr_start_way``, ``(lfsr[7:0] * NUM_WAYS) >> 8``, a
       constant multiply
   * - Occupancy
     - decrement at a miss with a valid victim (victim's recorded partition),
       decrement by ``occ_dec_count`` at a maintenance op that invalidates
       ways (their common recorded partition), increment at each fill except
       a self-fill

Cost learning
~~~~~~~~~~~~~

The history table packs 32 two-bit counters into each 64-bit word
(``HIST_LANES``) of a 1R1W RAM with ``HIST_ENTRIES / 32`` words. The index is
``bw_pkg::hist_index``. Its upper bits address the word and its low five bits
select the lane.

The cost unit registers the lookup of a fill that stage A picks, and reads
its word in the next cycle, while the fill is in T. The fill commits in D two
cycles after that, and the updated word is written one cycle after the
commit. A four-entry lookup queue holds the words read and forwards each
commit to the younger lookups of the same word, and a lookup of a word whose
write is in flight takes the write data. Back-to-back fills to one word
therefore see each other's updates. At most three fills sit between T and D,
within the queue depth.

.. list-table::
   :header-rows: 1

   * - Item
     - RTL
   * - Fill kind
     - set in D when the MSHR is allocated (``FK_TRAIN`` core read from
       memory, ``FK_IO`` I/O read from memory, ``FK_LOOKUP`` write miss,
       full-line write or fill from the write-back buffer, ``FK_KEEP``
       self-fill)
   * - Snapshot
     - ``issued_q`` of the requester in the AR handshake cycle, zero for I/O
       requesters
   * - Current count
     - ``issued_q`` of the requester in the cycle the last R beat is accepted,
       registered with the beat in ``bw_writeback``
   * - Classification
     - in the fill's commit cycle, the weighted delta (see `Queue depth
       weighting`_) compared with the lower limit, the stored threshold of
       the fill's controller and the upper limit separately, which equals a
       compare with the clamped threshold
   * - Fill cost
     - registered at the commit (``cls.cost``), inserted into the row in M.
       The register takes the stash cost of the fill's MSHR when its stash
       flag is set, otherwise the counter while the effective CS state of
       the fill's controller is on and 1 while it is off. The stash select is one 2-bit multiplexer in front of the
       register, whose select comes from the fill op's registered fields.
   * - Stash fill
     - fill kind ``FK_LOOKUP``, as for every write miss, so the counter is
       read and not changed, and the fill counts toward neither the period
       nor the high-cost events
   * - Period end
     - detected at the commit of the counted fill that brings its
       controller's count to ``2^PERIOD``, with the controller's index and
       the live threshold, limits, band and ``PERIOD`` of that cycle
       captured. The step is computed 17 bits wide, clamped and stored at
       the end of the next cycle, so the new threshold is live in the second
       cycle after the commit. A ``THRESH_INIT`` load or a restart in the
       same cycle wins.
   * - CS state
     - the averaging window is kept as two sum bounds, the previous average
       minus ``TOLERANCE`` and the previous average plus ``TOLERANCE`` plus
       one, each shifted left by ``PERIOD``. They are registered in every
       cycle from the previous average of the controller of that cycle's
       fill, so a period end finds the bounds of its own controller. The
       period end compares the closing sum with each bound through one
       carry-save row and one carry chain. Forced modes select the outputs
       only.
   * - Reset values
     - ``THRESH_RESET`` (128), ``THRESH_LO_RESET`` (16),
       ``THRESH_HI_RESET`` (1024), ``BAND_LO_RESET`` (512),
       ``BAND_HI_RESET`` (1024), ``PERIOD_LOG2_RESET`` (14),
       ``TOLERANCE_RESET`` (1), automatic CS state on, every history
       counter 1

Threshold controllers
^^^^^^^^^^^^^^^^^^^^^

``bw_cost_period`` holds ``NUM_PARTS`` controllers, and only their state is
replicated. The settings in ``cfg_t`` are shared.

.. list-table:: State of one controller
   :header-rows: 1

   * - Register
     - Bits
     - Contents
   * - ``period_count_q``
     - 17
     - counted misses of the period
   * - ``high_count_q``
     - 17
     - high-cost misses of the period
   * - ``sum_q``
     - 32
     - issued sum, one cycle behind the commit
   * - ``threshold_q``
     - 16
     - stored threshold ``T``
   * - ``old_average_q``
     - 28
     - previous period's average
   * - ``auto_on_q``
     - 1
     - automatic CS state

A controller holds 111 bits, so the default slice (16 partitions) holds 1,776
bits of controller state, against 111 before.

A slice commits at most one fill per cycle, so one update datapath serves
every controller. The controller index of a fill is its miss entry's
partition (``cls.commit.part``) in partition scope and 0 in slice scope. In
the commit cycle the stored threshold, the automatic CS state, the period
count, the high-cost count and the previous average of the fill's controller
are selected. One incrementer for each count writes the selected entry.
The issued sum is added one cycle behind the commit, as before, and the
delta register carries the controller index with it.

The threshold and CS state are selected in the commit cycle, not ahead of
it. The values of the fill's partition are read by stage D's registered fill
fields, and the scope bit of the registered configuration then picks between
them and the values of controller 0. The scope bit therefore reaches only the
last multiplexer level in front of the existing compare, not the reads. The
clamp into ``THRESH_LIMITS``, the forced modes and the scope are applied in
the same cycle, so a fill that waited in the pipeline always uses the
settings of its commit cycle. The path into the average window bounds is the
worst path of the 256 KiB slice in synthesis, and its layout meets the
clock (timing guide, section "Threshold controllers", and layout guide,
section "Results").

The end pipeline is the same two stages as before. Each stage carries the
index of its controller: ``end_ctrl_q`` with the captured step inputs, and
``closing_ctrl_q`` with the closing sum and the ``PERIOD`` of the end
(``closing_log2_q``). Ends of two controllers can therefore follow in
adjacent cycles, each stage holding its own controller's values. A fill of
the controller whose end is in the first stage counts toward the new period
and cannot end it.

The restart pulse (``cfg.thresh_restart``) reaches the slices in the effect
cycle of a ``THRESH_SCOPE`` write, registered like ``thresh_load``. In that
cycle the fill's threshold and the readback are bypassed to ``THRESH_INIT``,
the automatic CS state reads as on, and the fill cannot end a period. At the
end of the cycle every controller takes ``T = THRESH_INIT``, average 0,
automatic CS state on, zero sums, and counts that hold only that cycle's
fill. The restart clears both end stages, so an end whose last miss committed
one or two cycles before neither stores its step or CS state nor writes its
average.

The readback in ``slice_status_t`` comes from a second multiplexer on the
same state, indexed by ``THRESH_SELECT`` in partition scope and by 0 in slice
scope. It shows the clamped threshold and the effective CS state with the
same ``THRESH_INIT`` and restart bypass as a fill, so it equals what a fill
of the selected partition would use in that cycle. The register block
registers it once, as before.

The cost settings, ``QDEPTH_WEIGHT``, ``THRESH_SCOPE`` and
``THRESH_SELECT`` live in ``bw_regs_cost``, which decodes offsets 0x00C,
0x010 to 0x028, 0x038 and 0x03C for the register block.

The high-cost event for the partition counters pulses in the cycle after the
commit. The stash allocation event (``slice_evt_t.stash_alloc``) pulses in the
cycle after the commit of a stash write miss, with the partition of the
access, and is counted like the hit and miss events.

Queue depth weighting
^^^^^^^^^^^^^^^^^^^^^

The memory master in ``bw_writeback`` keeps the in-flight count in
``in_flight_q`` (``IN_FLIGHT_W``, 7 bits). It is an up/down counter with two
increments and two decrements per cycle, driven by the registers that already
tell expected responses from unexpected ones:

.. list-table::
   :header-rows: 1

   * - Event
     - Change
     - Window register
   * - AR handshake (``ar_fire``)
     - +1
     - sets ``read_wait_q[arid]``
   * - AW handshake (``aw_fire``)
     - +1
     - sets ``aw_sent_q[awid]``
   * - Taken second R beat (``r_take`` with ``r_upper``)
     - -1
     - clears ``read_wait_q[rid]``
   * - Taken B (``b_fire``)
     - -1
     - clears ``aw_sent_q[bid]``

Each change is made by the same condition that sets or clears its window bit,
so the count always equals the number of bits set in ``read_wait_q`` and
``aw_sent_q``. The counter is used instead of counting those bits, because an
80-input population count would sit on the path into the depth array. The
bound checker asserts the equality and the bound ``NUM_MSHRS + 16`` in every
cycle.

At the AR handshake the counter value is written into ``depth_q[arid]``, one
7-bit register per MSHR. When an R beat is taken, the R register loads
``depth_q[rid]`` and the slice's registered ``QDEPTH_WEIGHT``
(``cfg_q.qdepth_weight``) beside the current issued count, so the weight is
that of the beat's cycle. The fill event (``fill_t``) carries the depth and
the weight of the second beat through the fill-ready queue. Copies from the
write-back buffer, self-fills and full-line writes carry zeros, and their
fill kinds are not classified.

The tag pipeline computes the weighted delta in a side path of the fill op
(``bw_tag_pipe_weigh``), so the op type, and with it the replay queue, keeps
its width. The fill still falls through the empty fill-ready queue to stage A
in the cycle after the handshake of its last R beat, as in `Streaming
misses`_, so the weighting adds no cycle to a fill's path.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - The fill pick registers the depth and weight of the fill event.
   * - T
     - The 7 x 8 multiply forms the discount (15 bits), and the delta
       ``now - snapshot`` is formed from the fill op's own fields. Both are
       registered.
   * - C
     - The saturating subtract forms the weighted delta (16 bits), which is
       registered for D.
   * - D
     - The classification (``classify_t.weighted``) compares the weighted
       delta with the lower limit, the stored threshold of the fill's
       controller and the upper limit, as before. The cost unit still forms
       ``now - snapshot`` for the issued sum, which is added one cycle
       behind the commit.

The compare in D starts from a register, so its path is shorter than the
unweighted one, which had the 16-bit subtract in front of it.

The in-flight count reaches ``slice_status_t.in_flight`` straight from the
counter, and the register block registers it once with the other slice
status. ``QDEPTH_WEIGHT`` lives in ``bw_regs_cost`` at offset 0x00C.

.. list-table:: Bits added per slice
   :header-rows: 1

   * - Registers
     - Bits
     - Default build (48 MSHRs)
   * - ``in_flight_q``
     - 7
     - 7
   * - ``depth_q``
     - 7 x ``NUM_MSHRS``
     - 336
   * - Depth and weight in the R register
     - 15
     - 15
   * - Depth and weight in the fill-ready queue
     - 15 x ``NUM_MSHRS``
     - 720
   * - Weight in the slice configuration register
     - 8
     - 8
   * - Stage registers of the side path (T 15, C 31, D 16)
     - 62
     - 62
   * - Total
     - 22 x ``NUM_MSHRS`` + 92
     - 1,148

The register block adds 8 bits for ``QDEPTH_WEIGHT`` and 7 bits of
registered status for each slice.

Maintenance engine
------------------

The register block checks a ``MAINT_CMD`` write in its setup phase and
pulses ``maint_start`` with the command in the access phase. The bounds that
the check read are captured in the setup phase and sent with the start, so a
bound write that lands in between cannot change them. The engine latches them into ``cfg``, which every slice reads until
done, and sets ``busy`` at the same edge. In the next cycle (``SETUP``) it
sizes the range and chooses between line ops and a set walk. The engine
then runs (``RUN``) until the last report, and waits (``DRAIN``) for the
write-backs that were busy at that report.

Every slice has one output slot (``valid_q``, ``req_q``), so valid and the
op come from flops. The slot is refilled in the cycle the slice takes its
op, which keeps an idle slice at one op per cycle.

.. list-table::
   :header-rows: 1

   * - Method
     - Order
     - Flow control
   * - Line ops
     - One cursor walks the range in line order. Its next line and that
       line's home slice are computed one op ahead (``next_line_q``,
       ``next_home_q``), so the slice's ``ready`` only selects. At most one
       slot is valid at a time.
     - The slot waits while its slice is not ready. A count of lines left
       ends the walk.
   * - Set walk
     - Each slice walks its sets from 0, each with start way 0, and sends a
       set again when its report has ``again`` set, with the set and start
       way of ``done_line``. A queue of ``CREDITS`` entries per slice holds
       these re-entries, and a re-entry goes before the next new set. The
       start way rises with every re-entry, so a set is entered at most
       ``NUM_WAYS`` times.
     - A slice holds ``CREDITS`` (8) tokens. A new set takes one, and a
       report without ``again`` returns it. A re-entry keeps the token of the
       op that asked for it, so the queue cannot overflow.

A report returns about five cycles after its op leaves the slot (stage A to
D and the report register), so eight tokens keep an idle slice busy in every
cycle. Line ops count tokens in the same counters, without a limit.

The engine finishes in the cycle that a report leaves every slice without
tokens and nothing is left to send. In that cycle it copies every slice's
``wb_busy`` into ``wb_wait_q``. It then clears bits as they fall and raises
``done`` in the first cycle with no bit left, so ``BUSY`` falls, and
``DONE`` and ``IRQ_STATUS`` bit 2 are set, at the next edge. A bit that
rises again after falling belongs to a newer write-back and does not hold
done.

Way power controller
--------------------

The way power controller (``bw_way_power``, in ``bw_llc``) holds the state of
every way, drives ``way_power_req``, synchronizes ``way_power_ack`` through
``bw_sync`` and sends three vectors to every slice. Each way has its own state
flop, shutdown flop, settle counter and request flop, and all ways advance in
parallel. The register block pulses ``way_start`` with the written value in
the access phase of an accepted ``WAY_ENABLE`` write. The controller splits
the value into leaving ways (on and not written) and joining ways (off and
written) at that edge, so their states change at the edge that also updates
the register, and a check in the next transfer sees the transition.

.. list-table:: Vectors to each slice
   :header-rows: 1

   * - Vector
     - High for a way that is
     - Read by
   * - ``lookup``
     - on, or draining before its shutdown
     - stage T, which reads the way's tag RAM only then
   * - ``eligible``
     - on
     - stage C with the way masks, stage D's follow of a waiting op, and the
       victim unit as its ``on`` input
   * - ``shutdown``
     - off, draining after the drain, or waking before power-good
     - the tag and data RAM wrappers of the way

Every slice gets its own copy of the three vectors (``slice_power[s]``).
The copies are loaded from the next state, so they change at the same edge
as the state flops, and the fan-out to eight slices starts from eight sets of
flops. A slice reads ``eligible`` in stage C as it reads the way masks before
its own configuration register, so an op in stage D always decides with the
states of the cycle before.

A write with leaving ways pulses ``drain_start`` one cycle after the access
phase, with the leaving ways in ``drain_ways``. By then every op that could
choose a victim under the old eligibility has left stage D, because stage C
saw the new vector in the cycle after the access phase. A miss that chose a
leaving way earlier left that way pending, and the drain's set op of its set
waits for the fill, as every set op waits for a pending way. The engine takes
the drain as a set walk with clean-invalidate, filter ``FILTER_WAYS`` and the
leaving ways in ``cfg.ways``, and reports its done condition on ``drain_done``
instead of ``done``. Its ``busy`` output, which feeds ``MAINT_STATUS`` and
the register checks, covers software operations only, and the register block
refuses a software start while a transition is busy.

The engine has no input from the MSHR files and samples no busy MSHR for
the drain. A miss in flight to a leaving way is found by the set op of its
set, which replays while the way is pending. The only busy state that the
engine samples is ``wb_busy``, in the cycle of the drain's last report, as
for a software operation (see `Maintenance engine`_).

At ``drain_done`` the shutdown flops of the leaving ways rise, and their
requests fall one edge later. A leaving way goes off once its synchronized
power-good is low. A joining way keeps its RAMs shut down until its
synchronized power-good is high, then loads ``WAY_WAKE`` into its settle
counter, counts it down and becomes on. ``done`` is high in the first cycle
of a transition in which no way drains or wakes, and the register block then
clears ``WAY_STATUS.BUSY``, sets ``DONE`` and sets ``IRQ_STATUS`` bit 5.

Reset puts every way in the waking state with its request high and its RAMs
shut down, so the supplies are asked for again after a reset in
mid-transition and no RAM is read before its power-good has been seen.
``ready`` is set in the first cycle in which every way is on after reset, and
the register block registers it once beside the slice walk status, so the
ports open when both have finished. The synchronizer flops are not reset,
so power-good passes through a reset of the block.

Supply fault detector
~~~~~~~~~~~~~~~~~~~~~

One more flop per way holds the synchronized power-good of the cycle before,
so each cycle the detector sees the edge between cycles ``c - 1`` and ``c``.
A fall is a fault when the way's shutdown flop is low in cycle ``c``, which
is the case for a way that is on, a draining way up to cycle ``X`` and a
waking way from cycle ``P + 1``. A rise is a fault when the way is off. No
other state or edge counts, so the expected fall after the drain and the
expected rise of a waking way are never flagged.

The result is registered per way and reaches the register block as
``way_fault`` in cycle ``c + 1``. There each bit sets its ``WAY_FAULT`` flop,
and any bit sets ``IRQ_STATUS`` bit 6, at the same edge, so both read set
from cycle ``c + 2``. A clearing write and a pulse in the same cycle leave the
bit set, as for every interrupt status bit. The detector has no path back
into the way's state, shutdown or request flops, so a fault changes nothing
but the two registers. Note that the detector sees only sampled values. A
change of power-good shorter than a clock period can be missed by the
synchronizer, and a fall and a rise that both land between two samples are
not seen at all.

The previous-value flop is not reset, like the synchronizer. That is safe
because reset leaves every way waking with its RAMs shut down, where no edge
is a fault, so the wake after reset reports nothing. The pulse flops and
``WAY_FAULT`` are reset.

Response path
-------------

Every answer has a reorder entry reserved at acceptance, so the response unit
takes each line its crossbar offers (``rsp.ready`` is tied high). A stalled
R or B channel fills only that port's reorder buffer and does not back up
into the slices.

``bw_rob_order`` is used twice per port, with 128 read and 64 write entries.
It offers the next free entry one cycle ahead, so allocation costs no search
in the handshake cycle. One cycle after allocation, it links the new entry
behind the youngest live entry of the same ID (one tail pointer and one live
flag per ID). Linking takes two cycles. The first looks up the tail, makes
the new entry the tail, and decides whether the new entry waits. A tail that
left in that cycle or in the two cycles before does not count, because the
live flag of its ID clears two cycles after the leave. The second cycle
writes the entry's state from registers, with the entry as a one-hot vector.
An entry is ready when it is linked, complete and no longer waiting for its
predecessor, and one ready entry leaves per cycle, round-robin.

Answers and bypass leaves reach the entry flags through registers, because a
decode of an index that is fresh from the pick or from the crossbar to all
128 entries does not fit in a cycle of the flat top. A waiting entry is
released when its predecessor matches a registered copy of a leave index
(``released``), and the compare clears the wait flag at the end of that
cycle. In the same cycle a released entry that is complete can already be
picked, but only when no entry with a clear wait flag is ready. This keeps the
compare out of the round-robin pick. A released entry that is passed over is
ready like any other from the next cycle, and the round-robin start does not
move for a released pick. A leave releases at most one entry. The flags
therefore change as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event in cycle t
     - Effect on the entry flags
   * - An answer arrives and does not bypass
     - The entry is complete from cycle t + 2.
   * - An entry is selected
     - The entry is freed at the end of cycle t, from the one-hot pick.
   * - A line bypasses
     - The entry is freed at the end of cycle t + 1. It is not complete, so it
       cannot be selected in between.
   * - An entry leaves by either path
     - Its successor can be selected in cycle t + 1 if no other entry is
       ready, and from cycle t + 2 in any case. Its wait flag clears at the
       end of cycle t + 1. A line that arrives for the successor in cycle
       t + 1 counts as at the head and may bypass.

A same-ID stream that arrives in order therefore bypasses at one burst per
cycle. A same-ID chain that waits in the RAM, and a chain of B responses of
one ID, leave at one entry per cycle, and whenever another entry is ready the
unit takes that one instead, so the unit offers an entry in every cycle in which one
is complete at the head of its ID. An entry in error is complete as soon as
it is linked. An answer can arrive at any cycle after allocation, also
before the entry is linked. The join sets the done flag only for an entry in
error and leaves it as it is otherwise, and an error answer that reaches the
entries in the first link cycle is carried into the record that the join
writes.

Read lines go into a 1R1W RAM of 128 lines. A line whose entry is already at
the head of its ID bypasses that RAM and loads the R register directly, when
the R register is free and no line is staged from the RAM. Otherwise the
line is written into the RAM, waits to be selected, and passes through a RAM
read and a staging register, three cycles more than the bypass. The R register
holds one burst until its last beat, so bursts do not interleave. It walks the
burst's beat addresses inside the line and drives the 32-byte half that holds
each one. A line in error is sent as SLVERR beats with zero data. Write
entries carry no data, and a B register sends them in order per ID. It takes
the ID and error of the selected entry through an AND-OR of the one-hot pick
rather than by the encoded index, which keeps the encoder and a decode to
every entry off its path.

RAMs
----

Every array goes through ``bw_ram_1rw`` or ``bw_ram_1r1w``. The table gives
the default build.

.. list-table:: Per slice
   :header-rows: 1
   :widths: 16 26 12 22 24

   * - Array
     - Instance in ``bw_slice``
     - Wrapper
     - Words x bits
     - Macros (mapped build)
   * - Tag, one per way
     - ``u_pipe.u_lookup.u_tags.g_way[w].u_ram``
     - 1RW
     - 2,048 x 38 (31-bit tag, 7 check bits)
     - 1 ``fakeram7_2048x39`` per way, 16 per slice
   * - State
     - ``u_pipe.u_lookup.u_state.u_ram``
     - 1R1W
     - 2,048 x 144 (16 ways x 9 bits)
     - 96 ``fakeregfile_64x64`` (32 rows x 3 columns)
   * - Data, one per way
     - ``u_data.g_way[w].u_ram``
     - 1RW, 8 write groups
     - 2,048 x 576 (8 words x 72 bits)
     - 16 ``fakeram7_2048x39`` per way (8 groups x 2 columns), 256 per slice
   * - History table
     - ``u_cost.u_history``
     - 1R1W
     - 512 x 64
     - 8 ``fakeregfile_64x64``

.. list-table:: Per slave port
   :header-rows: 1
   :widths: 16 26 12 22 24

   * - Array
     - Instance in ``bw_llc``
     - Wrapper
     - Words x bits
     - Macros (mapped build)
   * - Read reorder data
     - ``g_port[p].u_resp.u_rd_data``
     - 1R1W
     - 128 x 512
     - 16 ``fakeregfile_64x64`` (2 rows x 8 columns)

A state row holds, per way, valid, dirty, pending, a 2-bit cost and a 4-bit
partition. The other storage is in flops:
48 fill buffers (512 data bits, 64-bit merge mask, 8 poison bits and an error
bit each), 16 write-back entries (line address, 512 data bits, 8 poison bits),
the MSHR file, the replay queue, the fill-ready queue, the output queues
(four lines per port) and the slice input FIFOs (two requests per port).

An index into an array or a packed vector whose size is not a power of two
(ways of a 10- or 12-way slice, 48 MSHRs and fill buffers, FIFO entries) is
compared with that size at every read and
write, and a read past the end gives zero. No reachable state indexes past
the end, so the compare only settles what the language leaves open. It folds
away where the size is a power of two, and in the default slice it slowed no
path that passes a guarded read. Note
that the simulator writes a packed element past
the end into the variables beside it, which made the first ops of the mid
build replay for a tag error that no way held. ``make elab`` fails on a read
or write by index that can pass the end.

The wrappers hold a behavioural array unless ``BW_ASAP7_MACROS`` is defined
and the array holds more than 4,096 bits. A mapped ``bw_ram_1rw`` is tiled by
``bw_ram_1rw_asap7`` on the one-port fakeram macro with the least total area
(``bw_asap7_pkg::ram_kind``). The fakeram macros have no write mask, so each
write group gets a separate column of macros whose chip enable is the group's
mask bit. Upper address bits select a row of macros, and the read multiplexer
uses the row of the last read. A mapped ``bw_ram_1r1w`` is tiled by
``bw_ram_1r1w_asap7`` on ``fakeregfile_64x64``, which has a bit write mask,
and narrow entries are folded side by side into one macro word when that
saves area. The package ``bw_asap7_pkg`` leaves ``fakeregfile_128x64`` out,
because the router left spacing violations and a short at its pins even with
one macro routed alone (layout guide, section "Register file macros"), and
``fakeregfile_32x46``, which would split the state rows of the layout build
into 32 macros. ``rtl/asap7_macros.f`` lists the tiling and
``rtl/asap7_models.f`` the simulation models of the macros, which are not
given to synthesis. Both wrappers keep their read data until the next read,
and a 1R1W read of an address written in the same cycle returns the old data.

The layout build of one slice with 256 sets maps to 2 ``fakeram7_256x32`` per
way for the 41-bit tags, 12 ``fakeregfile_64x64`` for the state (4 rows x 3
columns), 8 ``fakeregfile_64x64`` for the history counters and 24
``fakeram7_256x32`` per way for the data (see "Data RAM tiling" below).

Data array
~~~~~~~~~~

The data array holds one ``bw_ram_1rw`` per way, so that the RAMs of a way
can be shut down alone (interface specification, section "Way power-down").
Each way's RAM has ``NUM_SETS`` lines of 576 bits, in eight write groups of
one 72-bit codeword each. The RAMs share the set address, the encoded write
row and the word enables, and the way decode of an access raises the request
of one RAM only. The array registers the one-hot way of the last read, and a
one-hot AND-OR of that register with the held read of every RAM gives the
codewords that stage E registers. A RAM holds its last read through writes
and through accesses to other ways, so the codewords stay valid until the
next read.

Shutdown
~~~~~~~~

``bw_ram_1rw`` has a ``shutdown`` input, which the slice drives from the
way's bit of the shutdown vector for the tag RAM and the data RAM of that
way. While it is high the wrapper holds the chip enable low and drives zero
on its read data:

.. list-table::
   :header-rows: 1

   * - Part
     - While shutdown is high
   * - Chip enable
     - The request is gated with shutdown before the macro tiling, so no
       macro of the RAM sees a read or a write and the row register of a
       tiled RAM keeps its value.
   * - Read data
     - Zero, so the unknown output of a switched-off macro never reaches the
       way multiplexer or the tag compare.
   * - Behavioural array
     - At the first edge that samples shutdown high, every word is filled
       with unknown values (random in the Verilator tests, x in the
       four-state simulator), so a read after the wake returns unknown data
       until the word is written again. The held read is unknown from every
       edge that samples shutdown high until the first read after the wake,
       as the outputs of an unpowered macro float.
   * - Macro models
     - Keep their contents and their last read, because the fakeram macros
       have no supply pin.

The clamp and the gated request are written in ``bw_ram_1rw`` and not in the
tiling module ``bw_ram_1rw_asap7``, because the layout build keeps the
tiling as a module of its own (layout guide, section "Equivalence") and
synthesis moves no logic across it. In the data array, synthesis merges the
clamp into the AND of the way select, so it adds no gate to the read path.
In the netlist of ``make synth-slice_256k`` (RTL of commit ``8fde4c3``) the
path from a data macro output to the codeword register of stage E passes one
``AO332x1`` (clamp and way select), one ``OR5x1`` and the ``AO32x1`` of the
stage E hold, with 1,760.2 ps of slack at the slow corner. With the clamp
inside the tiling, as first written (commit ``cc25e70``), each data macro
output passed an extra ``AND2x2`` of 27.6 ps before the way select. That
figure comes from a synthesis of the data array alone at 256 sets with the
tiling kept, run through the unit rule of the synthesis makefile::

   make synth-da SYNTH_EXTRA_UNITS=da SYNTH_TOP_da=bw_data_array \
     SYNTH_PARAMS_da="-GNUM_SETS=256 -GNUM_WAYS=16" \
     SYNTH_KEEP_da="bw_data_array bw_ram_1rw_asap7"

In the tag array the clamp comes before the compare and the decoder, where
it is one gate.

The bound checker ``bw_ram_1rw_chk`` fails on a request to any 1RW RAM while
its shutdown is high, and on read data other than zero while it is high,
which in four states includes unknown data. The RAM has no reset, so the checker starts at the
eighth clock edge of the simulation, after the first reset has reached the
units that drive it. ``bw_data_array_chk`` makes the same check for each way
from the slice's reset. Neither knows the settle time of a waking way
(``WAY_WAKE``), so an access between the fall of shutdown and the cycle in
which the way is on is not flagged by them. The RAM unit tests
(``dv/unit/common/test_ram.py``) run traffic between random shutdown
windows on the behavioural and the mapped builds, and show that the checker
stops a request to a shut-down RAM after the chip enables stayed low.

Data RAM tiling
~~~~~~~~~~~~~~~

The package tiles each way's data RAM alone, on the kind with the least total
macro area. The table compares the tiling of one RAM for all ways, as the
array had it before, with the tiling per way. Areas are the macros' Liberty
areas for the whole array.

.. list-table::
   :header-rows: 1

   * - Build
     - One RAM for all ways
     - One RAM per way
   * - Default slice (2,048 sets)
     - 256 ``fakeram7_2048x39`` (16 rows x 8 groups x 2 columns),
       858,587 um\ :sup:`2`
     - 256 ``fakeram7_2048x39`` (16 per way, 8 groups x 2 columns),
       858,587 um\ :sup:`2`
   * - Layout slice (256 sets)
     - 32 ``fakeram7_2048x39`` (2 rows x 8 groups x 2 columns),
       107,323 um\ :sup:`2`
     - 384 ``fakeram7_256x32`` (24 per way, 8 groups x 3 columns),
       132,090 um\ :sup:`2`

The default slice keeps its macros and area. The layout slice takes 12 times
as many macros and 23% more macro area, because a way of 256 lines fills
only an eighth of a ``fakeram7_2048x39``, and the third column of each
group uses 8 of its 32 bits. The kinds that give a 256-line way fewer macros
cost far more area:

.. list-table:: Data macros of the layout slice by kind
   :header-rows: 1

   * - Macro
     - Per way
     - Per slice
     - Area (um\ :sup:`2`)
     - Signal pin pitch (um)
   * - ``fakeram7_256x32``
     - 24
     - 384
     - 132,090
     - 0.528
   * - ``fakeram7_256x34``
     - 24
     - 384
     - 140,346
     - 0.528
   * - ``fakeram7_128x64``
     - 32
     - 512
     - 176,120
     - 0.144
   * - ``fakeram7_256x256``
     - 8
     - 128
     - 352,241
     - 0.144
   * - ``fakeram7_2048x39``
     - 16
     - 256
     - 858,587
     - 1.776

The tiling rule is kept. The only kind with fewer macros at a bearable area
is ``fakeram7_256x256``, at 2.7 times the area, and its pins stand 0.144 um
apart with the supply straps 0.048 um from the pin edge, the geometry of
``fakeregfile_128x64`` that the router could not clear. ``fakeram7_256x32``
is the macro of the tag RAMs, which routed without a violation in every
layout run, and the layout places the 384 data macros by hand in a regular
array (layout guide, section "Running the layout"). Note that the same rule
picks ``fakeram7_128x64`` for a way of 128 lines (the ``max`` build), whose
pins have the same dense geometry. That build is not laid out.

Budgets
-------

Design figures are derived from the RTL. Measured figures come from ``make
test``, which runs ``dv/tests/test_top.py`` with the tests of
``dv/tests/top_perf.py`` on the default build against a memory model with a
read latency of 100 cycles. The measured figures below were taken on the RTL
of commit ``ded7cbd`` with every way on, by ``make test JOBS=2
TESTS=dv/tests/test_top.py BW_TB_BUILDS=default BW_TB_MODULES=top_perf``,
which passed its 4 tests. The single-beat figure comes from the same tests
on commit ``c5f0aeb``, where the other figures have the same percentages and
latency. The bound
checkers are in the simulation build, as ``make test`` builds it.

.. list-table::
   :header-rows: 1
   :widths: 26 18 26 30

   * - Item
     - Target
     - Design figure
     - Measured (``make test``)
   * - Read-hit latency, AR handshake to first R beat, idle
     - at most 12 cycles
     - 10 cycles
     - 10 cycles on every port and slice
       (``top_perf::idle_read_hit_latency``)
   * - Read-hit throughput, 64-byte reads, uniform addresses
     - 90% of 4 x 256 bits per cycle
     - 100%, limited by R
     - 100.0%, 9,600 beats in 2,400 cycles
       (``top_perf::read_hit_throughput_64_byte``)
   * - Read-hit throughput, single-beat reads
     - 90%
     - 100%
     - 99.6%, 4,799 beats in 1,204 cycles
       (``top_perf::read_hit_throughput_single_beat``)
   * - Streaming misses, one slice
     - 85% of one R beat per cycle
     - 48 MSHRs per 110 cycles, 87.3%
     - 87.0% on every slice, measured over 1,035 of the 1,497 cycles that
       its 600 line reads take (``top_perf::streaming_misses_every_slice``)
   * - Clock
     - 450 MHz (2.22 ns) at the slow corner
     - about 1.7 32-bit adds of logic per stage after the macro output delay
     - given in the timing guide, section "Results", for synthesis, and in
       the layout guide, section "Results", for the layout of the 256 KiB
       slice

Read-hit latency
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - 0
     - AR handshake, burst decode, home slice, partition and snapshot, request
       register loaded
   * - 1
     - Request falls through the empty slice FIFO and wins stage A
   * - 2
     - T, tag and state RAM read
   * - 3
     - C, tag compare
   * - 4
     - D, hit decided
   * - 5
     - M, data RAM read
   * - 6
     - E, raw codewords registered
   * - 7
     - O, correction, answer pushed into the output queue
   * - 8
     - Answer at the head of the output queue, loaded into the response
       crossbar register
   * - 9
     - Line at the head of its ID bypasses the reorder RAM into the R register
   * - 10
     - First R beat valid

Streaming misses
~~~~~~~~~~~~~~~~

An MSHR comes back 110 cycles after the miss that took it entered stage A.
Each line uses two pipeline slots (miss and fill), about 0.87 ops per cycle at
this rate.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - 0
     - Miss admitted in stage A
   * - 3
     - D allocates the MSHR, the read order falls through its queue into the
       AR register
   * - 4
     - AR handshake
   * - 104
     - First R beat
   * - 105
     - Last R beat, current issued count sampled
   * - 106
     - Beat registered into the fill buffer, fill event falls through to stage
       A
   * - 109
     - Fill op in D, classification, MSHR freed
   * - 110
     - The freed MSHR counts at admission

Read-hit throughput
~~~~~~~~~~~~~~~~~~~

A 64-byte read needs two R beats, so a port needs half a line per cycle, and
single-beat reads need one line per cycle. Each port's crossbar carries one
line per cycle, and the ingress sends at most one request per cycle. With
single-beat reads on four ports, the eight slices decide about 0.5 ops per
cycle each. Each slice has one output queue per port, so an answer waiting
for one port does not block answers for another.

Timing structure
~~~~~~~~~~~~~~~~

The following choices keep stages within the clock:

* Stage C compares tags raw and replays on a nonzero syndrome, so the
  correction is off the compare path.
* The data array returns raw codewords, and stage E registers them before any
  logic. The read multiplexer of the data macros spans several hundred
  microns in the layout and takes the cycle of E alone, and stage O decodes
  and corrects.
* The replacement pick works on cost levels and needs no subtraction.
* Memory R beats are registered in ``bw_writeback`` before the fill buffer,
  so no path runs from a memory port into stage A. This costs one cycle in the
  miss loop.
* The classification compares against each limit separately, and the CS
  window bounds are precomputed.
* The cost unit registers the history lookup of a fill before it reads the
  history table and enters the lookup queue. The fill pick of stage A follows
  the registered read beat through the fill-ready queue, which falls through
  when empty, so without the register one path ran from the memory side into
  the lookup queue.
* Slice events and error reports are registered at the register block, and
  the 48-bit counters add in halves with a registered carry. The high half of
  a counter is latched a cycle after its low half is read, from the
  registered address, when it already holds the carry of the read cycle.
* The register read picks the counter array by address bit 9 alone, which
  tells the partition counters (0x1000 to 0x11FF) from the stash counters
  (0x1200 to 0x127F) inside their windows, so the wide counter mux does not
  wait for the full compare of ``paddr``. Elaboration stops with an error if
  the register map moves a window so that bit 9 no longer tells them apart.
* Stage C sorts the ways for victim choice (see "Replacement"), and each
  slice registers its configuration at its edge.
* The reorder buffer offers its free entry a cycle ahead, and links a new
  entry in two cycles, so the tail lookup and the per-entry updates are in
  different cycles. The output queues and crossbar are registered.

Synthesis figures for every stage are in the timing guide.

Known limitations
-----------------

* The state row has no check bits. A changed state bit is used as it is and
  is not reported (interface specification, section "Memory errors and
  ECC").
* A tag error in a pending way, that is a way whose self-fill is in flight,
  is not reported, because the self-fill writes the tag again.
* A set walk that waits for pending ways wakes at every fill of its set,
  not only at the fill that clears the last pending way, so it replays once
  for each fill of its set during its wait. A maintenance line op wakes at
  every fill of its slice, like a read.
* Unexpected memory responses are told apart by ID alone. A late response
  whose ID waits again is taken as the answer, and the real answer is then
  dropped and logged (interface specification, section "Unexpected memory
  responses").
* A range of line ops has one op in flight between the engine and the
  slices, so a slice that does not take its op holds the range for every
  slice. Line ops therefore run at most one per cycle for the whole block.
  This was found by reading the RTL and is not measured.
