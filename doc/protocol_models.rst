Protocol models
===============

The ownership, recall and retry-credit protocol of Flufftail-AMO and the
execute pipeline that reads and writes the owned lines are each checked in a
small Murphi model before their RTL is written. The models are run with rumur
at the smallest size at which requests collide. Each model has a few rules
that can be switched off, and every switch gives a counterexample that shows
why the rule is there. Those counterexamples are listed below as step lists,
and each one is a directed test for the top-level testbench.

Message model
-------------

``model/messages.m`` contains the unit, the home, one core and two
requesters. The unit has two trackers and one line slot, and there are two
lines, so a grant for one line must wait while the unit evicts the other. Each
requester sends two requests, and each request picks either line. Requester 0
sends ordered requests and requester 1 unordered ones. The core reads and
writes line 0 through the home, so the home recalls that line from the unit.
Every write adds one to the line value, and every copy of a line is compared
against the line's latest value.

The channels are modelled as follows.

========= ================================================= ==========================================
Channel   Messages                                          Order in the model
========= ================================================= ==========================================
REQ       request header with the uses-granted-credit bit    one FIFO of depth 2 shared by both requesters
RSP       RETRY and credit grant                             RETRY in order per requester, credit grants unordered
A         acquire (line, tracker id)                         one FIFO
D         grant with data, grant error                       unordered, one per tracker id
E         grant ack                                          transferred in the step that accepts D
B         recall, home-write notice                          one FIFO of depth 2
C         WB_DIRTY, EVICT_CLEAN, RACK_DATA, RACK_CLEAN,      FIFO per line, lines independent
          RACK_NOTHELD
========= ================================================= ==========================================

Because the C queues of the two lines are independent, the model covers every
order between lines. The specification lets a recall ack leave ahead of
writebacks and evictions of other lines that wait in the unit, but never
ahead of a message of its own line, and never ahead of the message already
valid on C. Every order that this allows is one the model has too. A cover
point shows the home taking a recall ack while a release of the other line
waits on C, and an invariant states the rule for one line.

The unit follows the specified ownership rules. The chain head of a line
acquires it when no slot holds the line and no release of it is still waiting
to leave on C. The tracker id is the acquire id. A grant takes a free slot, or
waits on D until the unit evicts a line. A grant error marks every tracker of
that line, and they then complete without touching a line. An op issues and
commits in one step, once it is the head of its line chain and its ordered
predecessor has committed. The unit may evict any held line at any step,
except a line whose first op since the grant is still waiting (the grant-
first-op rule). A recall of a held line is answered at once with RACK_DATA or
RACK_CLEAN, or right after that first op. A recall that finds the line's
eviction still waiting in the unit turns it into the recall ack. A recall of a
line the unit does not hold gets RACK_NOTHELD behind any release already sent.
Notices are accepted in any state.

Ingress follows the specified retry rules. An accepted request takes any free
tracker. A newcomer is retried at once when it is ordered and its requester
has retried requests not yet resent. A newcomer takes a tracker only while no
requester is owed a credit and a free unreserved tracker exists. Otherwise it
may wait or be retried at any step, which stands for every length of the hold
window. A credit is granted to the head of the owed queue whenever a
free unreserved tracker exists, and it reaches that requester only. A
requester resends its oldest retried request when it holds a credit.

The home serves one transaction per line at a time. An acquire of a line that
the home records as owned by the unit waits at the head of A until the
release arrives on C. An acquire of a line held by the core takes the core's
copy first. A core access to a line owned by the unit sends a recall and
waits for the recall ack. A core write-back sends a notice on B.

We keep the state small in three ways, none of which changes what is
checked. The trackers are a scalarset, so rumur's symmetry reduction merges
two states that differ only in tracker ids. Line values are kept relative to
the latest value of their line, which is therefore always 0, and a write
moves every other copy of the line (home memory, a slot, the core, data on C
or D) one step back. So the state holds no count of writes. For the order
check each live tracker keeps the number of live trackers of its line that
were accepted before it, which must be 0 when it commits, in place of counts
of accepted and committed ops, and a completed request drops its line.

Any message that arrives in a state that does not expect it stops the run
with an error. The properties checked are these.

=========================================== ===============================================================
Property                                    How it is checked
=========================================== ===============================================================
Exclusive ownership                         The unit and the core never hold one line at once. When nothing
                                            is in flight for a line, the home's owner record matches
                                            the holders.
Line data                                   A held copy always equals the latest value. Every grant and every
                                            core access sees the latest value. When nothing is in flight and
                                            nobody holds the line, home memory equals the latest value.
                                            From every state, a state is reachable where every line is back
                                            at the home with its latest value.
Per-line order                              Ops on one line commit in the order ingress accepted them.
Recall ack behind its own line              No recall ack is ahead of a release of its own line, whether the
                                            release is on C or still in the unit.
Ordered-stream order                        An ordered request commits only after every earlier request of
                                            its stream. A request is accepted once and commits once.
Retry credits                               Reserved trackers are free, and a requester never holds or has
                                            in flight more credits than it has retried requests.
Deadlock freedom                            No state is stuck, and from every state a state is reachable
                                            where every request has completed.
Grant-first-op                              After a grant to a head that has no ordering hold, the next
                                            grant of that line comes only after an op on it has committed.
=========================================== ===============================================================

The last row is how we express that an atomic cannot starve under continual
core reads. A line granted twice to a ready atomic without the atomic
executing stops the run.

Left out of the message model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Pipeline timing. An op issues and commits in one step, so the wait for
  issued ops before a recall ack is checked by the pipeline model instead.
* Barrier and monitor requests, poison, accumulate mode and READ.
* Cycle counts. The recall bound and the hold window length are not modelled.
* Link credits on REQ and RSP beyond the depth-2 REQ FIFO, and the COMP
  response itself (a commit completes the request directly).
* Home fairness between lines, and reset.
* The unit's shared C queue of four places, of which releases fill three at
  most, and the rule that the message valid on C is not passed. Each line
  has its own queue in the model, which allows more orders between lines
  than the unit does, so the model does not show that an ack can always
  enter the queue while C is held.
* Recalls and notices of line 1. The core works on line 0 only. Requests
  pick either line, so every recall scenario is still reached with the
  recalled line as the first or the second of an ordered pair. A first
  version with the core on both lines, line values modulo 3 and a B queue of
  depth 3 had explored 17 million states when it was stopped at five
  minutes.
* Larger sizes. The model has one slot, two trackers, two requesters with
  two requests each, and line values modulo 2.

Message counterexamples
~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample is produced by setting one rule constant at the top of
``messages.m`` to false. The specification keeps every one of these rules, so
each list below is a test that the design must pass, not a fault in it. X and
Y are two lines, and R0 sends ordered requests.

**M1. Grant ack after the release** (``E_SAME_CYCLE`` and
``HOME_TAKES_EARLY_RELEASE`` false, error "release arrives before the grant
ack").

1. R0 sends an add to X. The unit acquires X and the home grants it.
2. The unit accepts D, but the grant ack is still on its way.
3. The add commits and the unit evicts X with WB_DIRTY.
4. WB_DIRTY reaches the home before the grant ack.

**M2. One acquire id for two grants** (``E_SAME_CYCLE`` false, error "grant
ack matches two grants").

1. R0 sends an add to X and an add to Y. Tracker 0 takes the add to X.
2. The unit acquires X with id 0 and accepts the grant. Its E is delayed.
3. The add to X commits and frees tracker 0, which takes the add to Y.
4. The unit acquires Y with id 0 and the home grants it.
5. The delayed E (id 0) arrives, and the home has two grants waiting for it.

As a test, the home model holds E ready low for a few cycles while a grant is
valid on D, and then evicts the line at once. The unit must not accept D
while E is not ready, and the home must log E before any C message of that
line and before any second grant with the same id.

**M3. Recall before the first op** (``RECALL_WAITS_FOR_FIRST_OP`` false,
error "line granted twice to a ready atomic without progress").

1. R0 sends an add to X. The unit acquires X and accepts the grant.
2. Before the add issues, the line is taken away. In the shortest trace this
   is an eviction. With the core it is a core read that recalls X in the
   cycle after E.
3. The add acquires X again and the home grants it again. Repeating step 2
   starves the add.

As a test, the core model reads X in the cycle after every grant ack of X.
Each time, the add waiting on X must commit before the recall ack leaves on
C, and the recall bound must hold.

**M4. Ordered request passes its retried predecessor**
(``RETRY_ORDERED_WHILE_UNSENT`` false, error "ordered stream commits out of
order"). This is case DR-7 of the design review.

1. R1 sends two adds to X, which take both trackers.
2. R0 sends ordered requests r0 and r1 to X. r0 finds no tracker and gets
   RETRY, so R0 is owed a credit.
3. R1's first add commits. Ingress grants R0 a credit and reserves the
   tracker.
4. R1's second add commits, so two trackers are free and one is reserved.
5. r1 reaches ingress without the credit bit. Nothing is owed any more and a
   free unreserved tracker exists, so it is accepted and commits before r0.

With the rule, r1 gets RETRY in step 5 because R0 has a retried request not
yet resent, and the test checks that r0 commits before r1.

**M5. Not-held ack overtakes the writeback** (``C_LINE_ORDER`` false, error
"not-held ack overtakes the release of the line"). This is case DR-12 of the
design review.

1. R0 sends an add to X. The unit acquires X and the add commits.
2. The unit evicts X, and WB_DIRTY leaves on C.
3. The core reads X, so the home recalls X.
4. The unit no longer holds X and sends RACK_NOTHELD.
5. RACK_NOTHELD reaches the home first, and the home would give the core
   stale data.

As a test, the recall of X is sent at every cycle offset from the start of
the eviction of X (stop, release read, queueing on C, sending), once with C
ready high and once with it held low. The home must see either WB_DIRTY
before RACK_NOTHELD, or a single RACK_DATA in place of the writeback, and the
core must read the added value.

**M6. Retries reach the requester out of order** (``RETRY_IN_ORDER`` false,
error "ordered stream commits out of order").

1. R1 sends adds to X and Y, which take both trackers.
2. R0 sends ordered r0 and r1. Both get RETRY, r0 for want of a tracker and
   r1 because a credit is owed.
3. The RETRY of r1 reaches R0 first.
4. R1's add to X commits and ingress grants R0 a credit.
5. R0 resends the only retried request it knows of, r1, which is accepted
   and commits before r0.

The test sends RETRY to one requester in bursts under egress backpressure and
checks that they leave the unit in the order ingress decided them.

**M7. Credit grant reaches the wrong requester** (``CREDIT_TO_OWNER`` false,
error "credits never exceed retried requests").

1. R0 sends two adds to X, which take both trackers.
2. R1 sends an add to X, which gets RETRY.
3. R0's first add commits, and ingress grants R1 a credit.
4. The grant rides on the next RSP flit, which goes to R0. R0 now holds a
   credit it has no use for, R1 never gets one, and a tracker stays
   reserved.

As a test, R1 is retried while R0 has a stream of completions in flight, and
R1 must receive its grant on a flit addressed to R1, either a COMP or RETRY
of its own or a separate RSP_CREDIT flit.

Pipeline model
--------------

``model/pipeline.m`` follows the execute pipeline one clock cycle per rule
firing. It has three trackers and two lines in two slots, and both slots sit
in one RAM bank so that they share its read and write ports. Each line is
split into two byte groups. In every cycle a new request may arrive for
either line, as an integer or an FP op, ordered or not, and it picks the byte
group it touches. Any of the cycles may also bring a recall of an open line or
a grant of a released one. Every op adds one to its own byte group.

When an op is accepted it records the line as a sequential replay in
acceptance order would show it, with both byte groups. That image is the
fetch data the op must return. Its result, which is the same image with its
own group incremented, must match the whole line that it carries to WB. So an
integer add to bytes 8 to 15 that writes back ahead of an FP add to bytes 0
to 3 accepted before it is caught even though their bytes never overlap. The
values are kept relative to the last commit of each byte group, which keeps
the state small and changes nothing that is checked.

A third source of work is a burst of FP ops to lines outside the model. They
sit in the other bank and only take WB slots, so they stand for a hot FP line
that issues in every cycle the modelled trackers leave free. A burst may
start while an integer op waits, and it runs for as long as an integer op
waits on an open slot.

Line 0 also takes accumulate adds, and the model keeps the accumulate
manager's record of that line: whether it is in accumulate mode, the frame
under way and its age, the live and victim bits, the request of the trackers,
the stop as the manager's own register holds it and the request of the line
in the pick register. An add at the head of line 0 asks for an opening when
the line is not in accumulate mode, and any other op asks for a drain when
it is. In every cycle the pick works out what line 0 wants from the state at
the start of the cycle, in the order the architecture gives (the stop first,
then a victim, then the request of the trackers), and registers it. The
action is granted in the next cycle, as in ``fl_acc_pick``. An opening lets
adds issue seven cycles after its grant and leaves the line running at ten.
A drain issues its first inner pass two cycles after its grant and ends at
fourteen, the cycle after its outer pass is in WB, and a line with no live
add leaves accumulate mode at once. In any cycle in which line 0 can be a
victim and has no request in the pick register, the model may choose it,
which stands for the grant of an opening of a line outside the model.

An op that issues in cycle 0 reads the line at cycle 1 (RD). An integer op
executes at cycle 2 (EX) and writes back at cycle 3. An FP op goes through F1
to F4 at cycles 2 to 5 and writes back at cycle 6. The model has only the
stalls and bypasses that the architecture states, as listed below.

================================= ===============================================================
Rule                              Behaviour in the model
================================= ===============================================================
Issue order                       IS picks the oldest ready tracker. An op waits for every older
                                  unissued op of its line, and an ordered op for every older
                                  unissued ordered op.
WB slot reservation (DR-2)        IS keeps a vector of reserved writeback cycles and holds an op
                                  whose cycle is taken.
Forwarding by tag (DR-1)          EX and F1 take the result of the youngest older op of the same
                                  line when that op is in WB in the same cycle. RD takes the WB
                                  write data when the rows match.
Behind an FP op (DR-15)           An integer or FP op issues at least four cycles after the
                                  youngest in-flight FP op of its line (``FP_GAP``), whatever
                                  bytes the two touch. Ops on one line then reach WB in issue
                                  order, and the whole line image that forwarding carries is
                                  always up to date. ``INT_BEHIND_FP_ANY_BYTES`` narrows the
                                  rule for integer ops to FP ops on their own bytes.
Integer op held for its WB slot   When an integer op could issue but for its WB slot, no FP op
(DR-17)                           issues in that cycle, neither a tracker nor an op of the burst
                                  (``INT_WAIT_STOPS_FP``).
Short turn                        In the cycle after an integer op was held for its WB slot,
                                  no FP op issues while an integer op can go, so older FP and
                                  accumulate ops cannot take the freed cycle (``SHORT_TURN``).
Behind an accumulate add          Accumulate adds of a line issue back to back, and every other
                                  op issues at least four cycles after the youngest accumulate
                                  add of its line (``ACC_HOLDS_OTHERS``).
Ordered writeback                 IS holds an ordered op until its writeback cycle falls after
                                  that of the youngest in-flight ordered op.
Recall                            The slot stops taking issues from the cycle after the recall.
                                  The home interface then waits for the registered busy bit to
                                  clear and for the manager's hold to drop, and the release read
                                  blocks issue to its bank in the cycle it is accepted. The RAM
                                  is read one cycle later. The block acts after the pick, so
                                  when the op picked needs the bank, nothing issues in that
                                  cycle.
Registered pick                   The request of line 0 is registered and granted in the next
                                  cycle (``PICK_REGISTERED``). A line granted in a cycle asks
                                  for nothing in that cycle. The grant drops a drain when an
                                  add of the line is in RD, and a request made without the
                                  stop when the stop has been seen since. A dropped request is
                                  asked for again from the state of its grant cycle.
Stop in the manager               The manager acts on a stop from the cycle after the slot is
                                  stopped (``STOP_REGISTERED``). In the first stopped cycle it
                                  may still grant an opening or a drain asked for in the
                                  recall cycle, and the line may be chosen as a victim.
Release hold                      The manager holds the release while line 0 is in accumulate
                                  mode or a request of the trackers waits
                                  (``HOLD_COVERS_REQUEST``). In the first stopped cycle the hold
                                  was made before the manager saw the stop.
Holds before the action           Both holds are registers, loaded from the state before the
                                  manager's action of the cycle (``HOLD_BEFORE_ACTION``). A
                                  victim is drained only once the trackers' hold on its line is
                                  up (``VICTIM_WAITS_HOLD``).
Opening and drain                 The trackers ask for an opening or a drain only while the slot
                                  is open and not held. The pick asks for an opening only when
                                  the busy bit is clear, and for a drain only when the line is
                                  running with no add in RD. Its grant drops a drain that finds
                                  an add in RD. ``DRAIN_AFTER_RD`` switches off both checks.
                                  Nothing issues to the line from a request until the frame
                                  lets it.
Partial forwarding                An accumulate add reads its partial in RD and gets the row at
                                  F1. F1 takes the WB result when the add of the same partial is
                                  in WB, and the WB result of the previous cycle when that add
                                  wrote the row during the read (``F1_TAKES_LANDED``).
Fill                              A grant writes the line only in a cycle with no writeback to
                                  its bank.
================================= ===============================================================

The properties checked are these.

=========================================== ===============================================================
Property                                    How it is checked
=========================================== ===============================================================
Exactly once, in issue order                At WB the whole line image equals the sequential reference in
                                            both byte groups, an accumulate add's partial equals its
                                            replay, and ops of one line commit in acceptance order.
One writeback per cycle                     At most one op is in WB in any cycle, and the reservation vector
                                            matches the pipeline.
Ordered commits                             Ordered ops commit in acceptance order.
Recall                                      The release read finds no issued op of its line in flight, and
                                            it reads the value that includes every issued op.
Release after the manager                   A release read never finds line 0 in accumulate mode. From the
                                            cycle its release read is accepted until it is granted again,
                                            the manager does nothing on the line but drop a request.
Drain after the last add                    The first inner pass of a drain issues at least four cycles
                                            after the last add of its line, so it finds every partial in
                                            WB, in the landed register or in the RAM. No add writes a
                                            partial after its line has left accumulate mode, and an add
                                            issues only to a line that is in accumulate mode.
RAM ports                                   A release read and an RD never read one bank in the same cycle.
Integer op wait (DR-17)                     A counter in the state counts the cycles from an integer op's
                                            first hold for its WB slot until an integer op issues, leaving
                                            out cycles lost to a release read. An invariant keeps it at
                                            three or less (``WAIT_BOUND``).
Deadlock freedom                            A counter in the state counts the cycles in a row in which work
                                            waits and no op issues, no slot is released and no slot moves
                                            on. An invariant keeps it at 12 or less (``STALL_BOUND``). The
                                            rules hold work for six cycles at most, so only a deadlock
                                            reaches the bound. rumur's liveness check ran far too slowly at
                                            this size.
=========================================== ===============================================================

The bound of three comes from the FP ops issued in the three cycles before
the integer op became ready. Their WB cycles are the ones it wants in the
next three cycles, and the rule keeps any later FP op from taking the fourth.

Cover points show that integer ops issue back to back on one line, that an
integer op takes an FP result four cycles after the FP op issued, that an FP
op and an integer op on one line and different bytes are in flight together,
that an ordered integer op is held behind an ordered FP op, that an integer
op is held for its WB slot for all three cycles of the bound, and that a
short op goes ahead of an older long op after such a hold. Others show
accumulate adds back to back on one line, an add taking the last add of its
partial from WB and from the landed register at F1, and release reads, also
while an op waits. For the manager they show an opening decided in the first
stopped cycle, a stopped line chosen as a victim before the manager sees the
stop, the drain of a stopped line, a drain for an op that is not an add, a
request dropped because the stop was seen after it, and a drain whose first
inner pass comes exactly five cycles after the last add.

Besides the relative values, we keep the state small in five ways, none of
which changes what is checked. The partials of line 0 take turns, so they
are numbered from the one the next add goes to, and every add issue
renumbers them all by one step. The four turns of a run of adds then fold
into one state. The landed register is cleared in any cycle after which no
accumulate add is at F1, because nothing else reads it. While a drain runs,
the live and victim bits are dropped, because the drain ends the same way
whatever they were. The manager's stop register is kept low unless line 0 is
running in accumulate mode, a request of the trackers waits or the pick
register holds a request, because the manager cannot act on the stop
otherwise. Finally, the short-turn cover
point is taken in the rule rather than from a bit of the state.

Nothing in this model can be a scalarset as the trackers of the message
model are. The trackers wait in age order, line 0 alone takes accumulate
adds, and ordered ops touch byte group 0 only, so neither lines nor byte
groups can be swapped. The partials are the one set of names that can be
changed without changing the run, and only by turning them, which is why
they are renumbered by hand.

Left out of the pipeline model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Byte masks beyond two groups. Ordered ops always touch group 0, because
  the ordered rule does not look at bytes and the extra choice made the run
  too long.
* Accumulate adds other than on line 0, and accumulate adds together with
  ordered or direct FP ops in the pipeline. Line 0 takes accumulate adds on
  four partials, with up to five ops in flight, and the model checks each
  partial against its replay. While line 0 is in accumulate mode, only
  accumulate adds arrive for it and only unordered integer ops for line 1.
  An integer op that arrived while an opening was waiting still finds the
  line in accumulate mode, so drains for other ops are reached. With
  integer ops for line 0 arriving in every state, the model had 1,204,172
  states and took 417 s on one thread.
* The passes of the manager's frames. A frame holds its line for the cycles
  the architecture gives, but its passes take no IS cycle, WB slot or bank
  read port in the model, and the combine is checked by the distance of its
  first inner pass from the last add rather than by its sums. Frames of other
  lines, the frame spacing and the eight accumulate slots are left out, so an
  opening never waits for a free slot or a frame slot.
* Other lines in the pick. The request of line 0 is granted in the next
  cycle unless the grant drops it. In the RTL a request of the last class
  can lose the round robin to another line, and every request waits while
  a stop or recall of another line is granted, so an action can come later
  than in the model.
* READ with its snapshot, DRAIN with its carried drain and kept flags,
  changes of format or rounding mode, poison and err_home pass-through ops.
  READ follows the same rules as an integer op that leaves the line alone.
* Two-pass adds. Their half 1 pass is in RD one cycle after the first, so a
  line stopped right after one settles a cycle later than the model shows.
  Without them the grant never drops a drain for an add in RD when every
  rule is on. A cover point on that drop was not hit in a run of the whole
  model, so the model does not check the drop on its own.
* Light FP traffic on other lines. Other-line FP ops come only in bursts
  that fill every free issue cycle. A burst starts only while an integer op
  waits, both slots are open and the previous burst is out of reach of the
  WB slots, and no new request arrives while it runs. Home events still
  happen during a burst. With bursts that could start and stop in any
  cycle, the model grew past two million states and did not finish in five
  minutes.
* The grant-first-op priority at IS, the egress slot reservation and the
  operand RAM.
* The split of IS into pick and issue. The RTL starts the line RAM read from
  the pick and lets the bank block stop only the issue, so a stopped pick
  asks for the bank that the release read holds, and the release read's row
  wins. In the model a stopped op reads nothing, which gives the same RD.
* The slot LRU of the home interface, which takes issues a cycle late. The
  model has no evictions and recalls any open line in any cycle instead.
* The narrower stop of the trackers. They keep long ops out of IS for a held
  short op only when the two cycles before also issued long ops or injected
  passes, because otherwise one of the next three WB cycles is already free.
  The model stops long issue in every such cycle.
* Two banks. With one bank the model exercises every port conflict between
  the two slots.
* More than three trackers. With four trackers, the earlier version of this
  model without byte groups or bursts had 2,257,432 states, and its liveness
  check ran past five minutes.

Pipeline counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample comes from one rule constant at the top of
``pipeline.m``. Cycles are counted from the first issue. X and Y are two
lines in one bank. Every list is a directed test whose expected values come
from a per-line replay.

**P1. RD misses the write in its own cycle** (``RD_TAKES_WB`` false). This
is the first case of DR-1 in the design review.

1. Integer add A to X issues at cycle 0 and writes back at cycle 3.
2. Integer add C to X issues at cycle 2 and reads the RAM at cycle 3.
3. Without the row-match bypass, C reads X without A's update, and A is lost.

**P2. Back-to-back integer ops** (``EX_FORWARD`` false).

1. Integer add A to X issues at cycle 0, integer add C to X at cycle 1.
2. C is in EX at cycle 3 while A is in WB, so C must take A's result from
   the EX output register.

**P3. FP ops three cycles apart** (``FP_GAP`` set to 3).

1. FP add A to X issues at cycle 0. Its F4 is at cycle 5 and its WB at 6.
2. FP add C to X issues at cycle 3, so its F1 is at cycle 5, when A has no
   result yet. C loses A's update.

**P4. Two writebacks in one cycle** (``WB_RESERVE`` false). This is DR-2 in
the design review.

1. FP op to X issues at cycle 0 and is due in WB at cycle 6.
2. Integer op to Y issues at cycle 3 and is also due at cycle 6.

**P5. Ordered integer op overtakes an ordered FP op** (``ORDERED_WB_RULE``
false).

1. Ordered FP op to X issues at cycle 0 and writes back at cycle 6.
2. Ordered integer op to Y issues at cycle 1 and writes back at cycle 4.
3. With the rule, the integer op is held until cycle 4 and writes back at 7.

**P6. Busy bit misses the op issued in the recall cycle**
(``BUSY_COUNTS_ISSUE`` false).

1. Integer add to X issues at cycle 0, and the recall of X arrives in the
   same cycle. The slot stops taking issues from cycle 1.
2. If busy at cycle 1 leaves out the op issued at cycle 0, the home
   interface accepts the release read at cycle 1 and reads the RAM at
   cycle 2.
3. The add writes back at cycle 3, after the read, so RACK_DATA carries the
   old value.

As a test, the home model raises a recall of a hot line in the cycle a new
op issues to it, and RACK_DATA must carry that op's result.

**P7. Release read and RD share a bank** (``BANK_BLOCK`` false).

1. The recall of Y has stopped it and its busy bit is clear. The release
   read of Y is accepted at cycle 0.
2. An op to X, in the same bank, issues at cycle 0, so its RD and the
   release read both use the bank's read port at cycle 1.

**P8. Integer op on other bytes overtakes an FP op**
(``INT_BEHIND_FP_ANY_BYTES`` false, so an integer op waits only behind FP
ops on its own bytes). This is DR-15 in the design review.

1. FP add F to bytes group 0 of X is accepted and issues at cycle 0. Its WB
   is at cycle 6.
2. Integer add I to bytes group 1 of X is accepted after F and issues at
   cycle 1. Its RD at cycle 2 reads X without F's add.
3. I writes back at cycle 4, ahead of F. Its fetch data is the whole line
   without F's add, although F was accepted first.

The directed test ``fp_dr15_gaps`` sends same-line FP then integer
pairs on disjoint bytes at every issue gap from 0 to 7. Every fetch must
match a replay in acceptance order.

**P9. FP ops keep an integer op from its WB slot** (``INT_WAIT_STOPS_FP``
false). This is DR-17 in the design review.

1. FP add F to X issues at cycle 0, and integer add I to X must wait for it
   until cycle 4.
2. A burst of FP ops to other lines issues at cycles 1, 2 and 3, which takes
   WB cycles 7, 8 and 9.
3. At cycle 4 I wants WB cycle 7 and is held. Without the rule another FP op
   issues and takes cycle 10.
4. I is held at cycles 4 to 7, one more than the bound. The burst goes on
   while I waits, so I can be held for as long as the burst lasts.

With the rule, no FP op issues at cycles 4 to 6, and I issues at cycle 7.
The directed test ``fp_dr17_int_beside_fp`` measures the latency of integer
fetches to one line while FP ops issue every cycle to other lines, and
checks the worst case against a fixed bound.

**P10. An add reads its partial while the last add of that partial writes
it** (``F1_TAKES_LANDED`` false).

1. Accumulate add A to P0 issues at cycle 0 and writes P0 at WB, cycle 6.
2. Adds to P1, P2 and P3 issue at cycles 2 to 4, and add E, the next one to
   P0, at cycle 5.
3. E reads P0 in RD at cycle 6, while A writes it, and the RAM returns the
   old row. E's F1 at cycle 7 must take A's result from the landed register,
   or A's add is lost.

The directed test ``acc_p10_landed_partial`` sends runs of nine adds to an
open accumulate line with one header held back by 0 to 3 cycles, so adds that
share a partial arrive 4 to 7 cycles apart. A lost add shows in the READ that
follows each run.

**P11. Release read while the manager opens the line**
(``HOLD_COVERS_REQUEST`` false, error "manager acts on a line whose release
was read").

1. An accumulate add to X, which is not in accumulate mode, arrives at
   cycle 0.
2. At cycle 1 the trackers ask for an opening of X.
3. At cycle 2 the pick registers the opening, and a recall stops X in the
   same cycle.
4. At cycle 3 the slot is stopped and idle, and the manager's hold is low
   because X is not yet in accumulate mode. The release read is accepted.
   The manager has not seen the stop yet and grants the opening in the same
   cycle.

With the request in the hold, the release read waits until the opening has
run and X has left accumulate mode with no live add.

**P12. Drain asked for with the first add in RD** (``DRAIN_AFTER_RD`` and
``STOP_REGISTERED`` false, error "partial written after its line left
accumulate mode").

1. X is running in accumulate mode and has no live add yet.
2. The first add A to X issues at cycle 0, and a recall of X arrives in the
   same cycle. X is stopped from cycle 1.
3. At cycle 1 A is in RD and has not set the live bit yet. With the stop
   taken straight from the home interface the pick sees the stop, and
   without the rule it asks for a discard.
4. The discard is granted at cycle 2 and X leaves accumulate mode. A writes
   its partial at cycle 6, after the line has left accumulate mode.

With ``DRAIN_AFTER_RD`` false alone the model passes. The registered stop
is seen at cycle 2, when A has set the live bit, and the combine that the
pick then asks for issues its first inner pass at cycle 5. A victim is
drained only once its hold is up, so no add issues in the cycle of the
request either. Before the pick was registered this switch alone failed,
with a victim drain decided while its last add was in RD.

**P13. Victim drained before its hold is up** (``VICTIM_WAITS_HOLD`` and
``DRAIN_AFTER_RD`` false, error "drain starts within four cycles of the last
add").

1. X is in accumulate mode with a live add. At cycle 0 an add A to X
   arrives, and X is chosen as the victim of another line's opening. The
   holds leave that action out, so X is not held at cycle 1.
2. A issues at cycle 1. The pick sees the victim bit with no add in RD and
   asks for the drain without waiting for the hold.
3. The drain is granted at cycle 2 while A is in RD.
4. The first inner pass issues at cycle 4, three cycles behind A, and the
   drain loses A.

Either rule alone is enough here, and each switch alone passes. With the
hold rule the drain is asked for at cycle 2, when the hold is up, and its
first inner pass comes four cycles behind A. With the RD rule the grant at
cycle 2 is dropped because A is in RD, and the drain is asked for again at
cycle 3.

None of P11 to P13 has a directed test in the top-level testbench yet. P11
and P12 need cycles inside the manager that the ports do not show, and
``unit.acc_manager`` drives P11. The RTL has every rule that these cases
switch off.
``unit.acc_manager`` issues adds to a victim in the cycle after its choice.

Results
-------

Neither model found a fault in the specified rules, nor in the accumulate
manager with the stop taken from its own register and its requests granted
a cycle late. Every counterexample below comes from switching one or two
rules off. Both models were run with two
verifier threads on the shared build machine while other jobs ran, so run
times vary by up to a factor of four.

================= ============ ============== ============ ======== ========
Model             States       Rules fired    Time         Memory   Result
================= ============ ============== ============ ======== ========
``messages.m``    771,625      3,590,914      39 to 288 s  47 MB    pass
``pipeline.m``    351,417      2,044,565      31 to 35 s   27 MB    pass
================= ============ ============== ============ ======== ========

The pipeline figures are those of the model with the registered pick, which
added 16,303 states to the 335,114 of the model before. With
``PICK_REGISTERED`` false the model has those 335,114 states again, and
only the cover point of a request dropped for the stop is missed.
``make model`` passed both models at a load of about 15, ``messages.m`` in
39 s and ``pipeline.m`` in 31 s. A second run of the two verifiers at the
same load took 40 s and 35 s and peaked at 47 MB and 27 MB. The last run of
the model before took 288 s and 237 s at a load of about 28, so on a
machine that busy the five-minute limit has little margin.

With the pick registered, every drain issues its first inner pass at least
five cycles after the last add of its line, one cycle more than the
property needs. The cover point of a first inner pass exactly four cycles
after the last add, which the model before hit, was not hit, so it was
replaced by one for five cycles. The property still requires four.

The message model had 4,156,150 states and took from 60 s to 301 s
depending on the load of the eight cores, and ``make model`` stopped it at
its five-minute limit once at a load of about 22. The three encoding changes
described under Message model cut it to 771,625 states with the same bounds,
rules and properties. Each step below was run on its own with two threads,
and each keeps the changes above it.

=============================================== ========= ====== ========
Change                                          States    Time   Load
=============================================== ========= ====== ========
None                                            4,156,150 205 s  8 to 13
Order count, completed requests drop their line 2,782,262 169 s  about 17
Trackers as a scalarset                         1,884,140 157 s  about 18
Values relative to the latest value             771,625   58 s   about 17
=============================================== ========= ====== ========

Rumur's exhaustive symmetry reduction found the same 1,884,140 states as
its default heuristic one and took longer, so ``make model`` keeps the
default. About 40 percent of a run is the liveness pass that follows the
search (23 s of the 58 s).

To see that the new encodings still catch faults, we broke the model in
copies of both the old and the new version. An op that issues without
waiting for its line predecessor gives "line order broken" in both, and a
release that drops its dirty data or a home that ignores WB_DIRTY gives
"home memory is the latest value when nobody holds the line" in both.

The pipeline model grew from 497,252 to 650,559 states with the accumulate
manager. The first version of the manager, in which integer ops for line 0
could arrive while the line was in accumulate mode, ran well past five
minutes, so those arrivals were cut (see Left out of the pipeline model).
With frames of two to five cycles instead of the
architecture's it still had 1,084,632 states, so the frame lengths were
kept. The guard of the clock rule tests its cheap conditions first, which
took the same state count from 262 s to 156 s at the same load.

At 650,559 states it took from 117 s to 260 s, which left too little
margin below the limit on a busy machine. The changes
described under Pipeline model cut it to 324,103 states with the same
bounds, rules and properties. As for the message model, each step below was
run on its own with two threads and keeps the changes above it.

=============================================== ========= ====== ========
Change                                          States    Time   Load
=============================================== ========= ====== ========
None                                            650,559   167 s  about 19
Partials numbered from the next add             397,517   102 s  about 20
Landed register cleared when no add follows     365,377   62 s   about 18
Live and victim bits dropped during a drain     355,607   60 s   about 16
Stop register low while the manager cannot act  324,427   121 s  about 21
Short-turn cover in the rule, order count 0..5  324,103   101 s  about 20
=============================================== ========= ====== ========

In the last step the cover point saves 324 states, and the narrower range of
the order count, which changes no state count, takes a state from 395 to
382 bits. A first version of the stop register step kept the register low
only while line 0 was not in accumulate mode, which gave 338,109 states.
Keeping the bit of an integer op held for its WB slot only while such an op
can issue in the next cycle saved a further 236 states, so it was left out.
The last ``make model`` run passed at a load of about 24, in 72 s for
``messages.m`` and 73 s for ``pipeline.m``. The same pipeline model took
135 s in another run at a load of about 25, and its verifier peaked at 24 MB.

To see that the pipeline encodings still catch faults, we broke copies of
the old and the new model in two ways. With three partials instead of four (``PARTIALS``
set to 3), which the renumbering has to follow, both stop after 15 cycles
with "accumulate adds overlap on one partial". With a manager whose stop
register is never set, a recall of line 0 in accumulate mode is never
drained, and both stop after 24 cycles with "held-up work moves on within
the stall bound". The new model reaches these errors after 281,522 and
321,086 states, against 305,912 and 532,509 in the old one.

Every property in the two property tables passes, and every cover point is
hit. The message model has ten cover points. Two are on states, a grant that
waits for a free slot and two retried requests owed at once. The other eight
sit in rules and show a resend taking its reserved tracker, an ordered
request retried behind its own retry, a grant error, a recall waiting for
the first op, a recall turning a queued eviction into its ack, a recall that
finds the line gone, a release crossing a recall and a recall ack leaving
ahead of a release of the other line. The pipeline model has sixteen.

We also ran the pipeline model with rules changed that were expected to
pass. With the stop taken straight from the home interface, as it was before
the manager registered it (``STOP_REGISTERED`` false), every property held
with 316,421 states (542,584 before the reduction), and only the two cover
points that need the registered stop were missed. Before the reduction, the
model with the release hold also forced high in the first stopped cycle, as
an earlier draft of the architecture had it, passed with 661,852 states.
Neither variant was run again on the model with the registered pick.

The counterexample runs use one thread and stop at the first error. Both
sets were run again after the state reductions. Each case gave the same
error and a trace of the same length as before its reduction, when the
counts ranged from 8,114 (M1) to 967,518 (M6) for the message cases and
from 3,991 (P7) to 635,318 (P10) for the pipeline cases. The pipeline cases
below were run again on the model with the registered pick, and P1 to P10
gave the same errors as before it. The message cases were not run again,
because the message model did not change.

==== ============================================== ======= =====================================================
Case Switch                                         States  Error
==== ============================================== ======= =====================================================
M1   ``E_SAME_CYCLE``, ``HOME_TAKES_EARLY_RELEASE`` 6,105   release arrives before the grant ack
M2   ``E_SAME_CYCLE``                               18,327  grant ack matches two grants
M3   ``RECALL_WAITS_FOR_FIRST_OP``                  20,675  line granted twice to a ready atomic without progress
M4   ``RETRY_ORDERED_WHILE_UNSENT``                 125,944 ordered stream commits out of order
M5   ``C_LINE_ORDER``                               30,531  not-held ack overtakes the release of the line
M6   ``RETRY_IN_ORDER``                             335,416 ordered stream commits out of order
M7   ``CREDIT_TO_OWNER``                            15,191  credits never exceed retried requests
P1   ``RD_TAKES_WB``                                258,915 op result differs from the sequential reference
P2   ``EX_FORWARD``                                 138,208 op result differs from the sequential reference
P3   ``FP_GAP`` set to 3                            401,891 op result differs from the sequential reference
P4   ``WB_RESERVE``                                 234,310 two writebacks in one cycle
P5   ``ORDERED_WB_RULE``                            152,606 ordered ops commit out of order
P6   ``BUSY_COUNTS_ISSUE``                          42,694  release read while an issued op has not committed
P7   ``BANK_BLOCK``                                 3,911   release read and RD share a bank read port
P8   ``INT_BEHIND_FP_ANY_BYTES``                    145,560 ops on one line commit out of acceptance order
P9   ``INT_WAIT_STOPS_FP``                          244,296 a short op issues within the bound of its first hold
P10  ``F1_TAKES_LANDED``                            348,824 partial sum differs from the sequential reference
P11  ``HOLD_COVERS_REQUEST``                        75,305  manager acts on a line whose release was read
P12  ``DRAIN_AFTER_RD``, ``STOP_REGISTERED``        322,742 partial written after its line left accumulate mode
P13  ``VICTIM_WAITS_HOLD``, ``DRAIN_AFTER_RD``      319,946 drain starts within four cycles of the last add
==== ============================================== ======= =====================================================

The pipeline counterexamples took between 0.1 s (P7) and 44 s (P3) each
at a load of about 14 to 16, against up to 265 s (P3) on the model before
at a higher load. With ``DRAIN_AFTER_RD`` false alone the model passed with
356,758 states, and with ``VICTIM_WAITS_HOLD`` false alone with 348,973. P10 needs most of the state space, because every add
first waits for its line to open. P8 now stops at the order check, which comes before
the data check at WB, on the same sequence as its step list. No
counterexample run is recorded for ``SHORT_TURN`` or ``ACC_HOLDS_OTHERS``.

We also ran the message model, before its state was reduced, with credits
granted only in the step in which a tracker frees, instead of whenever a free
unreserved tracker exists. It passed with 3,374,662 states, so at this size the model does not show why the
wider rule is needed. The wider rule passes as well and is kept.

Running the models
------------------

rumur comes from the Debian package ``rumur``. Each model is turned into C,
compiled and run from the repository root. The verifier exits with a nonzero
status when it finds an error, including a cover point that was never hit,
so a run passes only when it exits with 0 and prints "No error found".
``make model`` runs the commands below and stops a verifier that runs past
five minutes, which fails the target.

.. code-block:: sh

   mkdir -p build/model
   for m in messages pipeline; do
     rumur --threads 2 --deadlock-detection stuck model/$m.m --output build/model/$m.c
     cc -O2 -mcx16 -o build/model/$m build/model/$m.c -lpthread
     timeout 300 build/model/$m || exit 1
   done

A counterexample is reproduced by turning one rule constant off in a copy of
the model, for example:

.. code-block:: sh

   sed 's/^  C_LINE_ORDER: true;/  C_LINE_ORDER: false;/' model/messages.m > build/model/c_order.m
   rumur --threads 1 --deadlock-detection stuck build/model/c_order.m --output build/model/c_order.c
   cc -O2 -mcx16 -o build/model/c_order build/model/c_order.c -lpthread
   build/model/c_order

With one thread the traces come out short, as in the step lists above.

Decisions for the specification
-------------------------------

The models needed the rules below, and the specification must state each
one.

#. The grant ack on E is transferred in the cycle that D is accepted. The
   home therefore sees E before any C message of that ownership, and a
   tracker id can be used for a new acquire as soon as its grant is accepted
   (counterexamples M1 and M2).
#. The home accepts WB_DIRTY or EVICT_CLEAN from the unit in any state in
   which it records the unit as owner, including while a recall of that line
   is outstanding. It then waits for the recall ack, which will be
   RACK_NOTHELD.
#. The home serves one transaction per line at a time. An acquire for a line
   that the home still records as owned by the unit waits at the head of A
   until the release arrives on C. This cannot deadlock because C never waits
   for A, B or D.
#. The grant-first-op rule covers the unit's own evictions as well as
   recalls (counterexample M3). A line granted to a head that is held by its
   ordered predecessor can be evicted or recalled at once, and the head
   acquires it again.
#. RETRY flits for one requester leave the unit in the order ingress decided
   them, and the fabric keeps that order to the requester. A credit grant sent
   as its own RSP_CREDIT flit may overtake a RETRY. A requester that holds a
   credit but knows of no retried request keeps the credit until the RETRY
   arrives, and it always resends its oldest retried request first
   (counterexample M6).
#. Home-write notices are accepted in every state of the line, including
   while the unit holds it, because a notice sent before a grant can arrive
   after it (B and D are independent).
#. The home never has two recalls of one line outstanding, so a not-held
   ack needs at most one queue entry per line. The model gives every line its
   own entry and never holds B. A shared not-held queue that fills up, where
   B may be held, is not modelled.
#. Forwarding into EX and F1 comes only from the op in WB, which holds the
   EX output of an integer op or the F4 output of an FP op. The source is
   chosen by tag as the youngest older op of the same line. Together with
   the RD bypass this is enough, because under the issue rules that op is
   always in WB at the consumer's EX or F1, in WB at its RD, or already
   written back.
#. An integer or FP op issues at least four cycles after the youngest
   in-flight FP op of its line. Its RD then meets the producer's F4 and its
   EX or F1 meets the producer's WB. This is how we read "waits until the FP
   result reaches F4". A gap of three loses the update (counterexample P3).
   The rule holds whatever bytes the two ops touch. Ops on one line then
   reach WB in issue order, which the whole-line fetch data and the
   whole-line forwarding both need (counterexample P8).
#. When an integer op could issue but for its WB slot, no FP op issues in
   that cycle. The integer op then issues within three cycles however many
   FP ops wait behind it (counterexample P9).
#. IS holds an ordered op while its depth is not greater than the number of
   cycles left before the youngest in-flight ordered op writes back.
#. The busy bit of a slot is a register that includes an op issued in the
   previous cycle (counterexample P6). A recall stops issue to the slot from
   the next cycle. The home interface accepts the release read only for a
   stopped slot whose busy bit is clear, and the read blocks issue to its
   bank in the cycle it is accepted (counterexample P7).
#. A grant fills its slot only in a cycle with no writeback to that bank.
#. The accumulate manager takes the stop from a register of its own, so it
   acts on a stop from the cycle after the slot is stopped. Its pick
   registers each request and grants it in the next cycle, and the grant
   drops a request made without the stop once the stop is seen. The release
   read waits while the line is in accumulate mode or a request of the
   trackers waits (counterexample P11). A drain, including that of a victim,
   is asked for only when no add of its line is in RD, and its grant is
   dropped when one is. The manager's holds are registered from the state
   before its action, and a victim is drained only once its line is held.
   With the pick registered, the model fails on these last rules only with
   a second rule switched off (counterexamples P12 and P13).
