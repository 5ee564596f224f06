==========================
Flufftail-AMO Architecture
==========================

Flufftail-AMO sits next to the snoop filter and LLC of one home slice. A
request comes in on the fabric, waits in a tracker until its line is owned,
runs through a short execute pipeline on the unit's own copy of the line and
leaves as a response. The home interface takes lines from the home and gives
them back. Everything runs on the fabric clock, 2.5 ns at the ASAP7 slow
corner. The Interface Specification says what is seen at the ports, and this
document explains how the inside is built.

Units
=====

::

              REQ, DAT in                          RSP, DAT out, SNP
                   |                                       ^
                   v                                       |
          +----------------+   RETRY, grants      +----------------+
          | fabric ingress |--------------------->|     egress     |<---+
          +----------------+                      +----------------+    |
                   | alloc                                ^  wakes      |
                   v                                      |             |
          +----------------+   IS    +--------------------+--+          |
          |   trackers     |-------->| line buffer + pipeline |         |
          | operand RAM    |         | int ALU, FP lanes      |         |
          +----------------+         | accumulate manager     |         |
              |   ^                  +------------------------+         |
       acquire|   |grant, slots            ^ fill    | release read     |
              v   |                        |         v                  |
          +-------------------------------------------------+           |
          |                home interface                   |           |
          +-------------------------------------------------+           |
             A  |  ^ D       E |    ^ B       C |         notices        |
                v  |           v    |           v           |            |
                      home                        barrier, monitor ------+

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Unit
     - Job
     - Storage
   * - ``fl_fabric_ingress``
     - Takes headers and operand beats, checks requests, decides accept,
       hold or retry, keeps the retry counters and the owed queue
     - Header FIFO (8), beat FIFO (16), counters per requester
   * - ``fl_tracker``
     - 64 trackers with their line and ordered chains, issue pick
     - Tracker flops, operand RAM
   * - ``fl_home_if``
     - Acquires, grants, evictions, recalls, C queue, epoch counter
     - Acquire table (64), slot table (32), C queue, not-held queue
   * - ``fl_line_buffer``
     - 32 owned lines, the IS to WB pipeline, forwarding, commit indices
     - Line data RAM in two banks
   * - ``fl_int_alu``
     - Lane-wise integer ALU over 64 bytes, 128-bit compare-and-swap
     - None
   * - ``fl_fp_datapath``
     - Eight FP64 lanes, each two FP32 or four FP16 or BF16, four stages
     - Pipeline flops
   * - ``fl_acc_manager``
     - Eight accumulate slots, partial choice, combine tree, drains
     - Partial RAM in four banks
   * - ``fl_barrier``
     - 256 barriers, timeout sweeper, wake multicast
     - Barrier RAM, arrival mask RAM
   * - ``fl_monitor``
     - 1,024 monitors in 256 sets of four, wake lookups
     - Monitor RAM, per-set flops
   * - ``fl_egress``
     - Response queue with reserved entries, arbitration, output credits
     - Response data RAM
   * - ``fl_csr``
     - APB4 registers, error capture, counters, sticky flags
     - Flops

Variant I is the same top with ``HAS_FP`` 0. It leaves out the FP datapath
and the accumulate manager and refuses their requests at ingress.

A request's life
================

Take a buffer-hit integer fetch add. Cycle numbers count from the cycle in
which its header is registered at ingress.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Cycle
     - Stage
     - Work
   * - 0
     - Ingress
     - Header registered in the header FIFO, operand beat in the beat FIFO
   * - 1
     - Ingress
     - Format and poison checks, retry rules, tracker allocation. The
       tracker table searches its 64 entries for the tail of the line chain
       and the tail of the requester's ordered stream, and the slot table
       for an owned line.
   * - 2
     - IS
     - The tracker is valid and ready and is picked. Its WB slot and an
       egress entry are reserved. The operand RAM read is started.
   * - 3
     - RD
     - Operand and line data arrive, or forwarded data is taken
   * - 4
     - EX
     - Integer ALU, one cycle
   * - 5
     - WB
     - Line written, commit index taken, tracker freed, response and fetch
       data pushed to egress
   * - 6
     - Egress
     - RSP flit and DAT beat registered on the fabric

The response leaves in cycle 6, two cycles inside the budget of 8. An FP
fetch atomic runs F1 to F4 in place of EX and reaches WB six cycles after
IS, so it leaves in cycle 9 against a budget of 12. A request that misses the
buffer becomes a chain head, sends an acquire, and issues once the grant has
put the line in a slot.

Pipeline and hazards
====================

WB accepts one operation per cycle. IS keeps a small vector of reserved WB
cycles. An integer operation issued at *t* reserves *t* + 3 and an FP
operation reserves *t* + 6, and IS holds any operation whose cycle is already
taken. For example, an FP add issued at cycle 10 owns WB cycle 16, so an
integer add to any line cannot issue at 13 and goes at 14 instead.

Every operation in flight carries its line slot and the bytes it writes (or
its partial index in accumulate mode). An operation issues only when each
earlier operation in flight on overlapping bytes will have its result at a
forwarding point when the new one needs it. There are two forwarding points.
EX and F1 take the data of the operation in WB, whose register holds the EX
output of an integer operation or the F4 output of an FP one, and the source
is chosen by tag as the youngest older operation of the same line. The RAM
read in RD takes the WB write data when the rows match, because the RAM
returns old data when it is read and written in the same cycle. Under the
issue rules the producer is always in WB at the consumer's EX or F1, in WB
at its RD, or already written back, so nothing else is needed.

.. list-table:: Two integer adds to the same bytes, B issued *g* cycles after A
   :header-rows: 1
   :widths: 12 88

   * - *g*
     - Where B gets A's result
   * - 1
     - B is in EX while A is in WB, so B takes A's result from the EX
       output register
   * - 2
     - B is in RD while A writes, so B takes the WB write data in place of
       its RAM read of the same row
   * - 3 or more
     - Line data RAM

So integer operations on one line issue every cycle. An FP operation behind
an integer one takes the integer result at F1. Any operation behind an FP
operation on the same bytes issues at least four cycles after it, so that
its RD meets the FP result in F4 and its EX or F1 meets it in WB. Direct FP
atomics to the same bytes therefore issue at most one every four cycles.
Accumulate mode exists to lift that limit, because four partials take turns
and each gets four cycles.

Ordered streams add one more rule. An ordered operation may issue once its
ordered predecessor has issued, and IS then also holds it until its WB cycle
falls after the predecessor's, whatever the lines. An integer add issued one
cycle after an FP predecessor would reach WB two cycles before it, so it waits
until four cycles after the FP issue.

The pipeline model described in Protocol models checks these rules cycle by
cycle, with every operation on a line overlapping every other, and each rule
switched off gives one of its counterexamples.

Trackers and chains
===================

A tracker holds one accepted request, its descriptor in flops and its
operand in the operand RAM. Two chains link trackers.

- The line chain links a new request behind the youngest unissued tracker of
  the same line. A request with no such tracker is a chain head. Only heads
  can issue, so a line's requests issue in acceptance order.
- The ordered chain links an ordered request behind the youngest live
  ordered tracker of the same requester. The request may issue once that
  predecessor has issued, or once it has committed when either of the two is
  a barrier or monitor request.

A head finds its line in one of two ways. At allocation it takes slot *s*
when the slot table shows *s* owned with a matching line. Otherwise it asks
the home interface to acquire the line, and the grant notice names the slot
when the line arrives. When a head issues, its line-chain successor becomes
head and inherits the slot from the next cycle, so a hot line can issue every
cycle. When the home interface says a slot is lost (recall or eviction), the
head holding it drops it and will acquire again.

The pick is oldest ready tracker first, with trackers on urgent slots ahead
of the rest. A slot is urgent while a recall or eviction waits for the first
operation since its grant, which is how the grant-first-op rule gets its
priority. A tracker marked with a grant error needs no slot and passes
through the pipeline without touching a line, answered ST_ERR_HOME.

Ownership
=========

The home interface keeps an acquire table indexed by tracker id, a table of
the 32 line slots, a queue of C messages and a queue of not-held acks.

An acquire leaves on A once no release of its line is waiting in the C
queue. When D brings a grant, the home interface writes the line into a free
slot in a bank whose write port is free in that cycle (the banks are split by
slot parity), sends E in the same cycle, bumps the epoch counter and tells
the trackers and the line buffer. D is never held for an operation to get
ready. It is held only while no slot is free or E is not ready.

To keep slots free, the home interface evicts owned lines whose issued
operations have committed, least recently used first. A line with requests
still waiting can be evicted, and they acquire it again. An eviction stops
issue to the slot, waits for its busy bit to clear, reads the line through
the bank's read port and queues WB_DIRTY or EVICT_CLEAN on C. The busy bit
counts an operation from the cycle after its issue. The slot also stops
taking issues only from the cycle after the stop, so an operation issued in
the stop cycle is still counted and its result is in the released data.


The release read goes like this. The home interface asks for slot *s* at
cycle *t*. The line buffer blocks issue to that bank at *t*, so the read port
is free at *t* + 1, and the data comes back at *t* + 2.

A recall looks up its line in the slot table and the C queue. If the line is
owned, it is stopped like an eviction, drained if it is in accumulate mode,
read and acknowledged. If an eviction of the line is still queued and not yet
valid on C, that entry becomes the recall ack. If the line is not held, a
RACK_NOTHELD goes to the not-held queue, which leaves on C after any message
for that line already queued. Recall acks leave ahead of evictions of other
lines.

Grant-first-op. After a grant, a recall or eviction of the line first checks
whether the chain head can issue. If it can, the slot is marked urgent, the
head issues with priority, and only then is issue stopped. If the head is
held by its ordered stream, the recall goes ahead at once. Without this, a
home that recalls each line right after granting it could keep one atomic
waiting for ever. A recall waits at most 8 cycles for that first issue,
because egress can hold the head when the fabric withholds RSP credits, and
we do not want the recall bound to depend on the fabric.

Recall bound
------------

The 32 cycles from B valid to the ack on C are budgeted like this for a
recall that comes just after a grant, with C ready and no other recall ack
waiting. The release read request is registered, so picking the slot, the
read and the C register take 4 cycles.

.. list-table::
   :header-rows: 1
   :widths: 60 12 12

   * - Step
     - Integer line
     - FP line
   * - Recall registered, looked up in the slot table and C queue
     - 2
     - 2
   * - Grant-first-op wait, at most
     - 8
     - 8
   * - Issue stopped, last operation from IS to WB
     - 4
     - 7
   * - Release pick, read and C register
     - 4
     - 4
   * - Total
     - 18
     - 21

The testbench has seen at most 17 cycles. An accumulate line also needs its
drain, four inner and two outer passes through the FP pipeline (about 14
cycles), which would take an FP line to 35 cycles. That does not fit yet, so
the first-op wait or the drain has to shrink when accumulate mode is built.

Retry
=====

Ingress holds headers in an 8-entry FIFO. A header at the head that finds no
available tracker waits up to the hold window, because at high load a tracker
usually frees within a few cycles and a RETRY costs two extra RSP flits and a
resend. Once any requester is owed a credit, newcomers without the credit bit
are retried at once so that they cannot jump the queue.

Ingress keeps ``owed`` and ``unsent`` per requester and an owed queue of
requester ids. Each cycle in which the queue is not empty and the tracker free
count exceeds the reserved count, it grants the head requester one credit and
reserves a tracker. The grant goes to egress, which holds one pending grant,
puts it on the next COMP or RETRY flit to the same requester, or sends a
CREDIT flit when none comes. The grant check runs every cycle rather than on
a tracker freeing, so a free tracker is never left idle while credits are
owed.

Egress
======

Egress has 16 response entries. IS reserves one for every issued operation,
so WB never waits for egress. Fetch data is kept in the response data RAM.
Egress arbitrates round robin among pipeline responses, ingress responses,
standalone grants and wakes, and sends a flit only when it holds a credit for
the channel. Pipeline responses leave in WB order, and DAT out beats follow
their responses in order.

FP datapath and accumulate manager
==================================

The FP datapath has eight FP64 lanes. Each splits into two FP32 or four FP16
or BF16 lanes, so one pass handles 64 bytes of direct FP data. Add runs in
four stages, and minimum and maximum use the same stages so that every FP
operation has the same depth. The rounder also takes wide inputs and a narrow
result, which the outer add of the combine tree needs.

The accumulate manager has eight slots. Each slot holds four partials of up
to 32 wide elements (1,024 bits), with a valid bit per partial element and a
touched bit per element in flops. The partial RAM is banked by partial index,
so one pass can read two partials at once. An accumulate add of up to 32
bytes fills the eight FP64 lanes in one pass, and a 64-byte FP32 add takes
two.

A combine runs six passes: P0 + P1 and P2 + P3 for each half of the line,
then the outer add for each half. The outer pass rounds straight to the
storage format in the line's rounding mode and writes only touched elements.

For example, with FP32 elements the wide values are FP64, so a line half is
eight elements. Pass 1 reads P0 and P1 of half 0 from banks 0 and 1, pass 2
reads P2 and P3 of half 0 from banks 2 and 3, and so on.

Barriers
========

Each barrier entry holds its participant count, arrival count, generation,
timeout, deadline and state bits. The arrival mask (one bit per requester)
is in a second RAM. Both RAMs are single-port, so every update is a read
followed by a write.

The sweeper reads one entry in each idle cycle of the barrier RAM and gets
at least one slot in four, so it visits all 256 entries within 1,024 cycles.
Deadlines are kept in ticks of 1,024 cycles against a free-running tick
counter. Every read-modify-write of an entry, the sweeper's included, blocks
other accesses to that barrier until its write has landed, so a last arrival
and a timeout cannot both close one generation.

After reset the sweeper first clears all 256 entries, and barrier requests
wait in their trackers until it is done.

Monitors
========

The monitor RAM holds 256 sets of four ways (line tag and requester). Valid
bits, the overflow flag and a count of queued ARMs per set are in flops. A set
is occupied while it has a valid entry, its overflow flag or a queued ARM.

ARMs, DISARMs and lookups go through one queue in order. Each owned line has
a watched bit, set at grant time from the set's occupancy and when an ARM hits
an owned line. An atomic that commits on a watched line queues a lookup and
clears the bit, so atomics on unwatched lines cost no RAM access. Counting an
ARM from the moment it enters the queue means a grant that lands while the
ARM waits still sets the watched bit.

A lookup in an overflowed set sends a broadcast wake and clears the stored
entries and the overflow flag. The queued ARM count is left alone, so ARMs
still waiting are written later and keep the set occupied. A lookup that
finds the queue full sets the pending broadcast instead of stalling WB.
Notices never wait on B for the same reason.

RAMs
====

RAMs are reached only through ``fl_ram_1r1w`` and ``fl_ram_1p``. In synthesis
the wrappers map arrays over 4,096 bits to ASAP7 macros. The 1R1W RAMs use
the fakeregfile 64x64 macro (one read and one write port, bit write mask) and
the single-port RAMs use fakeram7 macros.

.. list-table::
   :header-rows: 1
   :widths: 22 18 12 48

   * - RAM
     - Size
     - Type
     - Macros
   * - Operand RAM
     - 64 x 576
     - 1R1W
     - 9 fakeregfile 64x64 side by side (512 data and 64 mask bits)
   * - Line data RAM
     - 2 banks of 16 x 512
     - 1R1W
     - 8 fakeregfile 64x64 per bank, 16 of 64 rows used
   * - Response data RAM
     - 16 x 520
     - 1R1W
     - 9 fakeregfile 64x64, 16 rows used
   * - Partial RAM
     - 4 banks of 16 x 512
     - 1R1W
     - 8 fakeregfile 64x64 per bank. A row is one half of one slot's
       partial.
   * - Barrier RAM
     - 256 x 68
     - 1P
     - 2 fakeram7 256x34
   * - Arrival mask RAM
     - 256 x 256
     - 1P
     - 1 fakeram7 256x256
   * - Monitor RAM
     - 256 x 256
     - 1P
     - 1 fakeram7 256x256 (four 50-bit ways used)

The small depths waste rows, but the regfile macros are the only 1R1W
macros in the PDK and the line and partial RAMs need a read and a write in
the same cycle. Line poison, slot state, valid bits and counters live in
flops, so nothing relies on RAM contents after reset.

Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Budget
     - Target
     - How it is met
   * - Buffer-hit integer fetch
     - 8 cycles
     - Issue straight from allocation, one-cycle ALU, response registered
       once (6 cycles)
   * - Buffer-hit FP fetch
     - 12 cycles
     - As above with F1 to F4 (9 cycles)
   * - Distinct lines, 100-cycle home
     - 0.55 per cycle
     - 64 acquires in flight. A tracker lives about 100 + 6 cycles, so 64
       trackers carry about 0.6 per cycle. Hold window, two data RAM banks,
       512-bit home data.
   * - One hot line, integer adds
     - 0.9 per cycle
     - One issue per cycle with forwarding, one RSP flit and one DAT beat
       per cycle at egress
   * - One hot line, accumulate FP32 adds
     - 0.9 per cycle
     - Four partials, F4 forwarding, banked partial RAM, requests of up to
       32 bytes
   * - Clock
     - 400 MHz
     - One 128-bit add with forwarding mux in EX, 64-entry searches in one
       cycle, FP add in four stages

At 0.55 new lines per cycle the two banks see about 1.1 writes (fills and
operations) and 1.1 reads (operations and evictions) per cycle between them,
within their two writes and two reads.

RSP carries at most one flit per cycle, and it carries every COMP, RETRY and
standalone CREDIT flit. With a fraction *f* of requests retried at 0.55
accepted requests per cycle, the load is about 0.55 x (1 + 2 *f*) flits per
cycle, so the hold window has to keep *f* below about 0.4. Lane-wise fetches
need two DAT out beats each, so a hot line of them runs at 0.5 per cycle at
most.

The EX path is the tightest, estimated at 2.1 to 2.4 ns against 2.5 ns, so
the integer ALU with its forwarding mux is synthesized on its own early.
