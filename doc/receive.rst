Receive path
============

The receive path ends in two modules. ``fer_rx_check`` takes the corrected
flit from the decoder and gives its verdict two cycles later.
``fer_rx_unpack`` writes the slots of delivered flits into the slot buffer,
sends them on the media request stream, runs the commit port and holds the
receive credit accounting in ``fer_rx_credit``. Cycle numbers count from the
last word of a flit on the receive pins (cycle 0), as in the microarchitecture
chapter.

Flit check
----------

The corrected flit is visible on ``flit_data_i`` in cycle 4 and its verdict on
``verdict_o`` in cycle 6, for every flit. The first stage registers bytes 0 to
231 and four partial CRC terms, one for each quarter of the covered bytes. The
second stage combines the terms, compares the result with the stored CRC,
decodes the header and link-control field and registers the verdict. The CRC
is CRC-32 as zlib computes it (reflected polynomial ``0xEDB88320``, preset and
final inversion of all ones) over bytes 0 to 227, stored little-endian in
bytes 228 to 231. The decoder report is delayed by two registers so that
``report_o`` belongs to the flit of ``verdict_o``.

The verdict is the first of these that applies:

.. list-table::
   :header-rows: 1

   * - verdict
     - condition
   * - ``VERDICT_UNCORRECTABLE``
     - ``flit_uncorrectable_i`` was set with the flit
   * - ``VERDICT_CRC``
     - the CRC of bytes 0 to 227 differs from bytes 228 to 231
   * - ``VERDICT_SEQ``
     - the link is ``LINK_ACTIVE`` and the header sequence differs from the
       expected sequence
   * - ``VERDICT_PROTOCOL``
     - type ``FLIT_RSVD``, opcode above ``RCFG_SWITCH``, a valid slot of
       class 3, a valid slot in a control or NOP flit, or more valid slots of
       a class than ``class_room_i`` gives for it
   * - ``VERDICT_VIRAL``
     - a payload or NOP flit with the viral bit set
   * - ``VERDICT_CLEAN``
     - none of the above

The link state and the room are sampled in cycle 5. ``deliver`` is set for a
clean payload or NOP flit while the link is ``LINK_ACTIVE`` in that cycle, or
while it is ``LINK_SYNC`` with ``resync_held_i`` high and the flit at the
sequence ``resync_next_i`` that the partner announced (the first flit after
resync). Only then are its slots written and its credit returns passed to the
packer on ``credit_return_valid_o`` and ``credit_return_o`` in the verdict
cycle. The
viral bit and the credit returns of a control flit are not acted on. The
resync field of ``verdict_o`` is always decoded from bytes 12 to 19, and is
meaningful for control flits only.

The expected sequence (``expected_seq_o``) is loaded from
``seq_load_value_i`` when ``seq_load_i`` is high. Otherwise, after every flit
with a clean, protocol or viral verdict, and after every flit that passed the
CRC while the link is not active, it becomes the flit's sequence plus one,
modulo 4096. It does not move on uncorrectable, CRC or sequence verdicts. It
resets to 0.

``slots_o`` is driven from the first-stage register. It is valid from the
verdict cycle until the next flit enters the check, which is at least two
cycles after the verdict because flits arrive at least four cycles apart.

Slot buffer
-----------

The slot buffer is one first-in first-out queue of ``SLOT_DEPTH`` entries in
``fer_ram_1r1w``. An entry holds the slot (576 bits), its class (2 bits) and
its flit sequence (12 bits). Only the valid slots of delivered flits are
written, in slot order, one per cycle. The first is written in the verdict
cycle and the others in the two cycles after it, so a flit's writes are done
before the next verdict can arrive.

An entry becomes readable one cycle after it is written. This delay sets the
fixed latency and keeps every read off the address being written. The RAM
output register is the first read stage and the media request register the
second. A read is issued whenever an entry is readable and the first stage is
empty or moving into the second.

.. list-table::
   :header-rows: 1

   * - cycle
     - event for the first valid slot of a flit, buffer empty, ready high
   * - 6
     - verdict visible, slot written
   * - 7
     - entry readable from the next cycle
   * - 8
     - read issued
   * - 9
     - entry in the RAM output register, loaded into the output register
   * - 10
     - slot on ``media_req_valid_o``

The media request stream is a valid/ready stream. ``media_req_valid_o`` and
the class, data, metadata and sequence stay unchanged until
``media_req_ready_i`` is high. With ready high, one slot leaves every cycle.
``media_req_valid_o`` is low during reset.

``buffer_empty_o`` is high when no entry is held (written, queued, in either
read stage or on the media request stream) and no delivered verdict with valid
slots is in the current cycle.

Credit accounting
-----------------

``fer_rx_credit`` keeps three counters for each class:

.. list-table::
   :header-rows: 1

   * - counter
     - meaning
   * - owned
     - credits the class owns, at most ``SLOT_DEPTH`` summed over the classes
   * - held
     - entries of delivered flits not yet sent on the media request stream,
       counted from the verdict
   * - pending
     - credits freed and not yet taken by the packer

Held, pending and owned are the receiver's terms of the credit equality in
*Link protocol* (Credits and repartition). ``class_room_o`` is owned minus
held minus pending, the slots the partner may still send. While the link is
in ``LINK_SYNC`` or ``LINK_DRAIN`` it is the frozen grant minus held instead,
because the partner will hold the grant when the link leaves sync. ``return_pending_o`` shows pending. Both are registers
that include every event of the cycle before.

The events of one cycle are applied together:

.. list-table::
   :header-rows: 1

   * - event
     - effect on its class
   * - delivered verdict with ``n`` valid slots of the class
     - held increases by ``n``
   * - slot of the class accepted on the media request stream, owned not above
       the limit
     - held decreases by 1, pending increases by 1
   * - the same, owned above the limit (shrinking)
     - held decreases by 1, owned decreases by 1 and the credit is withheld
   * - ``return_take_i`` with ``return_count_i``
     - pending decreases by the count
   * - class below its limit while owned sums below ``SLOT_DEPTH``
     - owned and pending increase by 1, for the lowest-numbered such class
       only
   * - ``credit_resync_i``
     - owned becomes the grant and pending becomes 0, overriding the rest

New limits are taken from ``class_limit_i`` on ``limit_apply_i``, and in every
cycle of ``LINK_LOCKING``, where no flit can arrive. The grant
``resync_grant_o`` follows the limits and is frozen while the link is in
``LINK_SYNC`` or ``LINK_DRAIN``. Limits applied meanwhile take effect after
the resync as an ordinary repartition. ``repartition_busy_o`` is high, one
cycle late, while a class owns more than its limit, or less than it while
owned sums below ``SLOT_DEPTH``. A shrink finishes only as the partner
spends credits of that class, so a class without traffic stays above its
limit and keeps ``repartition_busy_o`` high.

Commit port
-----------

A commit token covers every slot sent on the media request stream before the
cycle in which the token is accepted. ``commit_valid_o`` rises in the cycle
after a slot is sent that no accepted token covers. ``commit_seq_o`` is then
the sequence of the latest slot sent, and ``commit_seq_o``,
``commit_fence_o`` and ``commit_cold_o`` stay unchanged until the token is
accepted. A token is accepted in a cycle with ``commit_valid_o`` and
``commit_ready_i`` high. A slot sent in that same cycle is not covered, so a
new token rises in the next cycle.

While ``fence_req_i`` is high no ordinary token is raised. A fence token is
raised once all of these hold in one cycle:

- the token register is free (no token shown, or the shown one is accepted);
- ``buffer_empty_o`` is high;
- the link is not ``LINK_ACTIVE``, because a flit checked in an active cycle
  can still be delivered in the next;
- no fence has been accepted since ``fence_req_i`` rose.

The fence shows ``commit_fence_o`` high, ``commit_seq_o`` equal to
``fence_seq_i`` and ``commit_cold_o`` equal to ``fence_cold_i``, sampled when
it is raised. It covers every slot sent before it, so any uncovered slots are
merged into it. For a cold fence the media side ignores ``commit_seq_o``.
``fence_done_o`` pulses in the cycle after the fence is accepted. No slot is
sent from the cycle a fence is shown until ``fence_req_i`` falls.
``commit_valid_o`` is low during reset.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - resource
     - requests in the same cycle
     - outcome
   * - expected sequence
     - ``seq_load_i`` and the second check stage of a flit
     - the flit is compared with the old value, then the load wins
   * - commit port
     - fence ready and an ordinary token pending
     - a token already shown stays until accepted and the fence follows; an
       unshown one is merged into the fence
   * - commit port
     - token accepted and a slot sent
     - the slot is not covered, and a new token rises in the next cycle
   * - held count
     - delivered verdict and a slot sent, same class
     - held becomes held plus ``n`` minus 1
   * - pending count
     - ``return_take_i`` and a slot sent, same class
     - pending becomes pending minus the count plus 1
   * - owned count
     - ``limit_apply_i`` and a slot sent
     - the slot is judged against the limit before the change
   * - owned count
     - several classes below their limits
     - one entry a cycle, to the lowest-numbered class
   * - owned and pending
     - ``credit_resync_i`` and ``return_take_i``
     - the resync wins, pending is 0
   * - resync grant
     - ``limit_apply_i`` in sync or drain
     - the grant keeps its frozen value
   * - slot buffer RAM
     - write and read of one address
     - cannot occur, an entry is read at least one cycle after its write

Assertions
----------

.. list-table::
   :header-rows: 1

   * - module
     - property
   * - ``fer_rx_check``
     - flits at least four cycles apart, verdict exactly two cycles after its
       flit, known and legal verdict encoding, delivery only of clean
       non-control flits, slots only in payload flits when delivered, credit
       returns only with a delivered verdict
   * - ``fer_rx_unpack``
     - no overflow, readable entries within held, held equal to the sum of the
       class counts, writes done before the next verdict, verdicts at least
       four cycles apart, every sent slot carrying the arrival number after
       that of the slot sent before it, both handshakes stable, no slot sent after a fence is shown until
       ``fence_req_i`` falls
   * - ``fer_rx_credit``
     - held plus pending within owned per class, owned summed within
       ``SLOT_DEPTH``, a delivered flit within its room, a return within
       pending, a free only of a held entry, resync only with the buffer empty

The arrival number of ``fer_rx_unpack`` is a counter of written slots, kept
beside each entry in logic that exists only with the assertions. Order is not
checked on flit sequences, because a slot can wait at the head of the buffer
while the 12-bit sequence wraps.

Verification
------------

The unit tests run under ``make test``. ``rx_check`` sends 3,000 random flits
through the check, with uncorrectable, CRC, sequence, protocol, room and viral
faults, random link states and sequence loads (some in the cycle of the second
check stage) and a reset with a flit in the check. It compares every verdict,
the latency, the slots for the three cycles the unpacker uses them, the report
and the expected sequence with its own model and its own bit-serial CRC.
Every verdict kind must appear at least 40 times.

``rx_unpack_64``, ``rx_unpack_128``, ``rx_unpack_192`` and ``rx_unpack_256``
run the unpacker at each depth against a cycle model of the rules above. They
cover the latency for every slot pattern, one slot a cycle after a full
buffer, 3,000 random flits under random back-pressure and token acceptance,
a write held at the head while 2,100 empty flits pass and a later write
arrives, shrinking a class that holds its full allotment, a shrink that must
stay unfinished for 500 cycles without traffic and under traffic of the other
classes and then finish under its own, growing a class from unowned entries, limits changed under traffic, a fence requested in the cycle of a
full flit's verdict and in each of the nine cycles after it, a fence requested
one cycle before the link leaves active, a fence with an ordinary token held,
a cold fence, and a reset in mid-traffic followed by bring-up. The check and
unpacker tests run three seeds each.
