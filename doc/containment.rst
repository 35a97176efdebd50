Containment state machine
=========================

``fer_contain`` runs the module's side of the rules in *Link protocol*. It
holds the link state, drives viral, keeps the last clean sequence ``L``,
requests the fence from the unpacker and runs the resync handshake in control
flits. It acts on each verdict of the flit check in the cycle in which the
verdict is visible (cycle 6 of the receive pipeline) and changes state at the
end of that cycle.

States
------

.. list-table::
   :header-rows: 1

   * - state
     - entered
     - left
     - outputs
   * - drain
     - reset
     - ``fence_done_i``, to locking
     - ``fence_req_o`` and ``fence_cold_o``
   * - locking
     - drain
     - ``link_enable_i`` and ``rx_map_locked_i`` high, after at least two
       cycles in locking, to sync
     -
   * - sync
     - locking, contain
     - a leave, to active, or a restart, to contain
     - ``send_control_o``
   * - active
     - sync
     - a trigger, to contain
     - viral low
   * - contain
     - active, sync
     - ``fence_done_i``, to sync
     - ``fence_req_o``, except in the first cycle after active

``viral_o`` and ``discard_o`` are registers, high in every state but active.
Both are low during reset and in the first cycle after it, so a response slot
offered in that cycle waits. ``tx_viral_o`` is ``viral_o``, also high in the
cycle of a trigger, so the framer sets viral in the next header without
waiting for the state register.

After reset the link drains first and locks its lanes afterwards, as
*Interface specification* (Bring-up after reset) describes. The cold fence
then reaches the media controller whether or not the lanes ever lock. The two
cycles in locking let the unpacker take the limits into the grant before sync
freezes it. ``link_enable_i`` is looked at only in locking, where it holds the
link. Clearing it in another state has no effect.

Triggers
--------

A trigger is taken only in active. When several arrive in one cycle, the
first in the table gives the cause.

.. list-table::
   :header-rows: 1

   * - trigger
     - ``cause_o``
     - next episode
   * - verdict uncorrectable, CRC, sequence, viral or protocol
     - ``CAUSE_UNCORRECTABLE``, ``CAUSE_CRC``, ``CAUSE_SEQ``, ``CAUSE_VIRAL``,
       ``CAUSE_PROTOCOL``
     - own plus one
   * - clean control flit with a newer episode
     - ``CAUSE_EPISODE``
     - the flit's
   * - ``rx_active_lost_i``
     - ``CAUSE_LOCK_LOSS``
     - own plus one
   * - ``sw_contain_i``
     - ``CAUSE_SOFTWARE``
     - own plus one
   * - restart in sync (below)
     - ``CAUSE_SEQ``
     - own plus one

``cause_valid_o`` and ``cause_o`` are registered and pulse in the first cycle
of the new state.

Last clean sequence
-------------------

``L`` is the sequence of the latest flit that the link took in: a delivered
NOP or payload flit, or a clean control flit of the current episode received
in active. On leaving sync it is the partner's announced sequence minus one,
and on a restart the held announced sequence minus one. While the link is
active and no verdict is visible this equals ``expected_seq_i`` minus one.
Unlike the expected sequence of the flit check, ``L`` does not count a flit
that the check passed but the link dropped, such as the flit of a protocol
error or a viral trigger, so the fence lies at the flit before it.

A flit whose second check stage falls in the last active cycle is still
delivered in the first cycle of contain, and ``L`` takes it. This is why the
fence request is held back in that cycle. The unpacker then raises
the fence once the buffer is empty, with ``last_clean_seq_o`` as its
sequence.

Resync
------

In sync every flit sent is a control flit carrying ``resync_msg_o``: the
frozen grant ``resync_grant_i``, the episode, the acknowledge flag (a message
is held), the cold-start flag, and ``L`` (zero while cold). The packer fills
the next sequence. The own acknowledge counts as sent from the cycle after the
packer takes a control flit (``tx_flit_sent_i``) while a message is held, so a
partner acknowledge whose verdict falls in that same cycle does not yet find
it sent.

A clean control flit of the current episode is held, the latest replacing
the one before. A newer episode is taken from a control flit in sync or
contain, and in sync it clears the held message and the sent acknowledge
before the flit is held. Control flits of other episodes are ignored.

The link leaves sync on a verdict in one of two ways:

- by acknowledge: a clean control flit of the current episode with the
  acknowledge set, once the own acknowledge has been sent;
- by flit: a delivered NOP or payload flit. The flit check delivers such a
  flit in sync only when a message is held and the flit carries the announced
  sequence (``resync_held_o``, ``resync_next_o``).

A clean NOP or payload flit without viral that is not delivered while a
message is held is a restart. Any other flit is dropped.

The outputs of a leave are combinational in the verdict cycle, while the
state is still sync:

.. list-table::
   :header-rows: 1

   * - output
     - by acknowledge
     - by flit
   * - ``credit_load_o``, ``seq_load_o``, ``credit_resync_o``
     - high
     - high
   * - ``credit_grant_o``
     - grant in the flit's message
     - held grant plus the flit's credit returns
   * - ``seq_load_value_o``
     - next sequence in the flit's message
     - the flit's sequence plus one

The flit that ends resync by flit is the first flit after resync, so its
credit returns are added to the grant here. The packer drops a return that
meets a load. Its slots are written in the same cycle as the credit resync,
which sets the owned credits to the frozen grant and leaves the held count to
cover them.

Episodes
--------

The episode is zero after reset. A number is newer when it is ahead of the
own by 1 to 127 modulo 256. A cold side that holds no message takes the
number of any control flit of another episode, newer or not, because its own
zero tells nothing about a partner that stayed up. Without this a partner
128 episodes away would be neither newer nor older, and neither side would
take the other's messages.

Time-outs
---------

The fence wait is counted from the first cycle of drain or contain, and the
resync wait from the first cycle of sync. With a time-out of ``n`` cycles
(``fence_timeout_i``, ``resync_timeout_i``), ``cause_valid_o`` is high with
``CAUSE_FENCE_TIMEOUT`` or ``CAUSE_RESYNC_TIMEOUT`` in cycle ``n`` of the
wait, counting its first cycle as 0, and only once per wait. The state does
not change. A time-out of 0 never expires. A wait ends only with its state,
so a newer episode taken in sync does not restart the resync count.

Rules settled here
------------------

*Link protocol* leaves these points open:

.. list-table::
   :header-rows: 1

   * - point
     - rule taken
   * - order of bring-up
     - drain before locking, as *Interface specification* and *Link protocol*
       (Bring-up) state
   * - a cold side and an episode number that is not newer
     - taken while no message is held
   * - cause of a restart in sync
     - ``CAUSE_SEQ``
   * - ``L`` after a flit that the check passed and the link dropped
     - that flit is not counted
   * - credit returns of the first flit after resync
     - added to the grant
   * - link enable
     - holds the link in locking only

Assertions
----------

.. list-table::
   :header-rows: 1

   * - property
     - assertion
   * - legal state encoding
     - ``state_legal_a``
   * - viral high in every state but active, from the second cycle after
       reset
     - ``viral_outside_active_a``
   * - ``tx_viral_o`` high with a triggering verdict
     - ``viral_with_trigger_a``
   * - active entered only from sync, sync only from locking or after a fence
     - ``active_from_sync_a``, ``sync_from_fence_a``
   * - a delivered flit was checked in active, or in sync with a message held
       and at its announced sequence
     - ``deliver_by_rules_a``
   * - ``L`` is the expected sequence minus one while active
     - ``last_clean_in_active_a``
   * - no fence request in active, and a fence done only after a request
     - ``fence_not_active_a``, ``fence_done_requested_a``
   * - sync left only by acknowledge or by flit
     - ``leave_by_rules_a``
   * - credit resync only with the buffer empty or with the delivered flit
     - ``resync_with_empty_buffer_a``
   * - control flits only in sync, every cause known
     - ``control_only_in_sync_a``, ``cause_known_a``

Verification
------------

The unit test ``contain`` (``make test TESTS_ONLY=contain``, seeds 1 to 3, in
the simulator and in Verilator) drives ``fer_contain`` from stand-ins for the
packer, the flit check and the unpacker, and from a host model that follows
*Link protocol* over a 21-cycle wire each way with a flit every 5 cycles. A
cycle model of this chapter checks every output of the block in every cycle.
The cases are bring-up with the link held disabled, every trigger, a software
request in each cycle from three before to three after a delivered flit's
verdict (the fence must lie at the right flit), fences accepted after 0 to 150
cycles, each side entering sync first, each side leaving first (the module by
acknowledge and by flit), every acknowledge of either side lost, a newer
episode from the host while the module waits for its fence, a quick fence
from each side, limits changed in sync, both time-outs and a time-out of 0, a
reset in contain, in sync and in active, a reset with the host 128 episodes
away, and 40 random episodes with faults in both directions and bad flits in
sync. A run makes about 283,000 checks over 81 episodes.

The counterexamples of *Link protocol* that concern this block are directed
cases here: last acknowledge lost, quick fence and limit change in sync (the
grant is frozen by the unpacker stand-in here). The fence before the last
writes is checked here only for ``L``. Its wait for staged slots belongs to
the unpacker and its own test. The other counterexamples concern the host,
the commit port, credits and the lane switch, and are not run here.
