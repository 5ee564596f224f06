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
     - Acquires, grants, evictions, recalls, C queue, epoch counter. Recalls
       and the C queue are in ``fl_home_release``.
     - Acquire table (64), slot table (32), C queue, not-held queue
   * - ``fl_line_buffer``
     - 32 owned lines, the IS to WB pipeline, forwarding, commit indices
     - Line data RAM in two banks
   * - ``fl_int_alu``
     - Lane-wise integer ALU over 64 bytes, 128-bit compare-and-swap
     - None
   * - ``fl_fp_datapath``
     - Eight FP64 lanes (``fl_fp_lane``), each two FP32 or four FP16 or
       BF16, four stages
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

The larger units are split into modules of their own, one per file in
``rtl``. ``fl_amo`` instantiates the units, and ``fl_pkg`` holds the sizes,
encodings and flit formats that they share.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Modules below the unit
   * - ``fl_fabric_ingress``
     - ``fl_ingress_decode`` (checks and operand placement),
       ``fl_ingress_retry`` (owed and unsent counts, owed queue, grants),
       ``fl_ingress_beat_buffer``, two ``fl_ingress_credit_return``
   * - ``fl_tracker``
     - ``fl_trk_search`` (newcomer and grant error searches),
       ``fl_trk_pick`` (issue rules, age matrix, pick),
       ``fl_trk_acquire`` (acquires of chain heads), package ``fl_trk_pkg``
   * - ``fl_home_if``
     - ``fl_home_acq`` (acquire table and A), ``fl_home_release`` (recalls,
       release pick and C queue, with ``fl_home_rack_order``),
       ``fl_home_lru`` (slot LRU)
   * - ``fl_line_buffer``
     - ``fl_lb_data_ram``, ``fl_lb_slot_state``, ``fl_int_alu``,
       ``fl_lb_response`` (response record of EX and F1),
       ``fl_lb_long_pipe`` (F1 to F4, holding ``fl_fp_datapath``),
       ``fl_lb_wb``
   * - ``fl_fp_datapath``
     - ``fl_fp_lane`` (one 64-bit lane), which holds four ``fl_fp_unit``
       slices. A slice runs ``fl_fp_prep`` (F1, with ``fl_fp_unpack``),
       ``fl_fp_align_add`` (F2), ``fl_fp_normalize`` (F3) and
       ``fl_fp_round`` (F4). Package ``fl_fp_pkg``.
   * - ``fl_acc_manager``
     - ``fl_acc_slots`` (slot binding and records, action decision, frame
       ends), which holds ``fl_acc_pick`` (with ``fl_acc_lru``),
       ``fl_acc_frames``, ``fl_acc_issue`` (registered tracker issue and
       the passes in RD) and ``fl_acc_holds`` (holds towards the trackers
       and the home interface). ``fl_acc_datapath`` holds the partial RAM,
       ``fl_fp_widen`` and the forwarding into F1. Package ``fl_acc_pkg``.
   * - ``fl_monitor``
     - ``fl_monitor_queue``, ``fl_monitor_table``, package
       ``fl_monitor_pkg``
   * - Shared
     - ``rtl/prim``: ``fl_reset_sync``, ``fl_fifo``, ``fl_arb_rr``,
       ``fl_ram_1p``, ``fl_ram_1r1w``

The assertions of a unit sit in a checker module of its own in ``rtl/chk``
(``fl_tracker_chk.sv``), which a bind file (``fl_tracker_bind.sv``) attaches
to the unit. The twins of the formal properties are in ``*_proof_chk.sv``
with their own bind files, and ``fl_chk.f`` lists all of these for the
simulation builds. The cover modules of the FP datapath, the accumulate
manager and the barrier unit (``*_cov.sv``) are listed in
``dv/coverage/cover.f`` instead. ``fl_chk_enable.svh`` holds the enable that
keeps every checker quiet until the first reset.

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
     - Header registered in the header FIFO, operand beat in the beat FIFO,
       format and poison checks
   * - 1
     - Ingress
     - Retry rules, tracker allocation. The
       tracker table searches its 64 entries for the tail of the line chain
       and the tail of the requester's ordered stream, and the slot table
       for an owned line.
   * - 2
     - IS
     - The tracker is valid and ready and is picked. The operand RAM and
       line RAM reads start from the pick. The issue itself comes last,
       once no release read blocks the bank, and it reserves the WB slot
       and an egress entry.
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

The response leaves in cycle 6, which is 7 cycles after the request flit
(the testbench counts from the flit, a cycle before the header is
registered) against the budget of 8. An FP fetch atomic runs F1 to F4 in
place of EX and reaches WB six cycles after IS, so it leaves in cycle 9, 10
cycles after its request flit against a budget of 12. A request that misses the
buffer becomes a chain head, sends an acquire, and issues once the grant has
put the line in a slot.

Pipeline and hazards
====================

WB takes one operation per cycle. Integer operations and READ are short
operations and reach WB three cycles after IS. FP operations are long
operations. They run F1 to F4 in place of EX and reach WB six cycles after IS.
Barrier and monitor requests also take the long path, without a line, so that
their responses are made at WB like every other pipeline response. IS keeps a
vector of reserved WB cycles. A short operation issued at *t* reserves *t* + 3,
a long one reserves *t* + 6, and IS holds an operation whose cycle is already
taken. Nothing reserves a cycle later than a long operation does, so only a
short operation can find its cycle taken.

IS has two parts. The pick chooses the oldest ready tracker, and the issue
confirms it unless the release read's bank block, which arrives late in the
cycle, stops it (see Home interface). The operand and line RAM reads start
from the pick alone, so the block reaches no RAM enable, and the tracker
chains are updated from the pick with the issue as the last term. The WB and
egress reservations, the busy counts of the line slots and the accumulate
manager's registered issue take the issue. The home interface's slot LRU
takes it one cycle later, from its own flops.

On a hot FP line a long operation could issue every cycle, and every short
operation would then find its WB cycle taken. IS therefore keeps long
operations out for a cycle when a short operation is held for its WB cycle
(see Issue rules), and the held operation gets a WB cycle within three
cycles.

Forwarding
----------

F1 starts from the same registers and the same line select as EX. Only the
FP valid, opcode, format and rounding mode of F1 are loaded with the EX
registers into eight copies of their own, one per FP lane (see FP datapath
and accumulate manager). The WB register holds a whole line image, the EX
output of a short operation or the F4 output of an FP operation, so
forwarding never looks at bytes. There are two forwarding points.

- RD takes the WB write data in place of its RAM read when the slots match,
  and the landed register when the WB of the previous cycle wrote the slot.
  The RAM returns old data when a row is read and written in the same cycle.
- At the end of RD we compare slots with the operation that enters WB in the
  next cycle, which is the short operation in EX or the long operation in F4.
  On a match EX or F1 takes the WB register in the next cycle.

A poisoned FP operation passes through the FP lanes with empty masks, so its
WB image is the unchanged line and later operations forward the right data.

Issue rules
-----------

- Short operations on one line issue back to back.
- An FP operation right behind a short operation on its line takes the short
  result at F1, in the same way as an integer operation would at EX.
- Any operation behind an FP operation on its line issues at least four cycles
  after it, whatever bytes the two touch. Its RD then meets the FP result in
  F4 and its EX or F1 meets it in WB, and the operations of one line reach WB
  in issue order.
- This includes an FP operation behind an FP operation, so direct FP atomics
  to one line issue at most one every four cycles. We hold on the line and not
  on overlapping bytes because forwarding carries whole line images. An FP
  operation on other bytes that started from a line image without the earlier
  FP result would write that stale image back over it.
- An ordered operation holds at IS until its WB cycle falls after that of its
  ordered predecessor, whatever lines they target. A short operation behind a
  long predecessor therefore waits four cycles too.
- A barrier or monitor request issues only once its ordered predecessor has
  committed and only while its unit is ready, and its ordered successor waits
  for it to commit. A barrier request that the barrier unit sent back also
  waits for wake room (see Barriers).

For example, FP add A, integer add B and READ C go to one line in that order.
A issues at cycle 10 and B is ready from cycle 11.

.. list-table:: FP add A, then integer add B and READ C on one line
   :header-rows: 1
   :widths: 10 30 30 30

   * - Cycle
     - A (FP)
     - B (integer)
     - C (READ)
   * - 10
     - IS
     - Held behind A
     - Waits behind B
   * - 11 to 13
     - RD, F1, F2
     - Held behind A
     - Waits behind B
   * - 14
     - F3
     - IS
     - Waits behind B
   * - 15
     - F4
     - RD. A enters WB next, so EX will take the WB register.
     - IS
   * - 16
     - WB, line written
     - EX on A's result
     - RD. Takes A's WB write data, and B enters WB next.
   * - 17
     -
     - WB
     - EX on B's result
   * - 18
     -
     -
     - WB

A and B reach WB in issue order even when B touches bytes A does not.

Accumulate adds are the one exception to the four-cycle hold. Four partials
take turns, so add n+4 of a line, four cycles after add n, is the first to
use its partial again and meets add n's result in F4. The trackers therefore
do not hold an accumulate add behind an earlier accumulate add of its line,
and every other operation still waits the four cycles behind one.

Short operations also need a fair share of IS beside long ones. When a
short operation could issue but its WB cycle is taken, and the two IS cycles
before also started long operations or accumulate passes, no long operation
issues in that cycle, so its cycle is free at most three cycles later. In
the first cycle after such a stall the short operations also go ahead of
older long operations. Without this, a hot accumulate line, which always has
older adds waiting, takes the freed cycle again, and an integer fetch beside
it waited 125 cycles in simulation. With it, the short operation issues
three cycles after its first stall at the latest, given a free egress entry.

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
head holding it drops it and will acquire again. The head drops the slot one
cycle after the notice, when the slot already reads as not owned, so nothing
can issue to it in between. Its waiting bit may stay set for that cycle,
which the home interface ignores for a stopped slot. The delay keeps the home
interface's stop choice out of the trackers' next-state logic.

The pick is oldest ready tracker first, with trackers on urgent slots ahead
of the rest. A slot is urgent while a recall or eviction waits for the first
operation since its grant, which is how the grant-first-op rule gets its
priority. A tracker marked with a grant error needs no slot and passes
through the pipeline without touching a line, answered ST_ERR_HOME.

Home interface
==============

The home interface keeps an acquire table indexed by tracker id, a table of
the 32 line slots, a queue of C messages and a queue of not-held acks. The
slot table, grants, evictions and stops are in ``fl_home_if``, the acquire
table and A in ``fl_home_acq``, and recalls, the release pick and the C queue
in ``fl_home_release``.

An acquire waits in the table while a slot still holds its line, and it
leaves on A once the release of that slot has left on C. When D brings a
grant, the home interface writes the line into a free slot in a bank whose
write port is free in that cycle (the banks are split by slot parity), sends
E in the same cycle, bumps the epoch counter and tells the trackers and the
line buffer. D is never held for an operation to get ready. It is held only
while no slot is free in a bank whose write port is free, or E is not ready.
While acquires are outstanding, evictions therefore go first to a bank that
has no slot free or on its way out.

To keep slots free, the home interface evicts owned lines whose issued
operations have committed, least recently used first. The LRU order takes
each issue one cycle late, which keeps the issue off the enables of its age
matrix. A slot touched in the cycle before is busy and never a victim, and a
fill in the cycle before the late touch keeps its place as the more recent
of the two, so the victims are the same as with an immediate touch. A line with requests
still waiting can be evicted, and they acquire it again. An eviction stops
issue to the slot, waits for its busy bit to clear, reads the line through
the bank's read port and queues WB_DIRTY or EVICT_CLEAN on C. The busy bit
counts an operation from the cycle after its issue. The slot also stops
taking issues only from the cycle after the stop, so an operation issued in
the stop cycle is still counted and its result is in the released data.


The release read goes like this. The home interface asks for slot *s* at
cycle *t*. The line buffer gives that bank's read port to the release at *t*
and blocks issue to the bank in the same cycle, the row comes out of the RAM
at *t* + 1, and the data comes back at *t* + 2.

The block reaches the trackers late in the cycle, because it depends on the
release pick and on the opening pass at IS. The pick therefore runs without
it, and the block only stops the final issue. When the tracker picked in
that cycle needs the blocked bank, no tracker issues, even if a younger one
on the other bank is ready. This costs one issue cycle per release read at
most, and it keeps the block off the age search.

A pick that the block stops still starts its RAM reads (see Pipeline and
hazards). Its line RAM read asks for the bank that the release read already
holds, and the release read chooses the row, so nothing changes in RD.

A recall looks up its line in the slot table and the C queue. If the line is
owned, it is stopped like an eviction, drained if it is in accumulate mode,
read and acknowledged. If an eviction of the line is still queued and not yet
valid on C, that entry becomes the recall ack. If the line is not held, a
RACK_NOTHELD goes to the not-held queue, which leaves on C after any message
for that line already queued. Recall acks leave ahead of evictions of other
lines, as described under C queue below.

From the stop until its release is picked, a slot is in state SLOT_DRAIN,
and in that state the accumulate manager drains an accumulate line before
the release may be read. The home interface drives this stop
(``hif_acc_stop_o``) from a flop of its own, loaded from the same next state
as the slot state, so it always equals the drain state and the port has no
decode or fan-out of the slot state in front of it. The checker assertion
``a_stop_is_drain`` compares the flop with the drain state in every cycle,
and the ``home_stop`` proof shows the same without a bound.
The manager registers the stop again before its pick uses it, so it acts on
a stop one cycle after the slot enters SLOT_DRAIN. Its release hold in that
first cycle was made before it saw the stop. That is safe, because a slot
whose hold is low then has nothing left to drain (see Stops in the
manager).

Grant-first-op. After a grant, a recall or eviction of the line first checks
whether the chain head can issue. If it can, the slot is marked urgent, the
head issues with priority, and only then is issue stopped. If the head is
held by its ordered stream, the recall goes ahead at once. Without this, a
home that recalls each line right after granting it could keep one atomic
waiting for ever. A recall waits at most 8 cycles for that first issue,
because egress can hold the head when the fabric withholds RSP credits, and
we do not want the recall bound to depend on the fabric.

C queue
-------

Every C message takes the same path. The release pick registers the chosen
slot (or a not-held line), the line buffer returns the data two cycles
later, and the message then waits in a queue of four places until the home
takes it. The places are counted from the pick register on, so the pick
register and the two read stages hold places too. A message picked in the
cycle another one leaves C takes the freed place at once, which keeps one
message per cycle with C ready.

The queue is not a FIFO. Entries stay where they were written, and a 4 by 4
age matrix records which came first. Each cycle the queue presents its
oldest recall ack if it holds one, and otherwise its oldest entry. An entry
counts as an ack when it is a RACK_NOTHELD or when its slot has been
recalled, so an eviction that a recall turns into its ack moves ahead too.
The kind is still set as the message is presented. Once a message has been
valid on C without being taken, a lock flop keeps it there until it is, so
an ack passes only entries that were never presented.

For example, take C held low with EVICT_CLEAN of line 1 valid on C and
WB_DIRTY of lines 2 and 3 queued behind it. A recall of line 4 stops its
slot, the line is read, and its RACK_DATA takes the fourth place. When C is
ready again, line 1 leaves, then the RACK_DATA of line 4, then lines 2
and 3.

An ack cannot pass a message of its own line. A slot holds one line and has
at most one release in flight, and a recall gets RACK_NOTHELD behind its own
line only when that release was already valid on C, where it stays until
taken. Each line therefore keeps its order on C.

Writebacks and evictions must leave room for an ack while C is held. A
release picked as an eviction may start only while fewer than three places
hold such releases, and a recall ack may take any free place. With three
evictions waiting, an ack therefore still gets in. A release that a recall
turns into an ack after its pick keeps its eviction count until it leaves,
which only makes the room larger. The cap allows three evictions every four
cycles. ``dr06_distinct_rate`` and ``mix_distinct_rate`` measure 0.574 and
0.573 distinct lines per cycle with it, the same as before the cap.

Only one ack is sure to fit. In a recall storm with C held, the other acks
wait at the pick and enter as places free up once C is ready again, and
evictions already queued can leave in the gaps, up to three ahead of such
an ack. Evictions are never picked while an ack is due, so the count does
not grow.

The head is an AND-OR mux of the four entries under a one-hot pick. In front
of it sit a lookup of each entry's recall flag by slot and a four-way age
compare, where the FIFO had a pointer mux. The queue has 32 flops more than
the FIFO it replaced (age matrix 16, used flags 4, lock 5, eviction flags 7)
and 7 fewer (FIFO pointers and count).

Recall bound
------------

RECALL_BOUND is 80 cycles. An accumulate line must be drained before its
release, and the drains share one FP pipeline in frames that start six cycles
apart (see FP datapath and accumulate manager). The manager grants recall
drains in recall order, so a drain waits for the drains of lines recalled
before it, at most seven because each of them holds one of the eight
accumulate slots. It can also wait for one frame of another kind, granted
while none of those lines was settled yet. Every drain is granted one cycle
after it is asked for (see Frames), and the counts below include that cycle.

The worst cases we know have both. In the first, lines 1 to 8 are
accumulating with both halves touched and are recalled in cycles 0 to 7,
each with its first add held (by egress, for example) until its first-op
wait ends, so they are stopped in cycles 10 to 17. Line 1 gets a two-pass
add in cycle 9 and is settled only in 12. Line 8's first operation is a
read, which asks for a snapshot in 10. No stopped line asks for a drain in
11, so the snapshot frame is asked for then, granted in 12, and keeps every
other frame out until 18. The drains are granted every six cycles from 18
in recall order, line 8's last.

The second is the case that showed the round-robin order to be wrong.
Lines 1 and 3 to 8 are accumulating and are recalled in cycles 0 to 6, and
line 9, just granted, in 10. Line 1 has a two-pass add in 9 and is stopped
in 10. Line 9's first add needs an opening, which it asks for in 10 and is
granted in 12 with the last free accumulate slot. Its open frame keeps every
other frame out until 18, and its add can issue only from 19, so it is
stopped in 20 with one half touched. Lines 3 to 8 are stopped in 11 to 16.

The table follows the line drained last, with C ready.

.. list-table::
   :header-rows: 1
   :widths: 56 22 22

   * - Step
     - Snapshot ahead, line 8
     - Late opening, line 9
   * - Recall valid on B
     - 7
     - 10
   * - Registered, looked up, stop raised after the grant-first-op wait of
       8 cycles
     - 17
     - 20
   * - Frame of another kind granted, other frames wait six cycles
     - 12
     - 12
   * - Drains of the seven lines recalled before, granted from 18 on, six
       cycles apart
     - 18 to 54
     - 18 to 54
   * - Own drain granted
     - 60
     - 60
   * - First pass at IS
     - 62
     - 62
   * - Last outer pass at IS (half 1, or half 0 when only that half is
       touched)
     - 70
     - 67
   * - Outer pass from IS to WB, slot no longer busy, release hold down
     - 77
     - 74
   * - Release pick, read and C register, acknowledge valid on C
     - 81
     - 78
   * - Two opening passes in the bank of the release read
     - 83
     - 80
   * - Cycles from the recall
     - 76
     - 70

That leaves four cycles of margin in this form. A read-only review of the
age-order change reported a worse form, with a second snapshot frame and a
third frame ahead of the drains. Before the requests were registered, the
last recalled line's acknowledge came 77 cycles after its recall in that
form. The registered requests move every drain of it one cycle later, as
in the table, so it now comes to 78 cycles, which leaves two. That is the
worst case we know. No test builds that form yet, and a random probe at
the manager's ports reached 76 before the change and has not been run
since. Line 8's drain is granted 43 cycles after its stop, line 9's only
40, because an opening line can take its first add only seven cycles after
its open frame is granted. Openings that wait for
the freed slots start only after the drains, and two of their passes can
take the bank of the release read, which the last row counts. No frame of a
lower class starts while a stopped line asks for one. The last add to a
line is issued in its stop cycle at the latest, and its frame starts at
least four cycles later, so the partial forwarding never stretches the
schedule. Eight lines stopped in 10 to 17 with no frame ahead are drained
from 13 on, and the last of them has its acknowledge 71 cycles after its
recall.

This is a count of the worst cases found, not a proof that no case is
worse. It assumes that every stop comes up when its recall's first-op wait
ends. The home interface picks among ready stops round robin, so with
several recalls ready in one cycle a stop can come later than that, which
the count leaves out.

We order by recall and not by stop for that reason, because the stop
arbiter can stop a line recalled first after the others. The order was
round robin before. With it, and with the action decided in one cycle, line
1 of the late opening case was drained last, in 59, and its acknowledge came
82 cycles after its recall.

The holds take an action of the manager one cycle late (see Holds). That
moves a release only when the action itself ends the release hold, which
happens when a slot that is not live is freed or a request is dropped. In
the cases above every release hold ends with the WB of the line's last
outer pass, an event that the holds take in its own cycle, and the recalled
lines are drained for their stops, not as victims, so the count is not
affected.

``unit.acc_manager`` runs both cases of the table at the manager's ports,
with the recall taken as ten cycles before the stop, and checks every
line's acknowledge against RECALL_BOUND. It also runs the eight stops with
no frame ahead (line 8's release hold dropping in 72) and a case where
line 1 is recalled first and stopped last, whose drains go in the order 2,
3, 1 and then 4 to 8.

An integer or direct FP line needs no drain, and its recall takes 2 cycles
of lookup, 8 of first-op wait, 4 or 7 for the last operation to reach WB and
4 for the release, 21 cycles at most. The testbench has seen at most 17.

Retry
=====

Ingress holds headers in an 8-entry FIFO. A header at the head that finds no
available tracker waits up to the hold window, because at high load a tracker
usually frees within a few cycles and a RETRY costs two extra RSP flits and a
resend. While any requester is owed a credit, a newcomer without the credit
bit waits at the head in the same way and takes no tracker, because it must
not jump the owed queue. It takes a tracker from the cycle after the last
owed credit was granted, or gets RETRY when its window ends first. We take
"credit owed" from the valid bit of the registered grant candidate, so the
rule adds no path from the owed queue into the allocation, and a grant and a
newcomer never compete for the last free tracker. An ordered
newcomer whose requester still has retried requests not yet resent is the
one case that gets RETRY at once.

For example, a recall has kept hot line L away for 200 cycles, the 64
trackers are full, and the header at the head gets RETRY when its window
ends. The next header waits. Once L is granted again its trackers free about
one per cycle. The first free tracker is reserved by the grant of the owed
credit, and the waiting header takes the next one that frees. The retried
request comes back later through the queue with the credit bit and takes the
reserved tracker at once.

Ingress keeps ``owed`` and ``unsent`` per requester and an owed queue of
requester ids. Each cycle in which the queue is not empty and the tracker
free count exceeds the reserved count and the two-entry grant queue has room,
it grants the head requester one credit and reserves a tracker. The grant
goes to egress, which holds one pending grant. Egress puts it on a COMP or
RETRY flit to the same requester when one is at the head of the pipeline or
ingress responses, and otherwise sends a CREDIT flit. The grant check runs
every cycle rather than on a tracker freeing, so a free tracker is never left
idle while credits are owed.

The unsent counts and the owed queue sit in ``fl_ram_1r1w`` wrappers and are
read one cycle ahead: the unsent row when a header enters the decide stage,
and the oldest entry of each queue bank in every cycle. The owed counts stay
in flops because the decide stage and the grant candidate read and write the
counts of two requesters in one cycle, and a grant can change the count of a
waiting header. The unsent counts and the owed queue are each under the 4,096
bits at which the wrapper places a macro, so today the wrapper still builds
them from flops, and a register-file macro can replace them later without a
change to ingress. The beat FIFO (16 beats of 260 bits) stays in flops outside
any wrapper, because the checks need its two oldest beats in the cycle the
header is decoded. It holds the beats in two banks of 8, even places in one
and odd places in the other (``fl_ingress_beat_buffer``). The two beats at
the head always lie in different banks, so each bank is read once per cycle
like a plain array with one read port. Each bank holds 2,080 bits, under the
4,096 bits above which an array must sit on a RAM macro.

Egress
======

Egress has 16 response entries. IS reserves one for every issued operation,
so WB never waits for egress. A barrier request sent back at WB releases its
entry unfilled. Fetch data is kept in the response data RAM.
Egress arbitrates round robin among pipeline responses, ingress responses
and standalone grants on RSP. Wakes leave on SNP, where a second arbiter
chooses between the barrier and monitor wake queues. A flit is sent only
when egress holds a credit for its channel. Pipeline responses leave in WB order, and DAT out beats follow
their responses in order.

FP datapath and accumulate manager
==================================

The FP datapath has eight 64-bit lanes, and each lane has four slices. The
FP64 slice takes the whole lane in FP64 and element 0 of the lane in FP32,
FP16 and BF16. An FP32 slice takes element 1, and two slices with 11-bit
significands and 8-bit exponents take FP16 and BF16 elements 2 and 3. Every
slice is the same design sized by its widest format, and narrower formats sit
in it with their fraction left-aligned, so one pass handles 64 bytes of direct
FP data. Minimum, maximum and the conversion of a lone operand are turned into
an add with a zero second operand, so every operation has the same four
stages.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - F1
     - Unpack both operands, order them by magnitude, settle NaN, infinity,
       invalid and the min and max choice, and compute the alignment distance
   * - F2
     - Swap, shift the smaller operand right with guard, round and sticky
       bits, and add or subtract
   * - F3
     - Count leading zeros and shift left, never past the minimum normal
       exponent of the result format, so subnormal results come out aligned
   * - F4
     - Round at the precision of the result format, judge tininess after
       rounding, apply FTZ, handle overflow, and merge the slice results
       with the bytes that no element touched

Each lane is a module of its own, ``fl_fp_lane``. It splits its operands
among the slices, keeps the use bits of its slices from stage to stage,
merges their results and ORs their flags. ``fl_fp_datapath`` holds the stage
valids and the format, narrow flag and bypass bytes of each pass, and packs
the eight lane results into the line.

The valid and control of a pass come as eight equal copies, one per lane
(``lb_fp_valid_i[k]`` and ``lb_fp_ctrl_i[k]``), and the stage valids and
pass controls in ``fl_fp_datapath`` are kept per lane as well. Each copy
drives its own lane and the bypass bytes and result packing of that lane.
We do this for layout, where the lanes are eight blocks spread over the
datapath. A single control net to all eight missed the slew limit after
routing (DR-36). The copies are loaded from flops of their own in the line
buffer and the accumulate manager. Yosys merges equal flops even when their
signals carry ``keep``, so every copy is an ``fl_keep_reg`` instance, a
module that synthesis keeps whole. The datapath checker asserts that the
copies are equal in every cycle.

A narrowing pass feeds the exact sum of two wide elements to the same
rounder with the narrow format selected, so the sum is rounded once. The
narrow results are packed into the low 256 bits. ``make synth
SYN_DESIGN=fl_fp_datapath`` gave 128,424 cells and 7,564 flops, with every
stage meeting 2.5 ns before placement by more than 1 ns.

Accumulate slots
----------------

``fl_acc_manager`` has eight accumulate slots. A slot is bound to one line
slot while that line is in accumulate mode and holds everything the line
needs apart from its data: the storage format and rounding mode of the
opening add, the FTZ bit of that format read at opening, the valid bits of
P1 to P3, the touched bits, a live bit and the slot state. The manager also
keeps a small record per line slot (in accumulate mode, accumulate slot,
format and rounding mode, and the next partial ``n mod 4``), because the
trackers and IS look lines up by line slot.

All the bit vectors use one layout whatever the format. A line half is 32
storage bytes and widens to one 512-bit row, and we give a bit to every
16-bit unit of the half, 16 per half and 32 per line. Unit *w* of half *h*
covers storage bytes ``32h + 2w`` and ``32h + 2w + 1`` and wide bytes ``4w``
to ``4w + 3`` of the row. An FP32 element owns two units and an FP16 or BF16
element one, so a mask or a valid vector converts by picking or repeating
bits. P0 has no valid bits because it is valid everywhere.

The live bit is set by the first add that is not answered ST_ERR_POISON. A
slot that was opened but is not live has nothing to combine and is freed
without a pass or a ``cidx``.

When a ninth line opens, the victim is the least recently used slot that is
accumulating and not already busy with a frame. Use is counted at opening
and at every add, one cycle after its issue, when the add reaches the
manager's RD. A slot with an add in RD is not chosen in that cycle.

Partial RAM
-----------

The partial RAM has four banks, one per partial index, each
``fl_ram_1r1w`` of 16 rows by 512 bits. Row ``2a + h`` of bank *p* holds half
*h* of partial *p* of accumulate slot *a*. An add reads one bank and an
inner pass two, so no pass ever needs two rows of one bank. Only add and
opening passes write the RAM, at WB, and WB takes one pass per cycle, so the
write ports never clash. Inner results are never written. The outer pass
picks them up from the WB register, as shown below.

The manager reads the RAM one stage later than the line buffer reads its
line. The address is formed in RD and the row comes out of the RAM in F1,
where it goes straight into the FP lanes. A pass that needs a row written by
an earlier pass finds it at one of three places. Producer and consumer are
at least four issue slots apart, and the tags are compared in RD, so F1 sees
flops on its mux selects.

.. list-table:: Partial forwarding, consumer issued *d* cycles after the producer
   :header-rows: 1
   :widths: 12 88

   * - *d*
     - Source at F1
   * - 4
     - The accumulate WB register. The producer is in F4 when the consumer
       is in RD.
   * - 5
     - The landed register, which holds the WB result of the previous cycle.
       The consumer read the row in RD while the producer wrote it, and the
       RAM returned the old row.
   * - 6 or more
     - Partial RAM

Note that the landed register takes every WB result of the manager, inner
passes included, because the outer pass uses it too (see Frames). A poisoned
add writes no row and has no tag to match. Two matches can then only come
from a poisoned add and the add right behind it, which took the same
partial, and the pass in F4 wins because it is the younger.

Passes
------

Every accumulate pass goes through the FP lanes as a long operation. It
holds IS for one cycle and reserves WB six cycles later. The manager gives
the line buffer the lane inputs at F1 and takes the lane outputs at F4 into
its own WB register.

.. list-table::
   :header-rows: 1
   :widths: 14 30 28 28

   * - Pass
     - Inputs at F1
     - Lane control
     - Result at WB
   * - Add
     - a = P\ *p* half *h* (valid bits of P\ *p*, all for P0), b = operand
       half *h* widened (operand mask)
     - FADD in the wide format, RNE, no FTZ
     - Row of P\ *p*. Flags for the request.
   * - Open
     - a = line half *h* widened, b none
     - As add
     - Row of P0 (the widened line, bit for bit)
   * - Inner
     - a = P0 or P2, b = P1 or P3, half *h*, masked by the touched bits
     - As add
     - Not stored. Flags to the combine.
   * - Outer
     - a = P0 + P1 and b = P2 + P3 of half *h*, masked by the touched bits
     - FADD with narrow set, storage format, the slot's rounding mode and
       FTZ as ``ftz_out``
     - Touched bytes of half *h* of the line. Flags to the combine.
   * - Commit
     - No valid element
     - As add
     - Only a drain ``cidx``

Widening happens in RD in one ``fl_fp_widen`` with the slot's FTZ bit. Its
input is the operand half for an add or the line half from the line buffer
for an opening pass. Masking the combine inputs with the touched bits keeps
untouched elements out of the flags, because an untouched element can hold
a signaling NaN or non-FP data.

Adds
----

The trackers issue an accumulate add like any long operation. The manager
only registers the issue at IS, because the pick is the deepest logic of the
unit and nothing of the manager may hang behind it in the same cycle. It
registers the final issue valid, after the release read's bank block, so a
tracker that was picked but blocked leaves no trace in the manager. In RD
the manager looks up the line slot, takes partial *p* = ``n mod 4``, reads
row ``2a + h`` of bank *p*, where *h* is the first half the request
targets, and increments ``n``. The line buffer's poison check is known in
the same cycle, so a poisoned add simply leaves ``n`` alone, sets no bit and
writes no partial. The next add of the line, issued one cycle later, takes
its partial in its own RD and always sees the right ``n``, so lines with
poisoned chunks also run one add per cycle.

The lookup in RD feeds only the pass and the bits it sets. The action
decision of the same cycle must also know which line slot has an add in RD
(see Frames). It reads that from a flag per line slot, registered at IS from
the issue's line slot, so no decision waits for the lookup. The half 1 pass
of a two-pass add sets the flag of its first pass's line slot.

Each pass sets the valid and touched bits of the units it adds and the live
bit in RD. Add n + 4 goes to the same partial and issues four cycles later at
the earliest, and it reads the valid bits in its own RD, four cycles after
they were set. That is the case of DR-16.

.. list-table:: An add issued at *t*
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Manager
   * - *t* (IS)
     - The issue is registered, with its line slot, halves and opcode
   * - *t* + 1 (RD)
     - Line slot lookup, partial and ``n``, partial RAM read, valid and
       touched bits, operand widened, forwarding tags compared
   * - *t* + 2 (F1)
     - Partial row from the RAM, the landed register or the WB register,
       into the lanes
   * - *t* + 5 (F4)
     - Lane result into the accumulate WB register
   * - *t* + 6 (WB)
     - Partial RAM write, flags to the line buffer

A lane-wise add with mask bits in both halves needs two passes into the same
partial. The trackers know this from allocation and do not issue such an add
when the next IS is already taken. The manager keeps a flop that is set when
the registered issue is a two-pass add, and that flop is the half 1 pass at
IS in the next cycle. Only the opcode, accumulate bit and halves of the
issue go into it, never a lookup, so it stays right behind the pick. The
half 1 pass takes its partial and its accumulate slot from the first pass
in RD. The line buffer keeps the request's record back one cycle and sends
it down with the second pass, so the request commits once, at *t* + 7, with
the OR of both passes' flags. The half 1 pass sets its own bits one cycle
after the first, so it still reads the valid bits from before the request.
Two adds later the same partial comes round again at *t* + 4 or later, so
each of its rows still has four or more cycles between uses.

The slot block works out the units and the poison of an add in RD itself,
from the operand mask and the line buffer's poison bit. For the half 1 pass
it keeps its own copy of the first pass's high-half units and poison bit,
as the datapath block does for its lane inputs. The two blocks are laid out
apart, and this keeps the bits set in RD from going through the datapath
block and back in one cycle.

READ and DRAIN on a line slot with a snapshot or kept flags are also seen by
the manager one cycle after IS. Their issue sets a one-hot flop per line
slot in IS. In the next cycle the snapshot bit that the trackers see is
masked with it, and the manager's own decision treats the snapshot and the
kept flags as taken. The bits themselves are cleared at the end of that
cycle. Without the mask, a second READ of the line could issue on the same
snapshot, and a recall seen in that cycle could commit flags that the DRAIN
has already taken.

Frames
------

Every injected pass except the second half of an add is scheduled in a frame.
A frame is granted two cycles before it starts, so the IS busy flags the
trackers see are flops. Frames start six cycles apart, or at least nine
cycles after the previous one, so that no two passes ever want the same IS.

.. list-table:: Passes of a frame, by cycle after its start
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Frame
     - 0
     - 1
     - 3
     - 4
     - 5
     - 8
   * - Combine
     - Inner P0+P1, half 0
     - Inner P2+P3, half 0
     - Inner P0+P1, half 1
     - Inner P2+P3, half 1
     - Outer, half 0
     - Outer, half 1
   * - Open
     - Open, half 0
     - Open, half 1
     -
     -
     -
     -
   * - Commit
     - Commit
     -
     -
     -
     -
     -

The outer pass of half 0 issues five cycles after the first inner pass. In
its F1 it takes P0 + P1 from the landed register, one cycle after that sum
was in WB, and P2 + P3 from the WB register, so neither inner result needs
storage. Half 1 keeps the same distances three cycles later.
Six passes occupy cycles 0, 1, 3, 4, 5 and 8, and the cycle 8 pass of one
frame falls in the free cycle 2 of the next, so back-to-back combines use
every IS slot. A combine leaves out the three passes of a half with no
touched unit, and those cycles go to the trackers. The last pass of a frame
carries its end: the drain ``cidx`` if the drain has one, the routing of the
combine flags, and the state change at its WB.

A combine frame is granted only when the line slot has been held for at
least one cycle and no add issued to its slot in the two cycles before, so
its first inner pass is four or more cycles behind the last add. The add of
the cycle before the request is in the manager's RD in the request cycle,
and the add of the request cycle is in RD in the grant cycle, which is where
each cycle looks for it. The rule covers every drain on the line slot,
freeing a slot that is not live included, and every add pass, the half 1
pass of a two-pass add included, because an add pass sets the live and
touched bits only at the end of its RD. An open frame is requested only when
the line buffer reports the line slot not busy. Its passes read the line RAM
at IS, so every earlier write has landed. Nothing can issue to the line slot
between the request and the grant, because the opening request holds it.

The manager grants at most one action per cycle. Requests come from stopped
line slots (recall or eviction), from the trackers, and from the victim of
an opening. Recalls go first, evictions next and everything else last.
Among recalls and among evictions the line recalled or stopped first wins,
and everything else is round robin. While a frame of a higher class waits,
no lower class frame starts. Actions that need no pass (freeing a slot that
is not live, choosing a victim, dropping a request that is no longer needed)
are granted in the same way but need no frame slot.

A decision takes two cycles. In the request cycle every line slot works out
what it wants from the records and the registered stops, each stop class
keeps its oldest request, the round robin picks one request of the last
class, and the three requests go into flops with the action and drain
ending that each line slot asked for. In the grant cycle the highest class
with a request wins, and the records and the frame engine take the action
through an AND-OR over the one-hot grant rather than through a mux on the
granted index. The frame spacing and the line slot granted in a cycle are
known early in that cycle from the registered requests, so the request
cycle takes both into account without waiting for the grant. It asks
whether a frame may start in the next cycle, and the line slot granted now
asks for nothing, because its records do not show the action yet.

The records a request was worked out from are one cycle old when it is
granted, so the grant cycle checks what may have changed in between.

- A drain whose line slot has an add in RD is not granted, so an add that
  issued in the request cycle is still in the drain.
- A request of the last class on a line slot that has been stopped since is
  not granted. The stop's own request follows in the next cycle.
- An opening that finds no free accumulate slot, or a victim choice that
  finds a victim already chosen, no candidate or a free slot, is granted
  with no effect, and the line slot asks again. The free slot and the victim
  are those of the grant cycle.

The first two cost the class its request for one cycle. A victim needs no
request, registered stop or add in RD on its line. We test that on the
decoded line of each accumulate slot. Whether there is a victim at all
comes from the candidates directly, because the LRU age matrix is a total
order and always has an oldest candidate. The holds are kept out of the
grant cycle, as the next section describes.

Both halves used to share one cycle, and the fifth ``make pnr-acc_slots``
run missed 2.5 ns by 68.7 ps on 626 endpoints. Its worst paths ran from the
add flags of RD and from the registered stop through the wanted actions,
the age filter, the round robin and the AND-OR into the frame records and
the next-IS busy flop, about 1.7 ns of logic before placement and about
700 ps of wires after routing. The Blocks section gives the figures of
the split.

The order of recalls and evictions comes from an age matrix over the 32
line slots, with one flop for each pair (496 flops). A slot enters it as
the youngest when the home interface raises its recall or its stop,
whichever comes first. The matrix is loaded from those port bits and
their registered copies, all flops, so its own update path is short. In
the request cycle, each stop class keeps only its requests that have no
older request beside them, an AND with the matrix and a 31-input OR per
line slot, so the registered request of class 0 or 1 is exactly one.

Holds
-----

The manager holds a line slot towards the trackers
(``acc_trk_slot_hold_o``) while a request of the trackers for it waits, an
open frame on it has not yet reached the partial forwarding, or its
accumulate slot is combining or is a victim. It holds the release
(``acc_hif_slot_hold_o``) while the line is in accumulate mode, keeps a
DRAIN's flags, has a request waiting or has an accumulate slot bound to it.
Both holds are flops. They are loaded from the next state of the records
as the events of the cycle leave it (adds and carriers in RD, frame ends at
WB and new requests of the trackers), but before the action that the pick
grants. The action reaches the holds one cycle later through the records.
The holds use the line of each accumulate slot from before the cycle, which
is right because only an opening changes it, and the opening is not in the
holds yet.

We keep the action out because the pick and the holds do not fit one cycle
together. With the action in, paths from the registered stop and the other
records ran through the pick, the next state and the holds, about 2.3 ns of
logic, and the fourth ``make pnr-acc_slots`` missed setup by 17.2 ps on 34
such endpoints after routing. Now no path crosses both.

Leaving the action out changes a hold only in the cycle after an action.

- An action that ends a hold lowers it one cycle later. That is the case
  when a slot that is not live is freed without a pass, or a request that is
  no longer needed is dropped.
- An action that starts a hold finds it up already, because the request
  behind it holds the line slot. An opening granted at *t* holds its line
  slot at *t* + 1 through its request, which the holds still see, and from
  *t* + 2 through the open frame. A combine for a request of the trackers
  is held the same way, and a combine or commit for a stop needs no hold
  because the trackers no longer see the slot as owned.
- The choice of a victim is the exception. Its line slot has no request,
  so the hold rises only two cycles after the choice.

.. list-table:: A victim chosen in cycle *t*
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Manager and trackers
   * - *t*
     - The pick grants the victim choice. An add or a request of the
       trackers may reach its line.
   * - *t* + 1
     - The victim bit is set. After a request at *t* the hold is up, no add
       can issue, and the pick asks for the drain, which it can grant at
       *t* + 2. Otherwise the hold is still low, another add (one or two
       passes) may issue, and the pick waits.
   * - *t* + 2
     - The hold is up. The pick asks for the drain if no add is in RD.
   * - *t* + 3
     - The drain is granted if no add issued at *t* + 1
   * - *t* + 4
     - The drain is granted if a single-pass add issued at *t* + 1
   * - *t* + 5
     - The drain is granted if a two-pass add issued at *t* + 1

The pick asks for a victim's drain only once its tracker hold is up, and an
add of *t* + 1 is then in RD, which the settled rule already waits for.
Without the rule the drain could be asked for at *t* + 1 and granted at
*t* + 2 with only the add check of the grant cycle between it and the add
issued at *t* + 1. When the frame spacing forbids these cycles, the drain
comes later. ``unit.acc_manager`` runs 77 victim cases and sees the drain
granted at *t* + 2 to *t* + 5 after a request at *t*, at *t* + 5 after a
two-pass add at *t* + 1, and at *t* + 3 to *t* + 6 otherwise. The checker
asserts that every drain granted finds its line slot held or stopped
(``a_drain_held``) and no add in RD (``a_drain_settled``).

Stops in the manager
--------------------

The stop and recall bits of the home interface go into flops of the manager
(``hif_acc_stop_q`` and ``hif_acc_recall_q``) before anything uses them.
A stop that came straight from the home interface into the pick missed
2.5 ns after layout with only 160 ps left to the home interface side. Every
request of the manager therefore takes a stop one cycle after the slot
enters SLOT_DRAIN, and its grant comes one cycle after that (see Frames).
That covers the stop requests and their classes, the victim choice and the
opening requests that a stop cancels. For a stop raised in cycle *T* the
cycles run as follows.

.. list-table:: A stop raised in cycle *T*
   :header-rows: 1
   :widths: 10 45 45

   * - Cycle
     - Home interface and trackers
     - Manager
   * - *T* - 1
     - The stop is chosen (SLOT_STOP to SLOT_DRAIN) and the trackers are
       told the slot is lost. An operation or a request of the trackers
       can still reach the slot in this cycle.
     - Asks and grants without the stop
   * - *T*
     - SLOT_DRAIN, stop raised. The trackers see the slot as not owned, so
       nothing new reaches it.
     - Asks and grants without the stop. The release hold is the
       registered one, made at *T* - 1.
   * - *T* + 1
     - The release can be picked once hold and busy are low
     - Asks with the stop, and drops a request of the last class on the
       line slot. The release hold is the registered one, made at *T* from
       the next state before the action of *T* (see Holds).
   * - *T* + 2
     -
     - Grants a drain asked for at *T* + 1
   * - *T* + 4
     -
     - First pass at IS of a drain granted at *T* + 2

The hold of *T* comes from a flop loaded at *T* - 1 and cannot know of the
stop, but it is enough. A slot whose hold is low at *T* is clean (not in
accumulate mode, no kept flags, no request of the trackers and no
accumulate slot bound to it), and nothing can reach it from *T* on, so the
manager has nothing to do for it in *T* whether it sees the stop or not.
The action of *T* - 1 is not in that flop, but an action can only start
work on a line slot that the flop already holds for the release. We
do not force the hold high in *T* with the raw stop. That term would change
nothing but the recall time of an idle line, and it would make a path from
the home interface's stop flop through the manager back into the release
pick, which neither unit's own timing run sees as a whole. The checker
asserts instead that a slot whose release may go before the manager has
seen the stop is clean and gets no action.

The last add to a stopped line issues at *T* - 1 at the latest and is in RD
at *T*. A single-pass add leaves the line settled at *T* + 1, so the drain
is asked for then and granted at *T* + 2, as with no add at all. The half 1
pass of a two-pass add is in RD at *T* + 1, and the line settles at
*T* + 2, so the drain is granted at *T* + 3. Either way the first inner pass
issues four or more cycles behind the last add pass, which the partial
forwarding covers. A frame that started before the stop can delay the drain
by two cycles more, because frames start six or nine and more cycles apart.
With a frame granted at *T* - 5, *T* + 2 and *T* + 3 are seven and eight
cycles after it, so the drain is granted at *T* + 4 and its first pass
issues at *T* + 6.

An action that the manager grants at *T* on the stopped line is allowed to
run, and none is cancelled, because each of them ends in a state that the
stop then drains. A request of the last class that reaches its grant at
*T* + 1 is dropped, because it was worked out without the stop.

- An opening, whose request the trackers sent at *T* - 2, runs its open
  frame. Its passes issue at *T* + 2 and *T* + 3 and the last one reaches
  WB at *T* + 9. The line then settles with no live add, asks to be freed
  without a pass at *T* + 10 and is freed at *T* + 11. The release hold
  follows two cycles later, so the release can be picked from *T* + 13.
  An opening whose request came at *T* - 1 is asked for at *T* and dropped
  at *T* + 1. Its request is cleared at *T* + 2, so the release can be
  picked from *T* + 4.
- The stopped line can be chosen as the victim of another line's opening.
  That opening then waits for a drain that the recall makes anyway, at
  recall priority.
- A combine runs to its end. After a snapshot the line is still in
  accumulate mode and is drained again for the stop. After a carried drain
  the flags are kept, and the stop gets a commit frame. A combine for a
  change of key keeps the opening request, which the stop then clears.
- A frame of another line takes the frame slot, so the drain is granted up
  to six cycles later. The Recall bound counts such frames ahead of the
  drains.

The registered stop is still high in the first cycle of SLOT_SEND, after
the home interface has picked the release. The slot is clean then, and no
grant can fill it before its release has left on C three or more cycles
later, so the extra cycle does nothing. An eviction that a recall takes over changes class one
cycle later too, because the recall bit is registered with the stop.

Events
------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Event
     - What the manager does
   * - Accumulate add, same format and rounding mode
     - RD picks the partial and sets the bits, WB writes the row and hands
       the flags to the line buffer for STICKY.
   * - First add to a line
     - The tracker asks for an opening. The manager binds a free slot,
       latches format, rounding mode and FTZ, clears the bits and runs an
       open frame. If no slot is free it first drains the least recently
       used one. The line slot is held until the open frame reaches WB.
   * - Add of another format or rounding mode
     - The tracker asks for an opening. The manager drains the line with a
       ``cidx`` and flags to DRAIN_FLAGS, frees the slot and then opens as
       above.
   * - Opening for an add that touches a poisoned chunk
     - The manager takes the request as a drain, which does nothing on a
       line in normal mode, and marks the line slot refused. The add then
       issues as an ordinary FP add, which the line buffer answers
       ST_ERR_POISON. No slot is bound, FTZ is not read and no victim is
       drained.
   * - READ
     - The tracker asks for a snapshot. A combine frame writes the touched
       bytes of the line RAM and keeps the partials. At its last WB the
       flags are stored and the line slot is marked ready, and the READ
       issues and reads the line as usual. The manager hands it the stored
       flags at its WB, or sends them to DRAIN_FLAGS when the READ is
       poisoned.
   * - DRAIN
     - The tracker asks for a carried drain. The combine frame writes the
       line and at its last WB the line leaves accumulate mode and the slot
       keeps the flags. The DRAIN then issues as on a normal line, takes the
       ``cidx`` and gets the flags, which frees the slot.
   * - Any other operation
     - The tracker asks for a drain. The combine frame ends with the drain
       ``cidx`` and flags to DRAIN_FLAGS, then the operation issues.
   * - Recall or eviction
     - The home interface stops the slot, and the manager asks for the drain
       from the next cycle and grants it a cycle later. A combine frame
       drains the line
       with its ``cidx`` and flags to DRAIN_FLAGS. A slot still keeping
       flags for a DRAIN gets a commit frame instead, which takes the drain
       ``cidx`` and sends the flags to DRAIN_FLAGS. The release read waits
       until the manager lets the slot go.
   * - Ninth line opening
     - The victim's line slot is held and drained like a recall, but in the
       last class. It stays owned in normal mode.

Snapshot and drain writes both go to the line RAM, because once P0 holds the
widened line the touched bytes of the line RAM are not read again before the
next drain rewrites them. A snapshot therefore marks the line dirty early,
which changes nothing, because the final drain writes the same bytes.

An opening takes nine cycles from the tracker's request to the first add
when a slot is free and no other frame waits: the request and grant cycles,
two cycles of lead, two open passes, and a four-cycle gap so that the first
add picks up P0 by forwarding. Longer waits come from frame spacing, from recall and
eviction frames, which go first, or from a drain before the opening. A ninth
line first drains one victim at a time, about 27 cycles each, so with more
than eight lines accumulating the openings queue behind each other. We tried
giving each waiting opening its own victim, but lines then kept their slots
for fewer adds and a 12-line rotation ran 50% longer.

Interfaces
----------

The trackers decide, for the chain head of each line slot, whether it needs
the manager first. An accumulate add needs an opening when its line slot has
another key, or is not in accumulate mode and not marked refused. A READ needs a snapshot when the
line slot is in accumulate mode and no snapshot is ready. A DRAIN needs a
carried drain, and any other line operation a drain, when the line slot is
in accumulate mode. Such a head does not issue. The trackers send one
request per cycle for a head that is otherwise ready and whose line slot is
not held, and the manager holds the line slot from the next cycle until the
work is done. Here a head is ready when its ordered stream and its line slot
let it go. It does not wait for its WB cycle, for egress or for the
four-cycle gap behind an FP operation, because those matter only when it
issues. Only accumulate adds of the right key, a READ with a snapshot
ready and a DRAIN after its carried drain ever issue to a line slot in
accumulate mode.

An add is refused for poison exactly when its operand mask touches a
poisoned chunk of the line, and the poison of an owned line changes only at
its grant. The trackers therefore keep the chunks of each request's mask
from allocation and send them with the opening request, and the manager
keeps a copy of each line slot's poison from the home interface's fill. The
manager decides when the request comes in, before any slot is bound. An
accumulate add issued to a line slot marked refused and not in accumulate
mode goes out with ``acc`` cleared, so the line buffer and the manager treat
it as an ordinary FP add. The mark is cleared a cycle after the next issue
to the line slot, and when the line slot is stopped for release. The
manager registers the fill before it updates its copy, and a request in the
cycle after the grant takes the poison from that register.

.. list-table:: Manager and trackers
   :header-rows: 1
   :widths: 34 12 54

   * - Signal
     - Cycle
     - Meaning
   * - ``acc_trk_slot_mode_o[s]``, ``acc_trk_slot_key_o[s]``
     - flop
     - Line slot *s* is in accumulate mode, with its format and rounding
       mode
   * - ``acc_trk_slot_snap_o[s]``
     - flop
     - A snapshot of *s* is ready for the READ at the head. Masked in the
       cycle after a READ of *s* issued.
   * - ``acc_trk_slot_hold_o[s]``
     - flop
     - Nothing may issue to *s*
   * - ``acc_trk_slot_refused_o[s]``
     - flop
     - The opening asked for the head of *s* was refused for poison. The
       head issues as an ordinary FP add once *s* is not in accumulate mode.
   * - ``acc_trk_is_busy_o``
     - flop, IS
     - An injected pass, or the half 1 pass of a two-pass add, takes IS in
       this cycle. The trackers issue nothing.
   * - ``acc_trk_next_busy_o``
     - flop, IS
     - The next IS is taken. The trackers issue no two-pass add.
   * - ``trk_acc_prep_valid_i``, ``trk_acc_prep_i``
     - IS
     - Request for line slot, kind (opening, snapshot, carried drain,
       drain), the head's format and rounding mode, and the 8-byte chunks
       its operand mask touches. Always accepted.
   * - ``trk_acc_issue_valid_i``, ``trk_acc_issue_i``,
       ``trk_acc_issue_halves_i``
     - IS
     - The issue bus, and which halves the request targets (from the mask
       of a lane-wise request or ``offset[5]`` of a scalar one). The manager
       registers it and looks at it only from RD.
   * - ``trk_acc_operand_i``
     - RD
     - The operand RAM output

.. list-table:: Manager and line buffer
   :header-rows: 1
   :widths: 34 12 54

   * - Signal
     - Cycle
     - Meaning
   * - ``acc_lb_inject_valid_o``, ``acc_lb_inject_o``
     - flop, IS
     - An injected pass on a line slot. The line buffer counts it in the
       slot's busy count, reserves WB *t* + 6, reads the line when the pass
       is an opening one, and sends the held record of a two-pass add with
       a second-half pass.
   * - ``lb_acc_line_i``
     - RD
     - The line as read for the pass in RD
   * - ``lb_acc_poisoned_i``
     - RD
     - The request in RD is answered ST_ERR_POISON
   * - ``lb_acc_slot_busy_i[s]``
     - flop
     - An operation is in flight on *s*
   * - ``acc_lb_fp_valid_o`` and the lane inputs
     - F1
     - An accumulate pass is in F1. The line buffer takes ``a``, ``b``,
       their masks and the control from the manager in place of its own.
       The valid and the control come as one copy per FP lane, and each
       copy switches the inputs of its own lane only.
   * - ``fp_acc_valid_i``, ``fp_acc_result_i``, ``fp_acc_flags_i``
     - F4
     - The lane outputs, also seen by the line buffer
   * - ``acc_lb_wb_o``
     - WB
     - Line write of an outer pass (slot, data, byte mask of the touched
       bytes of one half), a drain commit (the slot takes a ``cidx`` with no
       response, a commit for the monitors), and the flags of the request
       committing in WB (accumulate add, or READ and DRAIN with a combine)

The line buffer writes the line RAM with the byte mask of ``acc_lb_wb_o``,
sets the slot dirty, and keeps the pass out of its line forwarding, because
every consumer of those bytes is held until the write has landed. The lane
result of an accumulate add is a partial, not a line, so it is neither
written nor forwarded either. The line buffer lowers ``lb_hif_rd_ready_o`` in
a cycle where an opening pass reads the release read's bank. Because that
ready depends on the injected pass, ``acc_lb_inject_o`` is driven from the
manager's flop alone and never from the tracker issue.

The line buffer finds a two-pass add itself in RD, from the accumulate bit
and a lane-wise mask with bytes in both halves, which is the same rule the
trackers apply at allocation. A drain commit has no request, so its monitor
lookup takes the line address from the home interface's slot tags.

.. list-table:: Manager and home interface
   :header-rows: 1
   :widths: 34 12 54

   * - Signal
     - Cycle
     - Meaning
   * - ``hif_acc_fill_valid_i``, ``hif_acc_fill_slot_i``,
       ``hif_acc_fill_poison_i``
     - grant
     - The fill of a line slot at its grant, with the line's poison bits,
       as the line buffer gets it
   * - ``hif_acc_stop_i[s]``, ``hif_acc_recall_i[s]``
     - flop
     - Line slot *s* is stopped for release (state SLOT_DRAIN), and whether
       by a recall. The manager registers both before use and acts on them
       one cycle later.
   * - ``acc_hif_slot_hold_o[s]``
     - flop
     - The release of *s* must wait: the line is in accumulate mode, a frame
       on it has not reached its last WB, a DRAIN's flags are still kept, or
       a request of the trackers for *s* is still pending. A request can
       come in while the slot waits for its first op after a grant. The home
       interface adds it to the busy bit for the release pick.

The manager also gives ``fl_csr`` the DRAIN_FLAGS updates
(``acc_csr_drain_flags_valid_o``, ``acc_csr_drain_flags_o``) and a pulse per
drain (``acc_csr_drain_o``), and takes the FTZ bits (``csr_acc_ftz_i``).

Barriers
========

Each barrier entry holds its participant count less one, arrival count,
generation, timeout, deadline, an initialized bit and how the previous
generation ended, 64 bits in all. The arrival mask is in a second RAM at the
same address. Both RAMs are single-port, so the port runs in frames of four
cycles. The sweeper reads one entry in phase 0 and writes it back in phase 2
when it closes a generation. A request issues only in phase 0, reads in
phase 1, is compared in phase 2 and writes in phase 3, so the unit takes at
most one request every four cycles. Barrier throughput is not a target, and
this keeps every read-modify-write apart from every other. The result waits
in a delay line and leaves five cycles after issue, in the WB slot that IS
reserved for it.

If a request names the entry that the sweeper read in the same frame, it
reads in phase 3 instead, after the sweeper's write, and the next frame takes
no request. No entry is ever read between another access's read and write,
so a last arrival and a timeout cannot both close one generation.

Deadlines count sweeper passes. The sweeper reads in every frame, so a pass
takes exactly 1,024 cycles while the wake queue has room. A first arrival
with timeout T sets its deadline to the current pass plus T, plus one more if
the sweeper has already visited the entry in this pass. The sweeper closes
the generation on the visit whose pass equals the deadline, which falls
between T x 1,024 and (T + 1) x 1,024 cycles after the arrival. For example,
with T = 2, an arrival applied at cycle 5,004, just after the sweeper's visit
at 5,000, times out at the visit at 8,072.

Wakes wait in a four-entry queue. A generation is closed only when the queue
has room for its wake, and the wake in the write stage counts against that
room because it reaches the queue a cycle later. The sweeper that finds an
expired generation without room stays on the entry and the pass count stops
with it, so timeouts run late while egress holds the queue full.

Requests issue whatever the queue holds, because whether a request closes a
generation is known only at its compare. A request that would close one
while the queue is full is not applied. It writes nothing, and its result
goes down the delay line with ``rearm`` set. WB then sends no response, gives
back the egress entry reserved at issue and re-arms the tracker as not issued
(``lb_trk_rearm_valid_o``) instead of freeing it. The tracker keeps a
re-armed barrier tracker out of its pick until ``bar_trk_room_o``, which is
the room condition registered, is high again. Requests that close nothing
go ahead meanwhile, and the re-armed one takes its turn in age order once
there is room. If the sweeper or another request takes the room first, it is
sent back again. Its ordered successors wait for its commit in any
case, so a send-back keeps the stream in order. For example, with SNP
credits withheld and four wakes queued, the last ARRIVE of barrier 5 is sent
back, the first ARRIVE of barrier 120 in the next frame is answered ST_OK
five cycles after its issue, and barrier 5 issues again within two frames of
the first wake leaving.

After reset we write zeros to all 256 rows of both RAMs, one per cycle, and
barrier requests wait in their trackers until that is done.

Monitors
========

The monitor RAM holds one row per set with four ways of line tag and
requester. Valid bits, the overflow flag and a count of queued ARMs per set
are in flops, as is a watched bit for each of the 32 line slots. ARMs and
DISARMs from IS, lookups from commits on watched slots and lookups from
notices to occupied sets enter one 16-entry queue, up to three in a cycle. A
set is occupied while it has a valid way, its overflow flag or a queued ARM.
The count rises when an ARM enters the queue and falls when the ARM is
applied, so a grant that lands while the ARM waits still sets the watched
bit.

The tracker's request comes at the end of a long path through its pick, so
the monitor registers it and enqueues it in the next cycle, ahead of that
cycle's lookups. Ready comes from a flop. While it is high the enqueue
keeps one entry free for a request the tracker may send in that cycle, and
lookups cannot take it. When no request comes, the entry is given back a
cycle later. An ARM's response leaves RSP from WB, several cycles after IS,
so every atomic or notice that the wake guarantee covers still finds the
ARM counted.

A fill sets the slot's watched bit from its set's occupancy, an ARM for an
owned line sets it, and a commit that queues a lookup clears it. An ARM
entering the queue in the same cycle counts for the fill and wins over the
clear (DR-19). A commit in that cycle on the ARM's line also queues a lookup,
behind the ARM, even if the watched bit is still clear. Commits on unwatched
slots cost no RAM access.

The table is a three-stage pipeline. The head reads its set, the next cycle
compares the four ways under the valid bits, and the third cycle writes the
set state, the row of an ARM that took a way, and the wake into a four-entry
wake queue towards egress. The third stage is forwarded into the compare when
both hold one set. A read cannot issue while an ARM writes its row, so an ARM
that writes costs one bubble. Lookups issue only while the wake queue has room
for them and for the lookups in flight, so nothing stalls after issue. With
SNP credits withheld, for example, the wake queue fills, lookups wait at the
head, the queue fills behind them and ready drops for ARM and DISARM.

A lookup that finds the queue full sets the pending broadcast, and further
lookups are dropped while it is pending, because the broadcast covers them.
The broadcast, with line 0, enters as soon as there is room. A lookup in an
overflowed set sends a broadcast with its line and clears the set's valid
bits and overflow flag but not the ARM count. ARMs still queued therefore
keep the set occupied and are written afterwards (R2-4 in the design
review).
Notices and commits never wait, so neither B nor WB is ever held.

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
     - 256 x 64
     - 1P
     - 2 fakeram7 256x32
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
standalone CREDIT flit. With a fraction *f* of requests retried at *r*
accepted requests per cycle, the load is about *r* x (1 + 2 *f*) flits per
cycle. At 0.55 on distinct lines the hold window has to keep *f* below about
0.4. A hot line at 0.9 leaves room for an *f* of about 0.05, which is why
retries have to stop once the owed credits are granted. If every newcomer
were retried while a credit is owed, each add would cost three RSP flits and
the rate would fall to a third. Grants would then wait for RSP, the owed
queue would never empty and the unit would stay in retry. Holding the
newcomer stops new RETRY flits while trackers free, and the owed queue
drains. Lane-wise fetches need two DAT out beats each, so a hot line
of them runs at 0.5 per cycle at most.

The EX path was estimated at 2.1 to 2.4 ns against 2.5 ns, so the integer
ALU with its forwarding mux was synthesized on its own early and met the
clock with more than 1 ns to spare.

Area and timing
===============

``make synth SYN_VARIANT=F`` and ``SYN_VARIANT=I`` synthesize the whole block
at the ASAP7 slow corner with ideal clocks and no wires, and map with ABC's
area script, because the speed script had not finished after 64 minutes. The
units keep their boundaries in synthesis, and so do the
tracker's parts and the 32 FP slices, because ABC takes far longer on one
large module than on its pieces, and the tops of the layout runs inside
units, for the port budgets. Both variants below were synthesized from the
current RTL on two cores of a machine shared with other runs, variant F at
commit 7f02204 and variant I from the RTL of 3f5bc95, which differs only in
``fl_acc_slots.sv``, which variant I does not contain. Variant F took 25
minutes with its port budgets, and variant I 15 minutes.

.. list-table::
   :header-rows: 1
   :widths: 26 10 8 7 10 10 8 7

   * - Unit
     - F cells
     - F flops
     - F macros
     - F area (µm²)
     - I cells
     - I flops
     - I macros
   * - Ingress
     - 84,158
     - 12,967
     - 0
     - 11,419.1
     - 83,306
     - 12,967
     - 0
   * - Tracker
     - 199,848
     - 14,214
     - 9
     - 25,277.7
     - 142,769
     - 13,574
     - 9
   * - of which the pick
     - 105,030
     - 4,144
     - 0
     - 11,396.1
     - 51,224
     - 4,144
     - 0
   * - of which the search
     - 26,122
     - 0
     - 0
     - 2,700.5
     - 26,175
     - 0
     - 0
   * - Home interface
     - 54,418
     - 8,603
     - 0
     - 7,428.5
     - 54,297
     - 8,571
     - 0
   * - Line buffer
     - 221,343
     - 15,321
     - 16
     - 28,835.9
     - 68,631
     - 6,997
     - 16
   * - of which the integer ALU
     - 21,049
     - 0
     - 0
     - 2,096.9
     - 20,980
     - 0
     - 0
   * - of which the FP datapath
     - 142,791
     - 7,641
     - 0
     - 15,617.8
     - --
     - --
     - --
   * - Accumulate manager
     - 48,672
     - 5,434
     - 32
     - 13,547.5
     - --
     - --
     - --
   * - Barriers
     - 8,485
     - 1,727
     - 3
     - 4,765.7
     - 8,484
     - 1,727
     - 3
   * - Monitors
     - 33,111
     - 4,172
     - 1
     - 7,192.4
     - 33,080
     - 4,172
     - 1
   * - Egress
     - 13,004
     - 2,647
     - 9
     - 4,063.6
     - 13,131
     - 2,647
     - 9
   * - Registers
     - 11,097
     - 1,746
     - 0
     - 1,502.3
     - 3,063
     - 425
     - 0
   * - Top level (reset synchronizer)
     - 9
     - 2
     - 0
     - 1.2
     - 6
     - 2
     - 0
   * - Total
     - 674,145
     - 66,833
     - 70
     - 104,033.8
     - 406,767
     - 51,082
     - 38

The line buffer counts its eight per-lane copies of the FP lane control (368
cells and 88 flops), and the accumulate manager its own eight (320 cells and
72 flops).

The worst setup slack is +161.2 ps in variant F and +483.5 ps in variant I,
so both variants meet 2.5 ns before placement. In variant F the ten worst
paths all start at bit 1 of the slot block's ``slot_rd_q`` in the
accumulate manager. Eight of them end in the datapath block's lane control
copies, F1 holding registers, operand valids and F1 registers (+161.2 ps
to +274.3 ps), and two in the slot block's own slot outputs (+363.2 ps and
+411.4 ps). On the worst path one INVx1 in the slot block drives bit 13 of
``rd_pass_o`` into 37 loads of the datapath block and takes 1,048 ps, because
synthesis does not buffer a net across a kept boundary. The port budget
step puts a buffer at every such boundary (see Port budgets), and in layout
the two blocks are separate runs.

The pick still selects the accumulate state of a line slot for each of the 64
trackers every cycle, which is why it is 105,030 cells in variant F against
51,224 in variant I, where that state is constant.

The manager alone was synthesized before and after the change of its
decision with ``make synth SYN_DESIGN=fl_acc_manager SYN_VARIANT=F``.

.. list-table::
   :header-rows: 1

   * - Manager
     - Cells
     - Flops
     - Worst slack between flops
     - Worst slack from an input
   * - Before the change
     - 42,522
     - 4,206
     - -485.5 ps, ``slot_rd_q`` to the tracker holds
     - -498.0 ps, ``hif_acc_stop_i`` to the tracker holds
   * - After the change
     - 43,759
     - 4,229
     - +353.7 ps, ``line_q`` through the victim choice to the tracker holds
     - -23.0 ps, ``hif_acc_stop_i`` to the tracker holds

That run gave every input 500 ps of the partner's cycle, which is
pessimistic for ``hif_acc_stop_i``. The manager now registers that signal,
so it reaches only flops, its own and, through one gate, the age matrix of
the recall and eviction drains. No path from it is among the ten worst of
the whole-block run of variant F.

The worst paths of variant I start at the tracker's valids and ordered
predecessor pointers (``valid_q``, ``stream_pred_q``). They run into the
acquire table of the home interface (+483.5 ps and +578.9 ps), the line
buffer's slot busy bits and in-flight counts (+531.0 ps and +544.2 ps) and
its EX register (+641.1 ps).

Hold at the fast corner is -1.9 ps in both variants, on
flops that drive a RAM macro pin with no gate between. In variant F these
are the ingress allocation flops (``ing_trk_alloc_o``) into the write data
of the tracker's operand RAM, which arrive at 48.1 ps against the macro's
50 ps hold time. We leave it to hold repair in layout, because the clocks
are still ideal here. Every layout run with RAM macros that has finished,
the tracker with its operand RAM among them, ends with positive hold slack
at the BC corner after hold repair.

The register block used to gate its write decode and read data with the
synchronized reset. Before placement that reset is one unbuffered net to
every flop, and its slew made the APB paths fail by up to 7.4 ns. The reset
now reaches only the last gate of PRDATA and PSLVERR. The two reset
synchronizer flops still drive every flop of the block through that net, so
the synthesis timing script leaves their own paths out and prints the worst
of them on a line of its own. The SDC keeps them, so placement times them
with the buffered reset tree.

Most of the area sits in flops that a search or a same-cycle read of many
entries needs: the tracker descriptors, the pick's age matrix, the acquire
table and the monitor's valid bits. Arrays read at one index per cycle can
move into RAMs. These are the two banks of the ingress beat buffer (2,080
bits each), the tracker's issue-only descriptor fields and arguments, the sticky flags, the
owed counts, the C queue of the home interface and the barrier wake queue.

Layout
------

The block is laid out in runs of up to about 25,000 cells, because the whole
of variant F (about 670,000 cells) does not fit this machine. Every run
takes the same ``syn/config.mk`` and ``syn/constraint.sdc`` as ``make
synth``. Small units run whole at full size. The tracker, home interface
and monitor run at the reduced sizes of ``fl_pkg`` (``FL_REDUCED_SIZES``: 8
trackers, 4 slots, 2 accumulate lines, 16 barriers, 64 monitors and 16
requesters). One FP lane (``fl_fp_lane``, its four slices and its share of
the merge) runs on its own, and the FP datapath places eight copies of its
layout. One FP slice with the FP64 geometry also runs on its own. Ingress
runs in its parts, because it is still 46,000 cells at reduced sizes, and
its own run places the beat buffer as a block. The line buffer (without its
FP lanes) and the accumulate manager keep their full sizes and are split
into blocks, as described below.

.. list-table::
   :header-rows: 1

   * - Run
     - Top
     - Sizes
   * - ``barrier``, ``csr``, ``egress``, ``int_alu``, ``fp_unit``, ``fp_lane``
     - ``fl_barrier``, ``fl_csr``, ``fl_egress``, ``fl_int_alu``, ``fl_fp_unit``,
       ``fl_fp_lane``
     - full
   * - ``ingress_retry``, ``ingress_decode``
     - ``fl_ingress_retry``, ``fl_ingress_decode``
     - reduced
   * - ``ingress_beats``, ``ingress_credit``
     - ``fl_ingress_beat_buffer``, ``fl_ingress_credit_return``
     - full
   * - ``tracker``, ``home_if``, ``monitor``
     - ``fl_tracker``, ``fl_home_if``, ``fl_monitor``
     - reduced
   * - ``lb_wb``, ``lb_slot_state``, ``lb_response``, ``acc_slots``,
       ``acc_datapath``
     - ``fl_lb_wb``, ``fl_lb_slot_state``, ``fl_lb_response``, ``fl_acc_slots``,
       ``fl_acc_datapath``
     - full, laid out as blocks
   * - ``line_buffer``
     - ``fl_line_buffer`` with ``HAS_FP`` 0, with the blocks ``int_alu``,
       ``lb_wb``, ``lb_slot_state`` and ``lb_response``
     - full
   * - ``acc_manager``
     - ``fl_acc_manager`` with the blocks ``acc_slots`` and ``acc_datapath``
     - full
   * - ``fp_datapath``
     - ``fl_fp_datapath`` with the block ``fp_lane`` as its eight lanes
     - full
   * - ``ingress``
     - ``fl_fabric_ingress`` with the block ``ingress_beats``
     - reduced

Each run is clocked at 2.5 ns and timed at both corners, WC for setup and BC
for hold. Every port but the clock has separate minimum and maximum delays.
The minimum delays are 30 ps on inputs and -20 ps on outputs. The maximum
delays come from the port budgets below. RAM arrays
over 4,096 bits are fakeram7 and fakeregfile macros, which
``syn/pnr_macros.tcl`` places in rows along the bottom of the core, because
the flow's macro placer took over 10 minutes on three macros.

The accumulate stop (``hif_acc_stop_i``) used to be the one port with a
split of its own, because the manager's slot pick and holds took over 2 ns
after it. No split made ``acc_slots`` meet timing after routing (see Earlier
runs). The manager now registers the stop and the recall bit (see Stops in
the manager), so the stop port takes its budget from the table like every
other port and has only a flop behind it. The registered stop then still drove the pick
and the holds in one cycle, which the fifth ``acc_slots`` run failed on. The
holds now leave out the action of the pick (see Holds), and the pick
registers its requests (see Frames).

The port delays count from the clock as it reaches the unit's first flop by
name (``-reference_pin``), because the neighbours of a unit sit on the same
clock tree and launch and capture late by about the same amount. Counted from
the ideal edge, an input that reaches a RAM macro behind the clock tree fails
hold by more than repair can fix, as the first ``egress`` run showed. With
the reference pin the current ``egress`` run found 303 endpoints below the
20 ps hold margin after clock tree synthesis and fixed them with 364
buffers. A unit without flops (``int_alu``) is timed from the virtual clock.
The ``acc_manager`` parent has no flops of its own either, so its port delays
count from the clock pins of its blocks, which may cost hold slack at its
inputs.
Every unit gets its reset from the synchronizer at the top, so a unit run
times ``rst_ni`` as an input (500 ps maximum, 30 ps minimum), and the
recovery and removal checks of every flop count towards its slacks.

Port budgets
~~~~~~~~~~~~

Many paths between units do not start or end at a flop next to the port.
The tracker drives its issue and acquire ports straight from its picks, and
the line buffer takes the issue through its mux into the flops of its slot
state. A unit run therefore has to know how much of the cycle its neighbour
uses. ``make synth`` of variant F writes these shares for every bit of every
port into ``syn/port_budgets_full.txt``, and we can also run this step alone
with ``make synth-budgets``. The synthesis keeps the boundary of every layout run
top (the units, and ingress retry, decode and beat buffer, the line buffer's
WB, slot state and response, the FP lanes and slices, and the accumulate
slots and datapath), so the step can find their ports in the whole-block
netlist.

The step has two scripts. ``syn/port_budget_bits.tcl`` links the netlist
with its hierarchy and maps every port bit of every run instance to leaf
pins, its driver for an output and its loads inside the instance for an
input. It also lists every net that crosses from one run to another (the
top level counts as a run of its own). ``syn/port_budgets.tcl`` then times
the flat netlist, where leaf pins have the same names. It makes its buffers
with the network edit commands, because ``insert_buffer`` crashes on both
links of this netlist. Three changes are made before timing:

* each receiving run of a crossing net gets a ``BUFx2_ASAP7_75t_R`` in front
  of its loads, and the driving net gets 4 fF, which is what a run sees at
  its ports,
* the net arc into that buffer gets an annotated delay of 100 ps, the
  allowance for the wires and buffers of the level above,
* late data cell delays are derated by 1.10, so that each run keeps a margin
  for placement and wires in proportion to its own delay.

Every bit then gets the time point P = A + S/2 from its arrival A (the later
of rise and fall) and its slack S at the WC corner. An output bit is read at
its driver, whose slack is the worst over every load of its net. An input
bit is read at the inputs of the boundary buffers in front of its loads,
where the run's own input port sits. A run gets P as the maximum delay of an
input and the period less P as the maximum delay of an output, rounded up
to 1 ps.

P is the middle of the window between a pin's arrival and its required time.
From one pin to the next on a path both ends of that window move on by at
least the derated delay between them, and so does P. Because every bit has
its own P, the budgets of the runs along any path never add up to more than
the cycle. For example, a tracker output bit that arrives at 900 ps with
400 ps of slack has P = 1,100 ps, and the tracker sees an output delay of
1,400 ps. At the home interface the same bit reaches the boundary buffer at
1,000 ps with at least 400 ps of slack, so its input delay is at least
1,200 ps. Each run keeps 200 ps over its derated delay, and the wire keeps
its 100 ps. A top with several instances (eight FP lanes, 32 FP slices)
takes the latest P of each bit over its instances.

A table has one row for each run of consecutive bits of one port that share
a delay, for example ``hif_lb_fill_i[543:32]`` of the line buffer. Most bits
have a delay of their own, so most rows hold one bit. The runs at reduced sizes
(``tracker``, ``home_if``, ``monitor``, ``ingress``, ``ingress_retry`` and
``ingress_decode``) have other field widths, so their rows cannot come from
the full netlist. ``make synth SYN_SIZES=reduced`` makes a whole-block
synthesis at ``FL_REDUCED_SIZES`` with the same kept boundaries in
``build/syn_F_reduced`` and writes ``syn/port_budgets_reduced.txt`` from it.
Each table has a sizes column and holds the rows of the runs of its own
sizes. A port with no timed path across it (a constant, an unused output or
``rst_ni``) gets 500 ps.

``syn/constraint.sdc`` reads the rows of the run top from the table of the
run's own sizes (the third field of ``FL_RUN``, exported as ``FL_SIZES``)
and falls back to 500 ps for a port the table lacks, printing its name. The
top keeps 500 ps on its fabric and home ports.

``make synth-budget-check`` times the synthesized module of every run top of
one sizes alone (the first instance by name, children included) with
``syn/constraint.sdc`` and the derate of the table. It prints each run's
worst setup slack and the port pairs of its failing paths into
``budget_check.txt`` of the synthesis folder, and it fails if a run has
negative slack. Paths with negative slack in the budget timing itself cannot
meet any budgets, and the budget step lists them with the runs they pass.

The current full-size table was made from the variant F synthesis of the
current RTL (see Area and timing). It has 22,632 rows for 35,627 port bits on 59
run instances, and 22,222 rows have a timed path. Both
``fl_ingress_credit_return`` instances are flattened into ingress by that
synthesis, so the ``ingress_credit`` run takes 500 ps on every port and has
no module to check. The budget step took 3.4 minutes, of which its two
scripts print 26 s for the bits and 82 s for the timing with 30,470
boundary buffers. Under the allowance, the buffers, the 4 fF and the derate
the whole block has -164.2 ps of worst setup slack, on 1,902 endpoints in
eight run sequences. All of them start at one of three flops:

* ``acc_trk_slot_mode_o`` of ``acc_slots``, through the tracker and the line
  buffer into the slot state's ``slot_busy_o`` flops (-164.2 ps), and
  through the tracker into the manager's ``drain_slot_rd_o`` flops
  (-145.4 ps),
* ``bar_trk_ready_o`` of ``barrier``, through the same issue pick into the
  slot state's ``slot_busy_o`` flops (-159.9 ps) and the home interface
  (-9.1 ps),
* ``wb_valid_o`` of ``acc_datapath``, through the manager, the line buffer's
  WB and the home interface into the slot state's ``slot_cidx_o`` flops
  (-145.9 ps), the monitor (-123.5 ps), a line RAM write enable (-120.0 ps)
  and the tracker (-17.2 ps).

``make synth-budget-check`` was run on the same netlist and table for the 15
full-size run tops with a module of their own. Nine pass. Of the FP lanes
and slices only the first instance was timed.

.. list-table:: Full-size run tops timed alone against the table
   :header-rows: 1
   :widths: 20 15 65

   * - Run
     - Worst setup slack
     - Worst path
   * - ``acc_datapath``
     - -69.8 ps
     - ``wb_valid_o`` flop to ``wb_line_write_o``
   * - ``acc_manager``
     - -79.1 ps
     - ``acc_trk_slot_mode_o`` flop of ``acc_slots`` to its port
   * - ``acc_slots``
     - -79.1 ps
     - ``acc_trk_slot_mode_o`` flop to its port
   * - ``barrier``
     - -81.2 ps
     - ``bar_trk_ready_o`` flop to its port
   * - ``csr``
     - +19.5 ps
     - ``apb_psel_i`` to ``apb_prdata_o[13]``
   * - ``egress``
     - +25.6 ps
     - ``lb_egr_rsp_i[618]`` to ``egr_ing_grant_ready_o``
   * - ``fp_datapath``
     - +413.7 ps
     - ``lb_fp_a_i[461]`` to ``head_f2_q`` of lane 7, slice 0
   * - ``fp_lane``
     - +167.7 ps
     - ``lane_fmt_f4_i[0]`` to ``lane_result_o[63]``
   * - ``fp_unit``
     - +206.5 ps
     - ``unit_a_i[13]`` to ``head_f2_q``
   * - ``ingress_beats``
     - +239.2 ps
     - ``pop_count_i[0]`` to ``odd_q``
   * - ``int_alu``
     - +35.1 ps
     - ``alu_line_i[201]`` to ``alu_result_o[172]``
   * - ``lb_response``
     - +31.4 ps
     - ``ex_desc_i[52]`` to ``ex_wb_o[100]``
   * - ``lb_slot_state``
     - -37.7 ps
     - ``issue_valid_i`` to ``slot_busy_o`` (flop)
   * - ``lb_wb``
     - +21.4 ps
     - ``acc_lb_wb_i[18]`` to ``write_mask_o[11]``
   * - ``line_buffer``
     - -30.1 ps
     - ``hif_lb_fill_i[544]`` to ``slot_cidx_o`` of the slot state (flop)

The worst path of every failing run lies on the infeasible paths above.
Their bits have
negative slack in the table, so each run on them is short by about half of
that slack. These paths need a registered boundary in the RTL.
``acc_manager`` also fails inside the run, by -68.8 ps from ``slot_rd_q`` of
``acc_slots`` into 383 flops of ``acc_datapath``, through the net that the
Area and timing section describes. The budget timing, which puts a BUFx2 in front
of the datapath's loads, meets this path, and in layout the two are
separate blocks with buffers of their own. It has not been looked into
further.

The reduced table was made from ``make synth SYN_SIZES=reduced`` of the same
RTL. It has 3,143 rows for 7,817 port bits, and 3,113 rows have a timed
path. Under the allowance, the buffers, the 4 fF and the derate that netlist
has no negative slack. The budget step took 1.6 minutes, of which its two
scripts print 11 s for the bits and 46 s for the timing. All six
reduced run tops pass ``make synth-budget-check SYN_SIZES=reduced``.

.. list-table:: Reduced run tops timed alone against the table
   :header-rows: 1
   :widths: 20 15 65

   * - Run
     - Worst setup slack
     - Worst path
   * - ``home_if``
     - +18.9 ps
     - ``home_hif_b_i[42]`` to ``hif_home_b_ready_o``
   * - ``ingress``
     - +375.8 ps
     - ``trk_ing_free_count_i[0]`` to ``ing_trk_alloc_valid_o``
   * - ``ingress_decode``
     - +31.4 ps
     - ``req_i[167]`` to ``alloc_o[189]``
   * - ``ingress_retry``
     - +34.7 ps
     - ``lookup_rid_i[0]`` to ``lookup_granted_o``
   * - ``monitor``
     - +27.0 ps
     - ``egr_mon_wake_ready_i`` to ``mon_csr_wake_o``
   * - ``tracker``
     - +46.8 ps
     - ``hif_trk_slot_owned_i[1]`` to ``trk_lb_pick_valid_o``

The README's Layout table gives the layout runs and the commit of the RTL
and tables that each was made from.

Blocks
~~~~~~

At reduced sizes the line RAM of the line buffer and the partial RAM of the
accumulate manager shrink below 4,096 bits and become flops, so the reduced
runs grew to 71,489 and 72,913 cells. At full size they are fakeregfile
macros, but the units are still too large for one run (65,445 and 43,411
cells in the whole-block synthesis above). We therefore lay out their largest
parts in runs of their own and place the results in the unit as macros.
The parts were sized by the flow's synthesis with ``SYNTH_HIERARCHICAL=1``
(``make -C $FLOW_HOME DESIGN_CONFIG=syn/config.mk
FL_RUN=NAME:TOP:full:40[:I] SYNTH_HIERARCHICAL=1 synth``), which keeps every
module boundary. The figures are the cells of each module alone, and they
add up to more than a flat synthesis because no logic is shared across the
boundaries.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells (full)
     - Cells (reduced)
     - Run
   * - ``fl_line_buffer`` itself (variant I)
     - 14,549
     - 14,067
     - ``line_buffer``
   * - ``fl_int_alu``
     - 19,550
     - 19,550
     - ``int_alu``
   * - ``fl_lb_wb``
     - 16,158
     - 10,004
     - ``lb_wb``
   * - ``fl_lb_slot_state``
     - 8,577
     - 1,013
     - ``lb_slot_state``
   * - ``fl_lb_long_pipe`` (``HAS_FP`` 0)
     - 7,409
     - 7,302
     - ``line_buffer``
   * - ``fl_lb_data_ram`` with its RAMs
     - 5,888 and 16 macros
     - 21,930
     - ``line_buffer``
   * - ``fl_lb_response``
     - 5,374
     - 5,158
     - ``lb_response``
   * - ``fl_acc_slots`` with its pick, issue, holds and frames
     - 21,944
     - 3,367
     - ``acc_slots``
   * - ``fl_acc_datapath`` with the widening
     - 26,658
     - 25,220
     - ``acc_datapath``
   * - its partial RAMs
     - 32 macros
     - 55,437
     - ``acc_datapath``

Synthesized flat, the line buffer without its four blocks is 24,960 cells
with its 16 RAM macros, ``fl_acc_slots`` is 22,544 cells, and the manager
without its slot logic is 26,608 cells with its 32 RAM macros. The manager
used to lay out its datapath and RAMs itself, around the slot block. Its one
run to global routing missed setup into the datapath's F1 flops by 81.2 ps
and hold at the RAM write data pins by 251 ps, which points to RAM clocks
coming late against the flops around them. The datapath is now a block of
its own (``acc_datapath``), so CTS balances the RAM clocks against its flops
in a small run, and the manager's run only places and wires its two blocks.
Synthesized alone, the datapath is 27,757 cells (1,940 flops) with its 32
RAM macros. The macros take 7,340 of its 10,361 µm².

Each fakeregfile macro (8.36 by 28 µm) has its 208 signal pins on the M4 of
its left edge and blocks M1 to M4 over its whole area, so a block run, which
routes no higher than M5, can only cross a macro on M5. The first datapath
run placed the macros at 25% in four rows 10 µm apart, and the placer put
cells in the channels between the macros. Global routing was still removing
overflow after two hours (10,904 congested cells after 5 iterations, 10,619
after 25), most of it horizontal and in the lower rows, where the nets of
those cells had to cross macros that leave no horizontal layer. The run
now uses 20% (a core about 228 µm wide), three rows of eleven macros 45 µm
apart (``FL_MACRO_ROW_GAP``), and rows of cells that stop 5.5 µm short of
each macro's sides (``MACRO_ROWS_HALO_X``), so that the 10 µm channels keep
no cells and carry only the pins' nets up and down to the gaps where the
logic sits. With this floorplan global routing had 126 congested cells after
5 iterations and ended with 4 overflows (2 on M2 and 2 on M4) at 30.8% usage.
With 20% of each layer held back instead of the platform's 25%
(``syn/pnr_fastroute.tcl``, loaded just before global routing), it ended
with none at 28.9%.

A run names its blocks in a sixth field of its entry in ``PNR_RUNS``, for
example ``acc_manager:fl_acc_manager:full:40:F:acc_slots+acc_datapath``. The
block runs must come earlier in the list. ``make pnr`` makes each block run
like any other, with two differences: it routes only up to M5 and brings its
power grid out as M5 pins (the platform's ``BLOCK_grid_strategy.tcl``, to
which ``syn/pnr_block_pdn.tcl`` adds vias onto the M4 rails of any RAM
macros), and it then writes its abstract, a LEF view and a timing model for
each of the WC and BC corners. The parent run reads the LEF views, puts each
corner's models into that corner, merges the block GDS, and leaves the
blocks as black boxes in synthesis. Its power grid (``syn/pnr_pdn.tcl``) is the platform's, plus a
grid that ties the M6 straps crossing a block to the block's M5 pins.

The frontend gives a black box every parameter of its module, local ones
included, and the netlist reader of OpenROAD rejects a parameter on a cell.
``syn/synth_blocks.tcl`` therefore drops them before synthesis. They are the
module's own constants, so the block was built with the same values. We
did not make the long pipe a block, because the line buffer sets its
``HAS_FP`` and the block run would have to be built for variant I as well.

A block run is checked like any other, with its ports timed against the
port budgets. The parent times the real paths through the blocks with their
models. The ALU and the response logic have no flops, so their paths run
from the EX flops of the line buffer through both blocks into the WB block.

The FP datapath and ingress use the same scheme. ``fp_datapath`` places the
``fp_lane`` layout as its eight lanes and lays out only the stage flops,
the bypass bytes and the result packing (6,886 cells). ``ingress`` places
the beat buffer (27,589 cells of the 46,196 of ingress at reduced sizes) and
lays out the header FIFO (7,689), decode (5,227), retry bookkeeping (2,717)
and ingress's own logic (2,974). An earlier ``fp_datapath`` run with the
flow's own ``BLOCKS`` stopped in power grid generation (PDN-0006), because
the lane had been routed up to M7 and its abstract blocked M7 over its M6
power pins. A block routed only up to M5 avoids this. With the scheme above,
``fp_datapath``, ``line_buffer`` and ``ingress`` passed floorplanning and
the power grid with their blocks in place. ``fp_datapath`` went on to a
routed design with positive setup and hold slack at both corners and no
DRC violation, but ``lb_fp_ctrl_i[11]`` reached all eight lane blocks from
one BUFx5 input buffer, and that net's slew was 331.6 ps against the 320 ps
limit, so the run failed its check. A second run with a slew margin of 20%
in ``syn/config.mk`` failed on four max-slew violations. The RTL now gives
each lane its own copy of the valid and control (DR-36), so no port net of
``fl_fp_datapath`` reaches more than one lane block, and no run has been
made with it yet.
``line_buffer`` and ``ingress`` had not finished when these figures were
written.

In the accumulate manager and the line buffer, blocks and RAM macros share
the core. Clock tree synthesis would put both kinds in one macro tree and
match only its mean latency to the flop tree, so the blocks' own clock
latency would stay nearly unoffset and the RAM clocks, on the long wires of
that tree, would come late at the fast corner. ``syn/pnr_cts.tcl`` therefore
shows the RAM macros to clock tree synthesis as flops. The figures of both
runs predate this. The partial RAMs now sit inside the ``acc_datapath``
block, whose own run balances their clocks, so ``line_buffer`` is the one run
left that puts RAM macros in the flop clock tree.

Earlier runs
~~~~~~~~~~~~

``make pnr`` makes the runs and ``make pnr-check`` checks each against the
report that ``syn/pnr_report.tcl`` writes from the routed design with
extracted parasitics. The README's Layout table gives the current figures
of every run. The table below keeps the earlier attempts whose outcome led
to a setting or an RTL change, and the estimates of runs that have not
finished. Most of these runs were made in clones of main whose commit was
not recorded.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Run
     - Commit
     - Result
   * - ``egress``, first
     - not recorded
     - Port delays from the ideal clock edge. After clock tree synthesis
       the worst hold slack was -306 ps, from a 30 ps input to a RAM macro
       behind the tree, 3,258 endpoints failed hold, and hold repair stopped
       at its buffer limit (RSZ-0060).
   * - ``tracker``, first
     - not recorded
     - At 40% utilization, stopped in macro placement, because the rows of
       the operand RAM macros reached past the top of the core. At 25% the
       run passes, and the flop-to-macro paths that fail hold before
       placement meet it. One run at 25% was stopped in routing and another
       killed when the machine ran out of memory.
   * - ``lb_wb``, first
     - not recorded
     - Stopped in pin placement. Its 7,901 ports, for the line images it
       takes in and writes out, need a die perimeter of 759 µm with pins two
       tracks apart, and a core at 40% utilization gave 286 µm. The run now
       places its pins one track apart (``PLACE_PINS_ARGS``) at 15%.
   * - ``ingress_beats``, flat
     - not recorded
     - Made before the beat buffer became a block. Stopped in detailed
       routing with 578 violations left in its second pass. Two later runs
       were killed for memory or stopped, and the run with the beats in two
       banks passes.
   * - ``fp_datapath`` with the flow's ``BLOCKS``
     - not recorded
     - Stopped in power grid generation (PDN-0006), because the lane had
       been routed up to M7.
   * - ``fp_datapath`` with a 20% slew margin
     - 1274704 or later
     - Stopped in clock tree synthesis with hold still failing, when hold
       repair reached its default cap of 20% of the instance count. The
       datapath passes 512-bit line images from its inputs through three
       flop stages with no logic between them, so hundreds of short paths
       need buffers. ``syn/pnr_hold_buffers.tcl`` now raises the cap to 60%.
   * - ``fp_datapath``, first finished
     - 60a1271
     - 9,399 cells of its own, +59.7 ps setup at WC, +8.7 ps hold at BC, no
       DRC violation. Failed its check on one max-slew violation, the input
       buffer of ``lb_fp_ctrl_i[11]`` (a BUFx5) whose net reached all eight
       lane blocks (331.6 ps against 320 ps).
   * - ``fp_datapath``, second finished
     - 8964b5b
     - With the 20% slew margin and the raised hold buffer cap. +217.8 ps
       setup, +27.6 ps hold, and four max-slew violations on control nets
       that reached every lane. This led to the per-lane copies of DR-36.
   * - ``home_if``, first
     - not recorded
     - The stop came through a compare of the slot state flops. Timed again
       against a 200 ps budget, ``hif_acc_stop_o`` arrived 311 ps after the
       clock (121 ps on a heavily loaded flop, an OR3, two inverters and
       the output buffer) and missed by 115.8 ps.
   * - ``home_if``, second
     - not recorded
     - With the stop flop the output path is 138 ps (91 ps clock to output,
       an inverter and the output buffer), which met the 160 ps budget with
       21.8 ps to spare.
   * - ``acc_slots``, first
     - not recorded
     - 500 ps on ``hif_acc_stop_i``. The worst setup slack was -196 ps after
       placement, and all 1,318 failing endpoints started at that port. The
       run was stopped.
   * - ``acc_slots``, second
     - not recorded
     - 200 ps on the home interface side. The estimates were +11.6 ps after
       clock tree synthesis and +10.9 ps after global routing, and the
       detailed route took 67 minutes with no violations. With extracted
       parasitics the worst setup slack was -30.9 ps at WC on 60 endpoints,
       every one from ``hif_acc_stop_i`` through the slot pick into the
       holds (``u_holds``).
   * - ``acc_slots``, third
     - not recorded
     - 160 ps, with the stop flop in the home interface. -46.2 ps on 68
       endpoints of the same kind and 15 nets over the slew limit. The worst
       path spent 177 ps in the input buffer and an x1 inverter that drives
       the stop's fan-out, and about 2.2 ns in the pick and holds. Hold was
       +25.3 ps at BC.
   * - ``acc_slots``, fourth
     - 312adde
     - The stop registered in the manager. +103.3 ps setup after clock tree
       synthesis, -17.2 ps on 34 endpoints after routing, from the stop flops
       through the slot pick into the tracker holds. Hold +19.7 ps.
   * - ``acc_slots``, fifth
     - 8964b5b
     - With the holds of DR-32 and the age matrix of DR-34. -68.7 ps on 626
       endpoints, from the add flags of RD into the frame records and from
       the stop flops into the next-IS busy flop. This led to DR-35.
   * - ``ingress``, first finished
     - 8964b5b
     - 18,583 cells of its own with the beat buffer block, +349.2 ps setup,
       +35.6 ps hold, no DRC violation. The run passed on a machine whose
       results were not kept.
   * - ``acc_manager``, first
     - not recorded
     - Floorplan only, to check how a parent reads a block. Synthesis left
       ``fl_acc_slots`` as a black box, the macro rows placed the block at
       the bottom left, and the power grid inserted ``block_grid`` on the
       block and ``ram_grid`` on the RAMs. With ideal clocks the worst setup
       path ran from ``hif_acc_stop_i`` into the block's timing model.
   * - ``acc_manager``, second
     - 312adde
     - Resumed from floorplanning with the fourth ``acc_slots`` run as its
       block. After global routing and its repair the estimates were
       -81.2 ps setup on 267 endpoints into the datapath's F1 hold flops
       (``f1_held_q``) and -251.0 ps hold at the write data pins of the
       partial-sum RAM macros, which hold repair could not fix. Both point
       to the RAM clocks coming late, which led to ``syn/pnr_cts.tcl``. The
       detailed route took 13.4 GB and had not finished when last
       recorded.

   * - Ten unit runs with one budget per bus
     - 667ebd1
     - The first table gave each port bus one budget from the worst path
       across it, with 250 ps of each path kept for the top level and the
       rest split evenly. Nine of the ten runs failed, every one on a path
       from an input straight to an output, which the rule charged the
       budgets of two different paths: ``lb_wb`` -676.1 ps, ``acc_slots``
       -665.3 ps, ``int_alu`` -587.5 ps, ``lb_response`` -491.4 ps,
       ``tracker`` -485.8 ps, ``egress`` -401.0 ps, ``barrier`` -291.9 ps,
       ``ingress_retry`` -163.7 ps and ``home_if`` -15.9 ps.
       ``lb_slot_state`` passed with +41.0 ps. This led to the budgets per
       bit.

With the stop split between the two units, the third ``acc_slots`` run and
the second ``home_if`` run left the stop path about 25 ps short of 2.5 ns,
which led to the registered stop. The sixth ``acc_slots`` run, the first
with the pick's requests registered (DR-35), ended with +522.3 ps after
routing with 500 ps on its ports, so the paths that failed the fourth and
fifth runs were gone. ``fp_datapath``, with one copy of the valid and
control per lane (DR-36), was the first parent run to pass its check, so
the power connection and pin access of a placed block work at least there.

Runs that do not pass
~~~~~~~~~~~~~~~~~~~~~

The ``acc_datapath`` run with the per-bit budgets reached global routing and
was stopped there, because its detailed route needs 17 to 20 GB and other
runs shared the machine. The repair after global routing estimated
-277.7 ps of setup slack at ``wb_line_write_o``, on the path from
``wb_valid_o`` that no budgets can meet (see Port budgets). ``acc_manager``
needs that block and was not started. The figures below come from the runs
before the per-bit budgets.

The second ``acc_datapath`` run (see Blocks for its floorplan) ended global
routing with no overflow and 28.9% of the tracks in use. Its detailed route
needed 17 to 20 GB, left 15,651 violations after its first pass and 3,899
after its second, and ended its 64 passes with one: an M4 short between the
read data net ``g_bank[1].u_partial_ram.rd_data_o[101]`` and the obstruction
of its own macro, within 0.3 µm of the macro's right edge. After routing
the run has 36,547 cells, +133.0 ps of setup slack at WC and +15.4 ps of
hold slack at BC, and 109 pins over the 320 ps slew limit, the worst by
54.3 ps at the inputs of buffers that repair inserted during placement. ``make pnr-check`` fails it on the slew and the short.
``acc_manager`` was started on its abstract and had not finished when these
figures were written.

The first ``line_buffer`` run to reach global routing placed its four blocks
and 16 RAM macros at 40% (31,084 µm² of cells and macros). After five
iterations global routing reported more than 20,000 congested gcells (the
report stops at 10,000 per direction), 9,626 of them over ``lb_wb``, about
3,100 each over ``lb_slot_state`` and ``int_alu``, and the rest around them.
Over a block only M6 and M7 are left, and ``lb_wb`` alone has 7,901 pins on
its edges (about 17 per µm of its outline), 3,584 of them in seven 512-bit
line buses. The run was stopped in its sixth extra iteration, at about 12 minutes
per iteration.

We have not tried the following fixes. They are listed in the order we
would try them.

* ``line_buffer``: lay out the write-back stage flat in the parent, which
  routes up to M7 over it, instead of as a block. The parent then has about
  48,000 cells, which should fit this machine's 24 GB with the other runs
  stopped (a run of 60,000 cells takes about 18 GB).
  Failing that, the RTL can keep each line bus inside one block by giving
  the write-back stage the line RAM's write port and the line images of the
  integer ALU, so that the buses no longer cross block edges.
* ``acc_datapath``: repair with the 20% slew margin that ``fp_datapath``
  uses, and find why the router ran the read data net along the obstruction
  at the macro's far edge before the next run. If the route stays hard, let
  the block route up to M7 and carry the parent's
  straps across it on M8, so that its detailed route is no longer held to
  four layers around 6,656 macro pins. In RTL, the RAM write data and
  address can be registered next to the macros, so that the RAMs can go
  back into the ``acc_manager`` parent (routed up to M7). That is meant to
  remove the 251 ps of hold that its earlier run missed at the RAM write
  data pins.
* ``acc_manager``: runs once ``acc_datapath`` passes. It has no flops of its
  own, so its hold slack at the inputs is the first figure to read.
