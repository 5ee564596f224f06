=======================================
Flufftail-AMO Interface Specification
=======================================

Flufftail-AMO executes atomics, barriers and address monitors at one home
slice of a coherent mesh. Requesters send requests over the fabric port. For
every atomic the unit first takes unique ownership of the target line from
the home over the home port, then executes the operation on its own copy of
the line, answers the requester and gives the line back when the home
recalls it or when the unit needs the room. Every response to an operation
on a line carries a commit sequence number, so that the history of each line
can be replayed exactly.

This document says what is seen at the ports and registers. A reference
model and its tests can be written from it alone. Names of types, fields and
constants are those of the package ``fl_pkg``.

The block has 64 trackers, a 32-line atomic buffer, 256 barriers and 1,024
monitors. It runs on one clock (``clk_i``, the fabric clock, 400 MHz
target) with one active-low reset (``rst_ni``).

Variants
========

There are two builds of the same top module ``fl_amo`` with the same ports.
The parameter ``HAS_FP`` selects them.

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - Variant
     - ``HAS_FP``
     - Content
   * - F
     - 1
     - Everything in this document.
   * - I
     - 0
     - No FP datapath and no accumulate mode. FP opcodes and requests with
       ``acc`` set get ST_ERR_UNSUPPORTED. FTZ, DRAIN_FLAGS and STICKY read 0.
       DRAIN is refused in the same way.

Ports
=====

Every input is sampled on the rising edge of ``clk_i``. Fabric channels use
link credits and home channels use valid and ready.

.. list-table::
   :header-rows: 1
   :widths: 25 8 17 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Fabric clock
   * - ``rst_ni``
     - in
     - 1
     - Active-low reset, asserted asynchronously
   * - ``fab_req_valid_i``
     - in
     - 1
     - REQ flit present
   * - ``fab_req_flit_i``
     - in
     - ``req_flit_t``
     - Request header
   * - ``fab_req_credit_o``
     - out
     - 1
     - One REQ credit returned per cycle asserted
   * - ``fab_dat_valid_i``
     - in
     - 1
     - DAT in flit present
   * - ``fab_dat_flit_i``
     - in
     - ``dat_flit_t``
     - Operand beat
   * - ``fab_dat_credit_o``
     - out
     - 1
     - One DAT in credit returned per cycle asserted
   * - ``fab_rsp_valid_o``
     - out
     - 1
     - RSP flit present
   * - ``fab_rsp_flit_o``
     - out
     - ``rsp_flit_t``
     - Response, retry or credit grant
   * - ``fab_rsp_credit_i``
     - in
     - 1
     - One RSP credit given to the unit per cycle asserted
   * - ``fab_dato_valid_o``
     - out
     - 1
     - DAT out flit present
   * - ``fab_dato_flit_o``
     - out
     - ``dato_flit_t``
     - Fetch data beat
   * - ``fab_dato_credit_i``
     - in
     - 1
     - One DAT out credit per cycle asserted
   * - ``fab_snp_valid_o``
     - out
     - 1
     - SNP flit present
   * - ``fab_snp_flit_o``
     - out
     - ``snp_flit_t``
     - Wake
   * - ``fab_snp_credit_i``
     - in
     - 1
     - One SNP credit per cycle asserted
   * - ``home_a_valid_o``, ``home_a_o``, ``home_a_ready_i``
     - out
     - ``home_a_t``
     - Acquire unique
   * - ``home_b_valid_i``, ``home_b_i``, ``home_b_ready_o``
     - in
     - ``home_b_t``
     - Recall or home-write notice
   * - ``home_c_valid_o``, ``home_c_o``, ``home_c_ready_i``
     - out
     - ``home_c_t``
     - Writeback, clean eviction or recall acknowledge
   * - ``home_d_valid_i``, ``home_d_i``, ``home_d_ready_o``
     - in
     - ``home_d_t``
     - Grant or grant error
   * - ``home_e_valid_o``, ``home_e_o``, ``home_e_ready_i``
     - out
     - ``home_e_t``
     - Grant acknowledge
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``apb_paddr_i``
     - in
     - 12
     - Byte address
   * - ``apb_pwdata_i``, ``apb_pstrb_i``, ``apb_pprot_i``
     - in
     - 32, 4, 3
     - Write data, strobes, protection (ignored)
   * - ``apb_prdata_o``, ``apb_pready_o``, ``apb_pslverr_o``
     - out
     - 32, 1, 1
     - Read data, ready, error
   * - ``irq_o``
     - out
     - 1
     - Error interrupt, registered

Data layout
-----------

Lines are 64 bytes and little-endian. Byte *i* of a line is bits
``[8i+7:8i]`` of a 512-bit line value, and a scalar of *s* bytes at offset
*o* has byte *o* as its least significant byte. A 256-bit beat carries line
bytes 0 to 31 (beat 0) or 32 to 63 (beat 1) in the same way. Poison is kept
per 64-bit chunk. Bit *k* of a beat's poison covers beat bytes ``8k`` to
``8k+7``, and bit *k* of a line's poison covers line bytes ``8k`` to
``8k+7``.

Fabric port
===========

Link credits
------------

Each fabric channel carries one flit per cycle at most. A sender may send a
flit only while it holds a credit for that channel, and it spends one credit
per flit.

On REQ and DAT in, the unit is the receiver. After reset it pulses
``fab_req_credit_o`` REQ_CREDITS (8) times and ``fab_dat_credit_o``
DAT_CREDITS (16) times, one pulse per cycle, starting in the first cycle
after reset. From then on it returns one credit per entry it frees. The unit
never drops a flit for which it gave a credit.

On RSP, DAT out and SNP, the unit is the sender. Its credit counters are 0
after reset. The fabric returns credits by pulsing ``fab_rsp_credit_i``,
``fab_dato_credit_i`` and ``fab_snp_credit_i``. It may pulse in the first
cycle after reset and must never leave the unit holding more than 63 credits
on one channel. The three output channels are independent, so a response
and its data beats can leave in different cycles.

REQ flit
--------

.. list-table:: ``req_flit_t``, 180 bits
   :header-rows: 1
   :widths: 14 12 74

   * - Field
     - Bits
     - Meaning
   * - ``opcode``
     - [179:175]
     - ``opcode_e``, see Opcodes
   * - ``fetch``
     - [174]
     - 1 for the fetch form (returns the old value), 0 for the store form
   * - ``vec``
     - [173]
     - 1 for a lane-wise whole-line operation under ``mask``
   * - ``size``
     - [172:170]
     - ``size_e``, log2 of the scalar size in bytes, or of the element size
       when ``vec`` is 1
   * - ``fmt``
     - [169:168]
     - ``fp_fmt_e``: 0 FP64, 1 FP32, 2 FP16, 3 BF16
   * - ``rm``
     - [167:165]
     - ``round_mode_e``: 0 RNE, 1 RTZ, 2 RDN, 3 RUP, 4 RMM
   * - ``acc``
     - [164]
     - Accumulate mode (FADD store form only)
   * - ``ordered``
     - [163]
     - Request belongs to the requester's ordered stream
   * - ``credit``
     - [162]
     - Resend of a retried request, using a granted credit
   * - ``rid``
     - [161:154]
     - Requester, 0 to 255
   * - ``txn``
     - [153:144]
     - Transaction id, returned in the response and logged in ERR_INFO.
       Nothing else depends on it, so requests in flight may share one.
   * - ``addr``
     - [143:96]
     - Byte address. The line is ``addr[47:6]`` and the offset ``addr[5:0]``
   * - ``mask``
     - [95:32]
     - Byte mask over the line, used when ``vec`` is 1
   * - ``arg``
     - [31:0]
     - Argument of barrier requests

Fields that an opcode does not use are ignored, apart from ``acc``, which is
refused on anything but an FADD store form (see Errors). In particular
``fmt`` and ``rm`` are ignored for integer operations, ``mask`` for scalar
operations, and ``fetch`` for READ, DRAIN, barrier and monitor requests.

DAT in flit
-----------

.. list-table:: ``dat_flit_t``, 260 bits
   :header-rows: 1
   :widths: 14 12 74

   * - Field
     - Bits
     - Meaning
   * - ``data``
     - [259:4]
     - Operand beat
   * - ``poison``
     - [3:0]
     - Poison, one bit per 64-bit chunk of the beat

A request header is followed by ``req_beats()`` operand beats. READ, DRAIN,
barrier and monitor requests have none. Every other opcode, including one
that will be refused, has one beat with ``vec`` 0 and two with ``vec`` 1.
Beats belong to headers in header order. A beat may arrive before, with or
after its header. Beats are consumed even when the request is retried or
refused.

RSP flit
--------

.. list-table:: ``rsp_flit_t``, 103 bits
   :header-rows: 1
   :widths: 14 12 74

   * - Field
     - Bits
     - Meaning
   * - ``kind``
     - [102:101]
     - ``rsp_kind_e``: 0 COMP, 1 RETRY, 2 CREDIT
   * - ``rid``
     - [100:93]
     - Destination requester
   * - ``txn``
     - [92:83]
     - Transaction id of the request (0 for CREDIT)
   * - ``status``
     - [82:80]
     - ``status_e``, see Statuses
   * - ``flags``
     - [79:75]
     - FP flags: [4] invalid, [3] divide by zero, [2] overflow, [1] underflow,
       [0] inexact
   * - ``epoch``
     - [74:51]
     - Commit sequence number, ownership epoch
   * - ``cidx``
     - [50:35]
     - Commit sequence number, commit index
   * - ``beats``
     - [34:33]
     - Number of DAT out beats that belong to this response (0 to 2)
   * - ``credit_grant``
     - [32]
     - This flit also grants one retry credit to ``rid``
   * - ``sync_info``
     - [31:0]
     - Barrier outcome (``bar_info_t``) for barrier responses, else 0

A RETRY flit has status ST_OK, beats 0, flags 0, ``sync_info`` 0 and a zero
commit sequence number. A CREDIT flit has txn 0, ``credit_grant`` 1 and
every other field 0 apart from ``kind`` and ``rid``.

.. list-table:: ``bar_info_t`` in ``sync_info``
   :header-rows: 1
   :widths: 14 12 74

   * - Field
     - Bits
     - Meaning
   * - ``generation``
     - [31:16]
     - Barrier generation, see Barriers
   * - ``arrival``
     - [15:5]
     - Arrival index within the generation, from 0
   * - ``timed_out``
     - [4]
     - The generation named in a BAR_STALE or BAR_INIT response timed out
   * - ``reserved``
     - [3:0]
     - 0

DAT out flit
------------

.. list-table:: ``dato_flit_t``, 269 bits
   :header-rows: 1
   :widths: 14 12 74

   * - Field
     - Bits
     - Meaning
   * - ``rid``
     - [268:261]
     - Destination requester
   * - ``data``
     - [260:5]
     - Fetch data beat
   * - ``poison``
     - [4:1]
     - Poison, one bit per 64-bit chunk of the beat
   * - ``last``
     - [0]
     - Final beat of its response

DAT out beats leave in the order of the RSP flits that own them. The beats
of one response may leave before, with or after its RSP flit, but no beat of
a later response leaves before the last beat of an earlier one.

SNP flit
--------

.. list-table:: ``snp_flit_t``, 325 bits
   :header-rows: 1
   :widths: 14 12 74

   * - Field
     - Bits
     - Meaning
   * - ``kind``
     - [324:323]
     - ``wake_kind_e``: 0 monitor, 1 barrier, 2 broadcast
   * - ``line``
     - [322:281]
     - Line of a monitor or broadcast wake, else 0
   * - ``barrier``
     - [280:273]
     - Barrier id of a barrier wake, else 0
   * - ``generation``
     - [272:257]
     - Generation that closed, for a barrier wake
   * - ``timed_out``
     - [256]
     - The barrier generation timed out (1) or completed (0)
   * - ``targets``
     - [255:0]
     - Requesters to wake, one bit per requester id. The fabric performs
       the multicast.

Requests
========

Opcodes
-------

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Opcode
     - Value
     - New value of each target element (``old`` is the line, ``op`` the
       operand)
   * - OP_ADD
     - 0
     - ``old + op``, modulo the element size
   * - OP_CLR
     - 1
     - ``old & ~op``
   * - OP_XOR
     - 2
     - ``old ^ op``
   * - OP_SET
     - 3
     - ``old | op``
   * - OP_SMIN, OP_SMAX
     - 4, 5
     - Signed minimum or maximum
   * - OP_UMIN, OP_UMAX
     - 6, 7
     - Unsigned minimum or maximum
   * - OP_SWAP
     - 8
     - ``op``
   * - OP_CAS
     - 9
     - Swap value if ``old`` equals the compare value, else unchanged
   * - OP_FADD
     - 16
     - ``old + op`` rounded in ``rm``
   * - OP_FMIN, OP_FMAX
     - 17, 18
     - IEEE 754-2019 minimum, maximum
   * - OP_FMINNUM, OP_FMAXNUM
     - 19, 20
     - IEEE 754-2019 minimumNumber, maximumNumber
   * - OP_READ
     - 24
     - Unchanged, returns 1 to 64 bytes
   * - OP_DRAIN
     - 25
     - Ends accumulate mode on the line
   * - OP_BAR_INIT, OP_BAR_ARRIVE
     - 28, 29
     - Barrier requests, no line
   * - OP_MON_ARM, OP_MON_DISARM
     - 30, 31
     - Monitor requests on a line, no line data

Every opcode value not in the table is refused with ST_ERR_UNSUPPORTED.

Sizes, alignment and masks
--------------------------

A scalar operation (``vec`` 0) acts on one naturally aligned value of
``2^size`` bytes at ``addr``. A lane-wise operation (``vec`` 1) acts on the
whole line at ``addr[47:6]``, element by element, on every element whose
bytes are set in ``mask``. Its ``addr[5:0]`` must be 0 and each element must
be wholly in or wholly out of the mask.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Requests
     - Legal shapes
   * - Integer, scalar
     - SZ_1 to SZ_16, ``addr`` aligned to the size
   * - Integer, lane-wise
     - Element size SZ_1 to SZ_16, mask nonzero and uniform within each
       element. OP_CAS is scalar only.
   * - FP, scalar or lane-wise
     - Size equal to the format (SZ_8 for FP64, SZ_4 for FP32, SZ_2 for FP16
       and BF16), otherwise as for integers, ``rm`` 0 to 4
   * - FP accumulate (``acc`` 1)
     - OP_FADD store form, format FP32, FP16 or BF16, otherwise as for FP
   * - READ
     - Scalar, SZ_1 to SZ_64, ``addr`` aligned to the size
   * - DRAIN
     - Names the line ``addr[47:6]``. ``size``, ``vec``, ``mask`` and the
       offset are ignored.
   * - Barrier
     - ``arg`` as in Barriers. ``addr`` is ignored.
   * - Monitor
     - Names the line ``addr[47:6]``. ``arg`` and the offset are ignored.

For example, a lane-wise FP16 add to bytes 8 to 15 only uses ``size`` SZ_2,
``fmt`` FP16, ``addr[5:0]`` 0 and ``mask`` 0x0000_0000_0000_FF00. A mask
of 0x0000_0000_0000_0700 on the same request is refused because element 5
would be half in the mask.

Operand beats
-------------

A scalar operand is placed low in beat 0 (beat bytes 0 to ``2^size - 1``),
whatever its offset in the line. Compare-and-swap puts the compare value
there and the swap value at beat bytes 16 to ``16 + 2^size - 1``, so a
16-byte compare-and-swap uses the whole beat. Other bytes of the beat are
ignored. A lane-wise operand is a line image, beat 0 with line bytes 0 to 31
and beat 1 with bytes 32 to 63. Bytes outside the mask are ignored.

Fetch data
----------

Fetch forms return the value the target held before the operation. A
compare-and-swap returns it whether or not the swap happened.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Response to
     - Beats
     - Content
   * - Scalar fetch, READ of 1 to 32 bytes
     - 1
     - The value low-aligned in the beat, other bytes 0
   * - Lane-wise fetch, READ of 64 bytes
     - 2
     - The whole old line, bytes outside the mask included
   * - Store forms, DRAIN, barrier and monitor requests
     - 0
     -
   * - Any error status
     - 0
     - Except ST_ERR_POISON from a poisoned line on a fetch form or READ,
       which returns its beats as above

The poison bit of a returned chunk is set when any byte in it came from a
poisoned chunk of the line.

Statuses
--------

Every request gets exactly one COMP flit, or exactly one RETRY flit if it
was retried. A retried request is not executed.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Status
     - Value
     - Meaning
   * - ST_OK
     - 0
     - Done
   * - ST_CAS_FAIL
     - 1
     - The compare failed. The line is unchanged and a commit index is
       still taken.
   * - ST_ERR_UNSUPPORTED
     - 2
     - Refused, nothing executed
   * - ST_ERR_POISON
     - 3
     - A poisoned operand beat, or the target overlaps a poisoned chunk of
       the line
   * - ST_ERR_HOME
     - 4
     - The home answered the line's acquire with a grant error
   * - ST_BAR_STALE
     - 5
     - BAR_ARRIVE named a generation that is not the current one

Commit sequence number
======================

A response to a request that executed on a line carries the pair
(``epoch``, ``cidx``). Sorting one line's responses by this pair gives the
order in which its operations took effect.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Part
     - Width
     - Rule
   * - ``epoch``
     - 24
     - A counter over the whole unit, 0 after reset, incremented for every
       grant accepted on D (not for grant errors). The granted line takes the
       new value, so the first grant after reset has epoch 1.
   * - ``cidx``
     - 16
     - Counts operations on the line since its grant. The first one after
       a grant gets 0.

Each of these takes the next ``cidx`` of its line: atomics of either form,
CAS failures, READ, DRAIN, accumulate adds, requests answered ST_ERR_POISON
because of a poisoned line, and every accumulate drain, whatever caused it.
A drain has no response of its own, so a missing index marks the point where
an accumulate line was combined and rounded. Responses that never reached a
line (ingress errors, RETRY, CREDIT, ST_ERR_HOME, barrier and monitor
requests) carry (0, 0).

The epoch counts from 1 and skips 0 when it wraps (after 0xFFFFFF comes 1),
so epoch 0 always means the request never reached a line. ``cidx`` wraps
modulo 2^16. The testbench can unwrap ``cidx`` because far fewer than 2^15
operations of one line are in flight at once. Because the responses of one
line leave RSP in commit order, a consumer unwraps the epoch in arrival
order, like ``cidx``.

For example, line L is granted with epoch 7. Two adds commit as (7, 0) and
(7, 1), a READ as (7, 2), an accumulate add opens accumulate mode as (7, 3),
and an integer add arrives next. The line is drained first, which takes
(7, 4), and the add commits as (7, 5). The line is then recalled. Its next
grant gets some later epoch, say 12, and counting starts again at (12, 0).
The data released on C is the grant data with (7, 0) to (7, 5) applied in
order.

Ordering
========

A request is accepted when ingress gives it a tracker. Ingress decides a
request only when its header and all of its operand beats are in, because
the checks need the poison bits and the operand (Retry and credit grants,
rules 1 to 3), and a request that fails them is never accepted. Until then
the header waits at the head of the REQ queue. A request with no header
ahead of it and a tracker available is accepted two cycles after the later
of its header and its last operand beat arrives on the fabric port. For
example, a lane-wise add whose header arrives at cycle 10 and whose beats
arrive at cycles 11 and 14 is accepted at cycle 16. Requests are accepted in
the order their headers arrived on REQ, and a resent request takes its place
at the time of its resend.

Requests to one line take effect in acceptance order, each seeing the result
of the one before. This holds whatever their requesters, forms and ordered
bits are. Barrier and monitor requests are not line requests in this sense.
They never wait for a line, and only the ordered stream orders them against
other requests.

Requests of one requester that carry ``ordered`` form its ordered stream.
They commit in acceptance order whatever lines they target. A barrier or
monitor request in the stream is applied only after every earlier request of
the stream has committed, and later requests of the stream take effect only
after it was applied. Requests without ``ordered`` have no order among
themselves or against the stream, apart from the same-line rule.

Responses from the execute pipeline leave RSP in WB order, which for one line
and for one ordered stream is commit order. Barrier and monitor requests are
answered from the pipeline too. Responses made at ingress (refusals, poisoned
operands and RETRY) leave in the order ingress decided them, so a requester
sees its RETRY flits in the order of its requests. They and CREDIT flits can
leave between pipeline responses at any point.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Meeting
     - Outcome
   * - Two requests to the same line
     - Acceptance order. The later one sees the effect of the earlier one.
   * - Ordered requests of one requester on different lines
     - Acceptance order of commits, even when an FP op comes before an
       integer op
   * - Unordered requests of different lines
     - Order free
   * - A request and a recall of its line
     - Requests that issued before the recall stopped issue commit in the
       current epoch and their results are in the released data. Later ones
       commit in a later epoch after a new grant.
   * - The first request after a grant and a recall or eviction of that line
     - If it can issue within 8 cycles of the recall, it commits in that
       epoch (see the grant-first-op rule)
   * - A grant error and a request for that line
     - Requests accepted before the D transfer get ST_ERR_HOME, and those
       accepted in its cycle or later start a new acquire. Acceptance comes
       two cycles after the later of the header and the last operand beat at
       the earliest, so a request whose later flit arrives less than three
       cycles before D always starts a new acquire. A scalar request whose
       header arrives five cycles before D and whose beat arrives one cycle
       before starts a new acquire. With its beat three cycles before D and
       no wait at ingress, it gets ST_ERR_HOME.
   * - Two barrier requests to one barrier
     - Applied one at a time in an order that is free, each seeing the other
       complete or not at all
   * - A last arrival and the timeout of the same generation
     - Whichever reaches the barrier entry first decides, see Barriers
   * - Two monitor requests to one set
     - Applied one at a time in the order they enter the monitor queue,
       which is acceptance order within one ordered stream and free
       otherwise
   * - MON_ARM and an atomic or home write to the watched line
     - A wake is certain no later than the lookup of the first atomic
       whose header arrives after the ARM's response left RSP, or of the
       first notice transferred on B after it. One ARM gives one wake,
       which an earlier atomic or notice can send instead (see Monitors).
   * - A wake and a MON_DISARM of the same entry
     - Free. A wake that was already looked up is still sent.
   * - MON_ARM and an earlier MON_DISARM of the same requester and line
     - Applied in either order unless both are in the requester's ordered
       stream. If the DISARM is still unanswered when the ARM's header
       arrives, it may be applied after the ARM and remove its entry, so no
       wake is certain for that ARM. For example, an ordered DISARM held
       behind an atomic of its stream lets a later unordered ARM pass it.
   * - A recall and a release of the same line
     - A queued eviction becomes the recall acknowledge. One already valid
       on C is followed by RACK_NOTHELD.
   * - A recall and an acquire of the same line
     - Cannot meet. The home recalls only after E, and the unit sends no A
       for a line it owns or is releasing.
   * - MON_ARM and the grant of the watched line
     - As for any ARM, the wake guarantee above holds
   * - Retried requesters waiting for credits
     - Grants in first-come order, see Retry
   * - A register write and operations in flight
     - A change of FTZ takes effect at a point that is free for operations
       in flight. Change it only while the unit is idle.
   * - A register clear and a new event in the same cycle
     - The event wins. A sticky or drain flag set in the cycle of its
       clear stays set, and an error reported in the cycle ERR_STATUS is
       cleared is captured as the first error with ERR_COUNT 1.

Retry and credit grants
=======================

Ingress keeps these counters for each requester R, each RETRY_CNT_W (8) bits
wide.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Counter
     - Meaning
   * - ``owed[R]``
     - Credits R has been promised by a RETRY and not yet granted
   * - ``unsent[R]``
     - Retried requests of R not yet resent
   * - ``granted[R]``
     - Credits granted and not yet used, equal to ``unsent[R] - owed[R]``

A tracker is available to a newcomer when the free count exceeds the number
of trackers reserved for granted credits. The header at the head of the REQ
queue is decided by the first of these rules that matches.

1. A request that fails a format check is refused with ST_ERR_UNSUPPORTED
   (ERRC_UNSUPPORTED).
2. A request with ``credit`` 1 from a requester with ``granted[R]`` 0 is
   refused with ST_ERR_UNSUPPORTED (ERRC_CREDIT).
3. A request with a poisoned operand beat is answered ST_ERR_POISON.
4. A request with ``credit`` 1 takes a reserved tracker at once and is never
   retried.
5. An ordered request with ``credit`` 0 from a requester whose
   ``unsent[R]`` is nonzero gets RETRY at once.
6. A request with ``credit`` 0 while any requester is owed a credit takes
   no tracker. It is held as under rule 7 and takes a tracker once no
   credit is owed, or gets RETRY when the hold window ends first.
7. Otherwise the request takes an available tracker. If none is available,
   it is held at the head of the queue for up to the hold window (CTRL),
   and the headers behind it wait too. If a tracker becomes available in
   time it is taken, otherwise the request gets RETRY.

A request with ``credit`` 1 from a requester with a granted credit uses that
credit up under rules 1, 3 and 4 alike, so ``unsent[R]`` and the reserved
count drop by one even when the resend is refused. This keeps a refused
resend from holding a tracker for ever. Under rule 2 no counter changes. A
RETRY increments ``owed[R]`` and ``unsent[R]``, and R joins the tail of the
owed queue if it was not in it.


In every cycle in which the owed queue is not empty and a free unreserved
tracker exists, ingress grants one credit to the requester at the head of the
queue. This happens whether or not a tracker has just freed. The grant
decrements ``owed[R]``, reserves a tracker, and sends R to the tail of the
queue if it is still owed. Requesters are therefore served in the order they
first got RETRY, one credit per turn, and a requester owed several credits
goes round again behind the others. At most one grant is made per cycle. A
held request with ``credit`` 0 can take a tracker only from the cycle after
the owed queue has emptied, so a grant and a newcomer never compete for the
last free tracker. Grants wait for RSP in a short queue, and while three
grants are waiting no new grant is made, so a tracker can stay free while RSP
credits are withheld.

A grant leaves on RSP as the ``credit_grant`` bit of a COMP or RETRY flit to
the same requester when one is leaving, and otherwise as a CREDIT flit of its
own. A grant is never carried on a flit to another requester. Grants leave in
the order they were made, and a grant to R may leave before the RETRY flit
that caused it. RETRY flits leave in the order ingress decided them, which
the resend rule below depends on.

A requester must resend its retried requests in their original order, each
with ``credit`` 1, and may use a granted credit only for a retried request.
A requester that holds a credit but has not yet seen a RETRY keeps the credit
until the RETRY arrives. It must never have more than 255 retried requests
outstanding. The fabric must deliver RSP flits to each requester in the order
the unit sent them.


For example, with all trackers busy, requester 5 sends ordered r1 and gets
RETRY after the hold window. Requester 9 then sends a request, which is held
because 5 is owed. When a tracker frees, it is reserved for 5 by a grant, and
9's request takes the next one that frees within its window. If 5 sends
ordered r2 before it resends r1, r2 gets RETRY at once, so r1 and r2 keep
their order when both are resent.

Because a newcomer waits at the head instead of being retried at once, the
unit leaves retry as soon as the owed credits are granted.

Floating point
==============

FP atomics act on FP64, FP32, FP16 and BF16 elements in the five rounding
modes of ``rm``. Each result is correctly rounded, subnormal inputs and
results are handled in full, and the five flags are exact. OP_FMIN, OP_FMAX
and the Number forms ignore ``rm`` and can raise only invalid.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Result
   * - Any NaN result
     - The canonical NaN of the format, positive with only the top fraction
       bit set: FP64 0x7FF8_0000_0000_0000, FP32 0x7FC0_0000, FP16 0x7E00,
       BF16 0x7FC0. Payloads never propagate.
   * - A signaling NaN input to any FP operation
     - Raises invalid
   * - OP_FMIN, OP_FMAX with a NaN input
     - Canonical NaN
   * - OP_FMINNUM, OP_FMAXNUM with one NaN input
     - The other input, even when the NaN is signaling
   * - OP_FMINNUM, OP_FMAXNUM with two NaN inputs
     - Canonical NaN
   * - Minimum and maximum of +0 and -0
     - -0 is below +0 for all four operations
   * - ``x + (-x)`` for finite x, and ``(+0) + (-0)``
     - +0, except -0 under RDN
   * - Tiny results
     - Tininess is detected after rounding, that is, when the result rounded
       to the format's precision with an unbounded exponent is below the
       smallest normal magnitude. Underflow is raised for a tiny inexact
       result. For example, FP64 0x380F_FFFF_E800_0000 narrowed to FP32 under
       RNE gives 0x0080_0000 with underflow and inexact, and +0 with FTZ.
   * - Divide by zero
     - Never raised

Note that an add of two values of one format whose result is tiny is always
exact, so a direct FADD never raises underflow unless flush-to-zero is on.
The same holds for the final rounding of accumulate mode.

Flush-to-zero
-------------

FTZ has one bit per format and all four are 0 after reset. When the bit of a
format is set, every subnormal input of that format (line value or operand)
is read as a zero of the same sign without raising a flag, and every nonzero
result that is tiny after rounding is replaced by a zero of the same sign and
raises underflow and inexact. With FTZ set a minimum can therefore return
-0 where the line held a negative subnormal.

Flags
-----

The flags of a lane-wise operation are the OR over its target elements. A
fetch form returns them in ``flags``. A store form returns 0 in ``flags`` and
ORs them into the sticky flags of its requester (register STICKY). STICKY
holds a store form's flags from the cycle its response is valid on RSP. A
request that ends with an error status raises no flag.

Reference arithmetic
--------------------

FP16, FP32 and FP64 results and flags are compared bit for bit with the PyPI
package softfloatpy (version 1.2.3.post1, a binding of Berkeley SoftFloat 3e).
We installed it with ``pip install softfloatpy`` into a Python 3.11 venv and
ran these probes with tininess and rounding at their defaults unless noted.

.. list-table::
   :header-rows: 1
   :widths: 52 28 20

   * - Operation
     - Result
     - Flags
   * - ``f32_add`` of sNaN 0x7F80_0001 and 1.0
     - 0x7FC0_0000
     - invalid
   * - ``f32_add`` of qNaN 0xFFC1_2345 and 1.0
     - 0x7FC0_0000
     - none
   * - ``f32_add`` of qNaN 0x7FC0_0001 and sNaN 0x7F80_0002
     - 0x7FC0_0000
     - invalid
   * - ``f16_add`` of sNaN 0x7C01 and 1.0
     - 0x7E00
     - invalid
   * - ``f64_add`` of +inf and -inf
     - 0x7FF8_0000_0000_0000
     - invalid
   * - ``f32_to_bf16`` of sNaN 0x7F80_0001
     - 0x7FC0
     - invalid
   * - ``f32_add`` of 1.0 and -1.0 under RDN
     - 0x8000_0000
     - none
   * - ``f32_add`` of 0x0080_0000 and 0x8000_0001
     - 0x007F_FFFF
     - none
   * - ``f64_to_f32`` of 0x380F_FFFF_FFFF_FFFF (tiny before rounding only)
     - 0x0080_0000
     - inexact
   * - The same with ``set_tininess_mode(BEFORE_ROUNDING)``
     - 0x0080_0000
     - underflow, inexact
   * - ``f32_to_f16`` of 0x387F_F000
     - 0x0400
     - inexact
   * - The same before rounding
     - 0x0400
     - underflow, inexact

So the package was built with the RISC-V specialization of SoftFloat. The
default NaN is the positive canonical NaN above and NaN payloads are never
propagated, which is what this unit does. ``get_tininess_mode()`` returns
AFTER_ROUNDING by default, and ``set_tininess_mode()`` can change it. A model
must keep the default. ``f32_to_bf16`` honours the rounding mode and handles
subnormals.

The package has no minimum or maximum and no BF16 arithmetic, so the model
implements the four min and max operations itself, does not flush (SoftFloat
has no flush-to-zero), and checks BF16 against exact rational arithmetic. The
final rounding of accumulate mode cannot be done as a wide add followed by a
conversion, because the two roundings differ. For example, FP64 partials
1 + 2^-24 and 2^-200 added in FP128 give exactly the FP32 midpoint
1 + 2^-24, and the conversion then rounds to 1.0 (0x3F80_0000) where the
correct result is 0x3F80_0001. Adding in FP128 toward zero, setting the
lowest bit when inexact is raised (rounding to odd), and then converting in
the line's rounding mode gave 0x3F80_0001. Rounding to odd with at least two
spare bits is known to give the correctly rounded result in every mode, and
the same method serves FP16 storage with FP64 in place of FP128.

Accumulate mode
===============

An accumulate line holds FP16 and BF16 elements as FP32 and FP32 elements as
FP64. It keeps four partial sums P0 to P3 and combines them in a fixed order,
so its result depends only on the order of the adds, which the commit
sequence numbers record.

Opening and adding
------------------

An OP_FADD store form with ``acc`` 1 opens accumulate mode on its line with
the request's format and rounding mode. Each partial has a valid bit per
element and the line has a touched bit per element. At opening, P0 is set to
the whole line widened exactly and is valid in every element, P1 to P3 are
empty, and no element is touched. The FTZ bit of the storage format is read
at opening and kept until the line leaves accumulate mode, so a later write
to FTZ does not change lines that are already open.

The accumulate adds that execute on the line since it opened are numbered
n = 0, 1, 2 and so on in commit order. Add n goes to partial ``n mod 4``.
For each target element, the widened operand is added to the partial's
element when that element is valid, or stored there and marked valid when it
is empty, and the element is marked touched. Partial adds round to nearest
even in the wide format and never flush. Their flags go to the requester's
sticky flags. A lane-wise add whose mask covers both 32-byte halves of the
line is one add with one n and one ``cidx``.

An add answered ST_ERR_POISON takes its ``cidx`` but changes no partial,
touches nothing and does not advance n. A line is in accumulate mode only
from its first add that is not answered ST_ERR_POISON, so a line whose adds
were all refused has nothing to drain, and a later operation on it takes no
drain ``cidx``.

Widening changes the format only. It raises no flag and keeps a NaN quiet or
signaling, so a signaling NaN raises invalid when it is first added or
rounded. The FTZ bit of the storage format applies at widening and to the
final rounding.

Combining
---------

For each touched element the unit computes ``(P0 + P1) + (P2 + P3)``. The
two inner adds round to nearest even in the wide format. An empty partial
element is passed through in place of an add, so ``P2 + P3`` with P3 empty is
just P2, and with both empty the outer add is skipped. The outer result is
the exact sum of its two inputs rounded once to the storage format in the
rounding mode recorded at opening. Elements that no add touched are not
written, so bytes outside every mask keep their bits even when they do not
hold FP values. A combine always covers every touched element of the line,
so a READ of a few bytes still returns the flags of the whole combine, which
are the OR over all its adds and roundings.


For example, an FP32 line element holds 1.0. Four accumulate adds of 2^-30
follow, one into each partial. P0 = 1 + 2^-30 and P1, P2, P3 hold 2^-30 each
in FP64. The tree gives (1 + 2^-29) + 2^-29 = 1 + 2^-28, which rounds to 1.0
under RNE (inexact) and to 1 + 2^-23 under RUP. Four direct FP32 adds would
leave 1.0 under RNE and give 1 + 2^-21 under RUP.

What ends accumulate mode
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Event
     - Effect
   * - Accumulate add of the same format and rounding mode
     - Adds into the next partial
   * - READ
     - Combines a snapshot and returns it. The line stays in accumulate
       mode. The combine flags go in the response.
   * - DRAIN
     - Combines, writes the touched elements, leaves accumulate mode. The
       DRAIN's ``cidx`` is the drain's. The combine flags go in the
       response.
   * - Recall or eviction of the line
     - Drains (taking a ``cidx``) before the release
   * - A ninth line opening accumulate mode
     - The least recently used accumulate line is drained and stays owned
       in normal mode
   * - Accumulate add of another format or rounding mode
     - Drains, then the add opens accumulate mode again. An add answered
       ST_ERR_POISON still drains the line, which is then in normal mode.
   * - Any other operation on the line
     - Drains, then the operation takes the next ``cidx``, whatever its
       outcome

A drain caused by an operation takes the ``cidx`` just before that
operation's. A drain before a release takes the last ``cidx`` of the epoch.
A READ snapshot changes neither the partials nor n and takes no ``cidx`` of
its own.

Combine flags that no response carries go to the DRAIN_FLAGS register. This
includes the snapshot flags of a READ answered ST_ERR_POISON. DRAIN on a
line not in accumulate mode takes a ``cidx``, changes nothing and returns
flags 0. DRAIN, like every line operation, first takes ownership of the line.

A READ or DRAIN can be held by egress after its combine. If the line is
recalled or evicted in that time, the recall or eviction completes the
drain: a DRAIN's drain then takes its own ``cidx`` and sends its flags to
DRAIN_FLAGS, and a READ's snapshot is dropped and the line drained as usual.
The request acquires the line again and finds it in normal mode.

The unit has eight accumulate slots. When more than eight lines accumulate
at once they evict each other, and each eviction rounds a line to its storage
format, so results keep the documented order but lose accuracy.

The line that gives up its slot is the least recently used accumulate line
that is not already being drained. Use counts from the opening and from
every add, one answered ST_ERR_POISON included. A line whose recall or
eviction starts within a few cycles of the choice can be taken either way:
either its drain frees the slot, or the next least recently used line is
drained instead and stays owned in normal mode. Both outcomes keep every
result in the documented order.

Barriers
========

The unit holds 256 barriers, each with a participant count, a timeout, a
16-bit generation and the set of requesters that arrived in the current
generation. All generations are 0 and every barrier is uninitialized after
reset.

.. list-table:: ``arg`` of barrier requests
   :header-rows: 1
   :widths: 18 14 68

   * - Request
     - Bits
     - Field
   * - BAR_INIT
     - [7:0]
     - Barrier id
   * -
     - [18:8]
     - Participant count, 1 to 1,024
   * -
     - [31:19]
     - Timeout T in units of 1,024 cycles, 0 for none
   * - BAR_ARRIVE
     - [7:0]
     - Barrier id
   * -
     - [23:8]
     - Expected generation
   * -
     - [31:24]
     - Must be 0, ignored

BAR_INIT sets the participant count and timeout. If the current generation
has arrivals, it is closed as timed out (with its wake) and the generation
advances. The response carries in ``sync_info`` the generation arrivals must
now name, arrival 0, and ``timed_out`` 1 when INIT closed one. An INIT that
closes nothing answers ``timed_out`` 0 and leaves the record of how the
previous generation ended as it was.

BAR_ARRIVE naming the current generation counts the arrival and answers at
once with ST_OK, the generation and the arrival index. A requester may
arrive more than once in a generation. The arrival that reaches the
participant count closes the generation, advances it by one (modulo 2^16)
and sends a barrier wake with ``timed_out`` 0 to every requester that
arrived in it. The response and the wake travel on different channels, so
either can be seen first. An ST_OK response to BAR_ARRIVE has ``timed_out``
0, and an ST_ERR_UNSUPPORTED response has ``sync_info`` 0.

The first arrival of a generation starts its timeout when T is nonzero. A
generation that is still open T x 1,024 cycles after its first arrival was
applied is closed as timed out, no earlier than that and no later than
(T + 2) x 1,024 cycles after the arrival. A wake with ``timed_out`` 1 then
goes to every requester that arrived, and the generation advances as for
completion. The upper limit holds while wakes can leave. When the fabric
withholds SNP credits long enough to fill the unit's wake queue, timeouts are
delayed until wakes flow again, because a generation is closed only when its
wake has room.

The same holds for requests. A BAR_ARRIVE or BAR_INIT that would close a
generation while the wake queue is full waits unanswered until its wake has
room. Every other barrier request is answered at once, however long SNP
credits are withheld. A waiting request keeps its tracker, so while waiting
closes hold every tracker, new requests of any kind get RETRY under the
retry rules until wakes flow again.

BAR_ARRIVE naming any other generation gets ST_BAR_STALE with the current
generation, arrival 0 and ``timed_out`` telling how the generation before the
current one ended.

When the last arrival and the timeout meet, whichever reaches the barrier
entry first decides, and exactly one wake is sent for the generation. If the
timeout wins, the late arrival gets ST_BAR_STALE with ``timed_out`` 1. If the
arrival wins, the next generation has no arrivals and no timeout runs.

Barrier requests wait, without a response, while the barrier store is being
cleared after reset (256 cycles). BAR_ARRIVE to a barrier never initialized
since reset is refused with ST_ERR_UNSUPPORTED.

Monitors
========

The unit holds 1,024 monitors in 256 sets of four. Each entry watches one
line for one requester. A line maps to the set

``set = L[7:0] ^ L[15:8] ^ L[23:16] ^ L[31:24] ^ L[39:32] ^ {6'b0, L[41:40]}``

where L is the line address ``addr[47:6]``.

MON_ARM(L) from requester R enters the monitor queue and is answered ST_OK.
When it reaches the table it takes a free way of the set, or does nothing if
R already watches L. If no way is free, the set's overflow flag is set.
MON_DISARM(L) removes R's entry for L if there is one and is answered ST_OK.

A lookup for line L runs after every operation that commits on L with ST_OK
or ST_CAS_FAIL (atomics, accumulate adds, READ and DRAIN), after every drain
of L that takes a ``cidx`` without a response, and after every home-write
notice for L. It sends one monitor wake with ``line`` L to every requester
that has an entry for L and frees those entries. A lookup that finds its set overflowed
sends a broadcast wake to all 256 requesters and then clears the set's stored
entries and overflow flag.

A set counts as occupied, and its lines as watched, while it has a stored
entry, its overflow flag or an ARM still in the monitor queue. Queued ARMs
are counted apart from stored entries, so clearing an overflowed set leaves
them alone. They are written afterwards and keep the set occupied until
then.


When the monitor queue is full, a lookup that cannot enter it sets a pending
broadcast instead of waiting. One broadcast wake, with ``line`` 0, is then
sent as soon as the queue has room. It clears no entry.

Wakes may be spurious but are never missed. A requester must recheck its
condition after any wake and arm again if it still wants to wait. A DISARM
of the same line that it sent before the ARM can still remove the entry (see
Where requests meet). The wake that the guarantee promises is a monitor wake
for L or a broadcast wake. An earlier atomic or notice whose lookup reaches
the table after the ARM can send that one wake instead, even before the
ARM's response, and so can a lookup of any line of the set while the set is
overflowed. A requester therefore takes any monitor wake for L, or
broadcast, seen after it sent the ARM as its wake. A broadcast sent before
the ARM's header does not count for it. Once a lookup has freed the entry,
later atomics and notices wake nobody for it until R arms again. A wake can
be seen before or after the response of the atomic that caused it. Monitor
and barrier requests never take ownership of a line.


Home port
=========

The home channels are modeled on TileLink-C. The unit holds a line only in
the unique state.

Handshake
---------

A transfer happens on a rising edge where valid and ready are both 1. Valid
must not depend on ready, and once valid is raised the flit must stay
unchanged until it is taken. Ready may depend on valid. E is the one
exception. Its valid is raised only in the cycle of a D transfer, so it
depends on E ready, and it always transfers.

Two readies of the unit also depend on the flit they are offered.
``home_b_ready_o`` depends on B ``kind``, because a notice is taken even
while a recall waits for room. ``home_d_ready_o`` depends on D ``err``,
because a grant error needs no free slot, and on ``home_e_ready_i``. No
other ready of the unit depends on a payload field.

.. list-table:: Home channel fields
   :header-rows: 1
   :widths: 14 26 60

   * - Channel
     - Fields (MSB first)
     - Meaning
   * - A, 48 bits
     - ``line`` [47:6], ``id`` [5:0]
     - Acquire unique. ``id`` is a tracker index.
   * - B, 43 bits
     - ``kind`` [42], ``line`` [41:0]
     - 0 recall, 1 home-write notice
   * - C, 565 bits
     - ``kind`` [564:562], ``line`` [561:520], ``data`` [519:8],
       ``poison`` [7:0]
     - ``home_c_kind_e``: 0 WB_DIRTY, 1 EVICT_CLEAN, 2 RACK_DATA,
       3 RACK_CLEAN, 4 RACK_NOTHELD. Data and poison are meaningful for
       WB_DIRTY and RACK_DATA only.
   * - D, 527 bits
     - ``err`` [526], ``id`` [525:520], ``data`` [519:8], ``poison`` [7:0]
     - Grant (``err`` 0) with the line, or grant error (``err`` 1)
   * - E, 6 bits
     - ``id`` [5:0]
     - Grant acknowledge

Normal operation
----------------

The unit sends A for a line when a request needs it and the line is neither
owned nor being acquired or released. At most one acquire per ``id`` is in
flight, and up to 64 in all. The unit never sends A for a line it owns or
whose release has not yet left on C.

The home answers each A with exactly one D carrying the same ``id``. The unit
accepts a grant only in a cycle where it can write the line into a free line
slot and E is ready, and it raises E valid with the same ``id`` in that same
cycle (combinationally from D valid and E ready). A grant error needs no slot.
It is accepted whenever E is ready, and it also gets its E.
Accepting D never waits for any request to become ready. When no slot is
free, a grant waits on D until an eviction has freed one. The home's E ready
must not depend on D ready or E valid.

Because E transfers in the cycle D is accepted, the home always receives the
grant ack of a line before any C message of that line. An ``id`` can be used
for a new acquire as soon as its D has been accepted. A home that holds E
ready low only delays D.

The unit releases a line on C with WB_DIRTY, which carries data and poison,
when an operation wrote it since the grant, and with EVICT_CLEAN otherwise.
Every atomic that executes writes its line, even when the value stays the
same, apart from a failed compare-and-swap. READ, a request answered
ST_ERR_POISON and an accumulate add do not write it themselves, and an
accumulate line is written when it is drained with any element touched. The
unit may release any owned line whose issued operations have committed at any
time.

The home's obligations are these:

- It sends no recall for a line before it has received the E for that
  line's grant, and it has at most one recall of a line outstanding.
- It accepts C without waiting for anything on A, B or D.
- It serves one transaction per line at a time. It treats each C release or
  recall acknowledge as the end of the unit's ownership. An A for a line the
  home still records as owned by the unit means the release is in flight on
  C, and the A waits at the head of the channel until that release arrives.
  This cannot deadlock because C never waits for A, B or D.
- It accepts WB_DIRTY or EVICT_CLEAN in any state in which it records the
  unit as owner, including while a recall of the line is outstanding. The
  recall is then answered with RACK_NOTHELD.
- It is reset together with the unit.


Recalls
-------

A recall on B stops new issues to its line, lets issued operations commit,
drains the line if it is in accumulate mode, and answers on C with
RACK_DATA (dirty, with data and poison) or RACK_CLEAN. A recall that finds
the line's eviction queued but not yet valid on C turns it into the recall
acknowledge, and the eviction is not sent. An eviction that is already valid
on C stays as it is. A recall for a line the unit does not hold (never
granted, or its release already valid on C) gets RACK_NOTHELD after that
release.

C messages of one line leave in the order they were created, so a
RACK_NOTHELD never overtakes an earlier release of its line. A recall
acknowledge may leave ahead of writebacks and evictions of other lines that
are waiting in the unit, but not ahead of the message already valid on C,
because a message stays valid until it is taken. Writebacks and evictions
fill at most three of the four places of the unit's C queue, so an
acknowledge can always enter the queue while C is held.

A testbench can check this order at the ports with a long stall of C. Take
a stretch of at least RECALL_BOUND consecutive cycles in which
``home_c_ready_i`` is low, and in whose last RECALL_BOUND cycles no recall
is accepted on B. Every recall that is outstanding at the end of the stretch
(accepted, with its acknowledge not yet taken) has its acknowledge ready by
then. Count the WB_DIRTY and EVICT_CLEAN messages, of any line, that are
taken on C after the stretch, including the one held valid during it. Then:

- if any recall is outstanding at the end of the stretch, at most one is
  taken before the next recall acknowledge,
- if exactly one recall is outstanding then, at most one is taken before
  its acknowledge, and
- at most three are taken before the acknowledge of each recall outstanding
  then.

The last case is a recall storm. When the queue already holds three
releases, only one acknowledge fits, and the others enter the queue as
places free up after the stretch, so releases already queued can leave in
the gaps. Messages taken on C between the acceptance of a recall and the
start of the stretch are not counted, because the acknowledge may not have
been ready then.

Grant-first-op rule. After a grant, if the request that acquired the line
can issue (it is not held by its ordered stream), a recall or eviction of the
line waits until that request has issued, and the request gets priority over
other work. If it is held by ordering, the line can be recalled or evicted
at once, and the request acquires it again later. This keeps a home that
recalls right after every grant from starving an atomic for ever. A recall
waits at most 8 cycles for that first issue, because the request can also be
held by egress when the fabric stops returning RSP credits. After 8 cycles the
recall goes ahead and the request acquires the line again. An eviction waits
for as long as it takes.

Home-write notices need no answer. The unit accepts a notice from the second
cycle after reset on, in every state of the line and including a line it
holds, because a notice sent before a grant can arrive after it. Notices
never hold B. A recall may be held on B only while the unit's queue of
not-held acknowledges is full.

Recall bound
------------

At most RECALL_BOUND = 80 cycles pass from the cycle a recall is valid on B
to the cycle its acknowledge is valid on C, provided that:

- C is ready whenever it is valid, and
- no other recall acknowledge is waiting to leave.

Each other recall acknowledge waiting ahead adds at most one cycle. The bound
covers recalls of lines that are idle, lines under a stream of issues, lines
just granted with their first request waiting, and accumulate lines whose
partials are still in the adder. Its worst case is eight accumulate lines
recalled in eight consecutive cycles. Their drains share one FP pipeline, so
the last of them waits for the other seven. The testbench checks the bound on
every recall.

Protocol models
---------------

The ownership, recall and retry-credit rules of this section and of Retry
and credit grants are model-checked in Murphi. The document Protocol models
says what the models contain and leave out, and lists the counterexamples
found by switching single rules off. The message model gives a grant ack
arriving after the release, one acquire id used for two grants, a recall
before the first operation, an ordered request passing its retried
predecessor, a not-held ack overtaking the writeback, RETRY flits reaching
the requester out of order, and a credit grant riding on a flit to another
requester. The pipeline model adds same-line operations one to three cycles
apart, two writebacks due in one cycle, an ordered integer operation behind
an ordered FP one, a recall in the cycle an operation issues to its line
(RACK_DATA must carry that operation's result), a release read sharing a RAM
bank with an issue, an integer operation on other bytes overtaking an FP
operation on its line, FP issues keeping an integer operation from its WB
cycle, and an accumulate add reading its partial while the previous add of
that partial writes it. Each of them is also a directed test, and the test
plan names each.


Errors
======


.. list-table::
   :header-rows: 1
   :widths: 46 16 38

   * - Case
     - Status
     - Outcome
   * - Unknown opcode, illegal size or alignment, ``addr[5:0]`` nonzero on a
       lane-wise request, empty or non-uniform mask, lane-wise CAS or READ
     - ST_ERR_UNSUPPORTED
     - Nothing executed, logged ERRC_UNSUPPORTED
   * - FP opcode with a size other than the format's, or ``rm`` above 4
     - ST_ERR_UNSUPPORTED
     - As above
   * - ``acc`` 1 on anything but an FADD store form in FP32, FP16 or BF16
     - ST_ERR_UNSUPPORTED
     - As above
   * - FP opcode, ``acc`` 1 or DRAIN in variant I
     - ST_ERR_UNSUPPORTED
     - As above
   * - BAR_INIT with participant count 0 or above 1,024, BAR_ARRIVE to an
       uninitialized barrier
     - ST_ERR_UNSUPPORTED
     - As above
   * - ``credit`` 1 without a granted credit
     - ST_ERR_UNSUPPORTED
     - Logged ERRC_CREDIT, counters unchanged
   * - Any poison bit on an operand beat of a well-formed request
     - ST_ERR_POISON
     - No tracker, no ``cidx``, beats 0, logged ERRC_POISON_OPERAND
   * - Target bytes overlap a poisoned chunk of the line
     - ST_ERR_POISON
     - Line unchanged and still poisoned, ``cidx`` taken, fetch data with
       poison bits, logged ERRC_POISON_LINE
   * - Grant error on D
     - ST_ERR_HOME
     - To every request waiting for that line, no ``cidx``, logged
       ERRC_HOME_GRANT once
   * - BAR_ARRIVE naming another generation
     - ST_BAR_STALE
     - Not logged

Format checks come before the poison check, so a malformed request with a
poisoned beat gets ST_ERR_UNSUPPORTED. Poison is never cleared by an
operation. A poisoned chunk stays poisoned until the home grants the line
again with clean data, and it goes back to the home with its poison bits on
a dirty release. A request whose target avoids the poisoned chunks executes
normally.

DRAIN has no target bytes of its own. It writes only touched elements, and
an add into a poisoned chunk is refused, so no touched element lies in a
poisoned chunk. A DRAIN is therefore never answered ST_ERR_POISON because of
the line's poison, and it drains as usual on a line that holds poisoned
chunks.

Reset
=====

The block has one clock domain and one reset, so resetting the domain resets
the whole unit. ``rst_ni`` is asserted asynchronously and released through a
two-stage synchronizer. The unit is in reset while ``rst_ni`` is low and
until the second rising edge of ``clk_i`` after it rises. The first cycle
after reset is the cycle that follows that edge.

Reset clears all control state. Transactions in flight are lost, owned lines
are forgotten without a release, and RAM contents are not relied on. The
home's link logic and the fabric interface must be reset in the same window.
A home that kept its records would wait for ever on the next acquire of a
line it still believes the unit owns.

.. list-table:: Ports while in reset
   :header-rows: 1
   :widths: 34 66

   * - Port
     - In reset
   * - ``fab_req_credit_o``, ``fab_dat_credit_o``
     - Held low. Flits arriving are ignored (the sender holds no credit).
   * - ``fab_rsp_valid_o``, ``fab_dato_valid_o``, ``fab_snp_valid_o``
     - Held low. Credit pulses are ignored and the counters are 0.
   * - ``home_a_valid_o``, ``home_c_valid_o``, ``home_e_valid_o``
     - 0
   * - ``home_b_ready_o``, ``home_d_ready_o``
     - 0, and also in the first cycle after reset
   * - ``apb_pready_o``
     - 0, so an access started in reset waits. ``apb_prdata_o`` and
       ``apb_pslverr_o`` are 0.
   * - ``irq_o``
     - 0

In the first cycle after reset the unit starts its REQ and DAT credit pulses
and accepts APB accesses. B and D are taken from the second cycle on, and a
recall of a line the unit does not hold is then answered with RACK_NOTHELD.
The barrier store is then cleared in 256 cycles, during which barrier
requests wait.

Registers
=========

The registers are on APB4 with 12-bit byte addresses and 32-bit data.
``apb_pready_o`` is 1 outside reset, so accesses have no wait states. PSLVERR is
returned for an unmapped or unaligned address, a write to a read-only
register, or a write with ``apb_pstrb_i`` other than 0xF. Such a write
changes nothing, and such a read returns 0. Unused bits read 0 and writes to
them are ignored. RW1C bits are cleared by writing 1. Every register field
whose reset value the table does not give is 0 after reset.

A read returns the register as it stands in its access cycle, and a write
takes effect at the clock edge that ends the access cycle. Reads and writes
behave the same whether the unit is busy or idle. When a flag or an error is
raised at the same edge as a write that clears it, the clear acts first and
the new bit stays set. For example, if a store-form FP add records its flags
in STICKY at the edge that ends a write of 0x1F to STICKY, STICKY then holds
that add's flags.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 68

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x464C_414D
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
   * - 0x008
     - FEATURES
     - RO
     - [0] FP datapath, [1] accumulate mode, [2] barriers, [3] monitors. A
       bit is 1 when the build has the feature (0xF in variant F, 0xC in
       variant I).
   * - 0x010
     - CTRL
     - RW
     - [15:0] retry hold window in cycles, reset 64
   * - 0x014
     - FTZ
     - RW
     - [0] FP64, [1] FP32, [2] FP16, [3] BF16 flush-to-zero, reset 0. In
       variant I reads 0 and writes are ignored without error.
   * - 0x018
     - DRAIN_FLAGS
     - RW1C
     - [4:0] flags of combines that no response returned, reset 0. Reads 0
       in variant I.
   * - 0x020
     - STICKY_SEL
     - RW
     - [7:0] requester shown in STICKY, reset 0
   * - 0x024
     - STICKY
     - RW1C
     - [4:0] sticky FP flags of requester STICKY_SEL, reset 0. Reads 0 in
       variant I.
   * - 0x030
     - ERR_STATUS
     - RW1C
     - [0] valid, an error is captured. [1] overflow, another error came
       with or after the capture. Writing 1 to bit 0 clears both bits and
       ERR_COUNT. Writing 1 to bit 1 alone clears only the overflow bit.
       An error reported at the clearing edge is captured, with ERR_COUNT 1.
   * - 0x034
     - ERR_INFO
     - RO
     - [3:0] code (``err_code_e``), [15:8] requester, [25:16] txn
   * - 0x038
     - ERR_LINE_LO
     - RO
     - Line address bits [31:0]
   * - 0x03C
     - ERR_LINE_HI
     - RO
     - [9:0] line address bits [41:32]
   * - 0x040
     - ERR_COUNT
     - RO
     - Errors since the last clear, saturating at 2^32 - 1
   * - 0x044
     - IRQ_ENABLE
     - RW
     - [0] raise ``irq_o`` while ERR_STATUS.valid, reset 0
   * - 0x080
     - CNT_COMMIT
     - RO
     - Requests that took a commit index, wraps
   * - 0x084
     - CNT_RETRY
     - RO
     - RETRY flits decided, wraps
   * - 0x088
     - CNT_ACQUIRE
     - RO
     - Acquires sent on A, wraps
   * - 0x08C
     - CNT_RECALL
     - RO
     - Recalls received on B, wraps
   * - 0x090
     - CNT_EVICT
     - RO
     - WB_DIRTY and EVICT_CLEAN sent on C, wraps
   * - 0x094
     - CNT_NOTICE
     - RO
     - Home-write notices received on B, wraps
   * - 0x098
     - CNT_DRAIN
     - RO
     - Accumulate drains, wraps
   * - 0x09C
     - CNT_BAR_WAKE
     - RO
     - Barrier wakes sent on SNP, wraps
   * - 0x0A0
     - CNT_MON_WAKE
     - RO
     - Monitor wakes sent on SNP, wraps
   * - 0x0A4
     - CNT_BROADCAST
     - RO
     - Broadcast wakes sent on SNP, wraps

A counter can trail the ports by one cycle. For example, an acquire taken on
A at the end of cycle t first shows in CNT_ACQUIRE in cycle t + 2.

The first error reported while ERR_STATUS.valid is 0 is captured in ERR_INFO
and ERR_LINE. If several units report in the same cycle, ingress wins over
the execute pipeline, which wins over the home interface, and the overflow
bit is set as well. Every reported error counts in ERR_COUNT. A clear leaves
ERR_INFO and ERR_LINE as they are until the next capture. The line fields
hold ``addr[47:6]`` of the request (0 for barrier requests). The error codes
are:

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Code
     - Value
     - Cause
   * - ERRC_UNSUPPORTED
     - 1
     - Request refused by a format check
   * - ERRC_POISON_OPERAND
     - 2
     - Poisoned operand beat
   * - ERRC_POISON_LINE
     - 3
     - Target overlaps a poisoned chunk of the line
   * - ERRC_HOME_GRANT
     - 4
     - Grant error on D (requester and txn of the acquiring request)
   * - ERRC_CREDIT
     - 5
     - ``credit`` 1 without a granted credit

``irq_o`` is IRQ_ENABLE[0] and ERR_STATUS.valid, registered, so it follows
them by one cycle.

Build status
============

The specification describes the complete block, and this build has every
unit in it. Variant I has no FP datapath and no accumulate manager, so there
FP requests, requests with ``acc`` set and DRAIN are answered
ST_ERR_UNSUPPORTED. The README lists the known issues.
