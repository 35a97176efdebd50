Reconfiguration and lane health
===============================

``fer_reconfig`` watches the corrected symbols of every physical lane, decides
when the link should leave a lane, and carries out lane map switches with the
partner under traffic. It contains three parts:

* ``fer_reconfig_health`` counts corrected symbols per lane over a sliding
  window and chooses the four best lanes;
* the switch controller in ``fer_reconfig`` exchanges requests, grants,
  rejects and switch announcements in the link-control field of every flit,
  and runs the recovery remap through the alignment markers;
* ``fer_reconfig_sched`` picks the switch sequence from the transmit framer's
  marker position and moves the transmit map at the right marker.

The switch states and the map check are in ``fer_reconfig_pkg``. The message
rules are those of the chapter *Link protocol*, and this chapter describes how
the unit carries them out.

Lane health
-----------

Every verdict comes with the decoder's report of that flit, aligned by the flit
check. For each of the eight codewords the report gives a status and, for a
corrected codeword, the physical lane of the corrected symbol. A flit can
therefore add up to eight corrected symbols to one lane. Uncorrectable
codewords add nothing. Every received flit counts, whatever its verdict.

Each lane has eight buckets. The open bucket takes the corrected symbols of
``bucket_flits_i`` received flits, and then the next bucket opens and is
cleared. The window count of a lane is the sum of its eight buckets, kept as
a running sum. Each flit adds its symbols, and when a bucket closes, the count
of the bucket about to be cleared is taken off in the same cycle. The window
therefore spans the open bucket and the seven before it.

.. list-table::
   :header-rows: 1

   * - quantity
     - width
     - limit
   * - corrected symbols of one lane in one flit
     - 4 bits
     - 8
   * - bucket
     - 10 bits
     - saturates at 1023
   * - window count
     - 13 bits
     - at most 8184, never wraps
   * - flits in the open bucket
     - 16 bits
     - ``bucket_flits_i``

A full bucket takes no more symbols, and the window adds only what the bucket
took, so the window always equals the sum of its buckets (assertion
``window_is_bucket_sum_a``). The bucket length is sampled when a bucket opens,
so a new ``bucket_flits_i`` applies from the next bucket and nothing restarts. A
length of zero counts as one flit. After reset every bucket is empty and the
first bucket is one flit long.

A lane is over the threshold when ``health_threshold_i`` is not zero and its
window count is above it. It is healthy when it is locked
(``rx_lane_locked_i``), enabled (``lane_enable_i``) and not over the
threshold. ``degrade_request_o`` is high while a lane of the active receive
map (``rx_map_i``) is over the threshold. A threshold of zero turns lane
health off. A changed threshold applies from the next compare.

The choice of lanes is a compare network over the eight window counts in two
pipeline stages. The first registers, for every pair of lanes, which one sorts
first, with unhealthy lanes after every healthy one and the lower lane first
on equal counts. The second counts, for every lane, the lanes that sort before
it, and selects the healthy lanes with a count below four. If fewer than four
lanes are healthy the chosen map is empty and no degrade is requested.

.. list-table::
   :header-rows: 1

   * - event
     - timing
   * - window count updated
     - visible two cycles after ``verdict_valid_i``
   * - ``degrade_request_o`` and the chosen map
     - visible four cycles after the ``verdict_valid_i`` of the flit whose
       symbols take a lane of the receive map over the threshold
   * - ``rcfg_op_o`` becomes a request
     - one cycle after ``degrade_request_o``, when a request can start

Degrade decision
----------------

A map is usable when it names exactly four or all eight lanes and every lane
it names is locked and enabled. The 4-lane build has no usable map, so there a
degrade is only reported on ``degrade_request_o``, and every request from
software or from the partner is rejected.

Lane health starts a request for its chosen map when ``degrade_request_o`` is
high, the map is usable, the switch controller is idle, no recovery is in
progress and the link is active. A software request (``sw_rcfg_req_i``, a
one-cycle pulse, with ``sw_rcfg_map_i``) starts under the same conditions,
provided that its map differs from the transmit or the receive map, and wins
over lane health in the same cycle. A software request that cannot start is
dropped and ``switch_busy_o`` stays low.

A software request is dropped because a switch is in progress when the link
is active and its map is usable and differs from the transmit or the receive
map, but the controller is not idle, a partner request arrives in the same
cycle, a switch of the own transmitter is planned and not yet made, or a
recovery request or answer is pending. ``sw_rcfg_dropped_o`` then pulses for
one cycle, in the cycle after ``sw_rcfg_req_i``, and sets
``EVENT_STATUS.SWITCH_DROPPED``. A request dropped for any other reason gives
no pulse.

After the partner rejects a request,
lane health waits for the next transmit marker before it asks again, so that
a refusing partner is not asked in every flit.

Switch controller
-----------------

The controller implements the lane switch of the chapter *Link protocol*,
section *Lane switch*. It reads the partner's link-control field from every
verdict whose flit passed the CRC, which is every verdict other than
uncorrectable and CRC error, in any link state. It drives ``rcfg_op_o``,
``rcfg_map_o`` and ``rcfg_seq_o``, which the packer inserts into every flit
it builds.

.. list-table::
   :header-rows: 1

   * - state
     - sent in every flit
     - leaves on
   * - ``SWITCH_IDLE``
     - none
     - a local request (to ``SWITCH_REQUEST``), or a partner request that is
       granted (to ``SWITCH_GRANT``)
   * - ``SWITCH_REQUEST``
     - request, map, request number
     - a grant of the map (to ``SWITCH_ANNOUNCE``), a reject of the request
       number (to ``SWITCH_IDLE``), or a partner request, handled as in
       ``SWITCH_IDLE``
   * - ``SWITCH_GRANT``
     - grant, map, own switch sequence
     - the partner's announcement of the map, or a change of ``rx_map_i`` to
       the map (to ``SWITCH_SETTLE``)
   * - ``SWITCH_ANNOUNCE``
     - switch, map, own switch sequence
     - the marker that carries the new map (to ``SWITCH_SETTLE``)
   * - ``SWITCH_SETTLE``
     - none
     - the own switch marker passed and ``rx_map_i`` equal to the map (to
       ``SWITCH_IDLE``, with a pulse on ``switch_done_o`` in the next cycle)

An answer to the partner's recovery request or a control flit from the
partner with the cold-start flag ends the switch from any state but
``SWITCH_IDLE``, and a met recovery request of this side ends it from
``SWITCH_GRANT``, ``SWITCH_ANNOUNCE`` and ``SWITCH_SETTLE``, all without
``switch_done_o`` (see *Recovery remap*).

``switch_busy_o`` is high in every state but ``SWITCH_IDLE``. The request
number is the sequence of the first flit that carries the request. It is
``tx_seq_i`` until that flit is handed to the encoder and is held from then
on. The grant goes on past this side's own switch until the requester is
heard, because every flit that carried it may have been lost. A receive map
that already equalled the granted map when the grant was given does not count
as hearing the requester.

A partner request is granted in ``SWITCH_IDLE`` and ``SWITCH_REQUEST`` when
the link is active, its map is usable and differs from the transmit or the
receive map, its number has not been rejected, no recovery request or answer
is pending, and no switch of the own transmitter is planned and not yet made.
The unit plans one switch at a time, so a local request does not start while
such a switch is planned either. In ``SWITCH_REQUEST`` this drops the
own request, so the module yields to the host. Every other partner request
is rejected, except a request for the map being switched to in
``SWITCH_GRANT``, ``SWITCH_ANNOUNCE`` and ``SWITCH_SETTLE``, which is
ignored.
The reject takes the next flit alone, with the request's number as its
sequence argument, and the number of the last reject is kept. A request with
that number is rejected again in any state, so that a late copy of a refused
request is never granted.

A switch that has been granted goes ahead through containment, because both
transmitters switch by marker position and the receivers follow the markers.
The receive framer adopts the map that the markers carry, so ``rx_map_i``
changes when the partner's transmitter has switched, and the controller needs
no receive command.

Requests during a switch
------------------------

The unit stays busy after its own transmitter has switched until
``rx_map_i`` is the new map, as the chapter *Link protocol* requires. In
either role the window opens when the own transmitter switches before the
host's and lasts until the host's switch marker has been adopted. When the
host switches first there is no window. Lane health
asks for nothing in the window, because it compares against the receive map
that is about to be replaced. The table gives what is seen when a request
arrives in the window. It is the same in both roles.

.. list-table::
   :header-rows: 1

   * - request in the window
     - seen at the ports and registers
   * - host request for another map
     - the next flit that the module builds carries a reject with the
       request's number, and only that flit. A later copy of that number is
       rejected again. The switch in progress goes on unchanged.
   * - host request for the map being switched to
     - no answer, because it can be a copy sent before the host heard a lost
       grant. After the window a request for that map, which is then both the
       transmit and the receive map, is rejected.
   * - software request (``CTRL.RCFG`` with ``RCFG_MAP``)
     - dropped. No request is sent, and no second switch follows the one in
       progress. Software must wait for ``LINK_STATUS.SWITCH`` to fall before
       it asks again. A request is taken only in a cycle in which
       ``switch_busy_o`` is low, and the drop sets
       ``EVENT_STATUS.SWITCH_DROPPED``.

In both roles ``MAP_STATUS`` shows the new transmit map and the old receive
map during the window, and ``LINK_STATUS.SWITCH`` reads 1. One cycle after
``rx_map_i`` becomes the new map, or two in the granter role when no
announcement from the host was received, ``switch_busy_o`` falls and
``switch_done_o`` pulses once, so ``LINK_STATUS.SWITCH`` clears,
``CNT_SWITCHES`` counts one switch and ``IRQ_STATUS.SWITCH_DONE`` is set. A
request whose verdict comes before ``switch_busy_o`` falls is rejected.

Switch timing
-------------

The switch sequence of a grant or an announcement is the sequence of the
first flit after a marker, chosen as the first such flit that is at least
``switch_margin_i`` flits after the first flit to carry the message.
``fer_reconfig_sched`` plans it in the cycle the controller decides and holds
it until the switch.

The planner tracks the flit that the framer started last. A change of
``tx_flit_pos_i`` means that the framer took beat 0 of a new flit. The encoder
holds at most that one flit, so its sequence is ``tx_seq_i`` minus one at that
moment. From that flit's position ``p`` the planner knows how many flits are
still to start before the next marker, 63 minus ``p``, or 64 once
``tx_marker_i`` has been seen since the flit started. The next flit the packer
builds is ``tx_seq_i``, or ``tx_seq_i`` plus one in a cycle with
``tx_flit_sent_i``. If ``d`` is the distance from that flit to the first flit
after the next marker, the switch sequence is that flit plus ``d`` when ``d``
is at least the margin, and plus ``d + 64`` otherwise, one marker later. The
switch sequence is therefore between the margin and the margin plus 63 flits
ahead (assertions ``plan_margin_a`` and ``plan_within_two_periods_a``).

``tx_next_map_o`` equals ``tx_map_i`` except from the cycle after the plan
when the next marker is the switch marker, or from the first marker after the
plan when it is the one after. The framer samples it as it builds a marker,
so exactly the marker before the switch sequence carries the new map, and
the flit after it is the planned one (assertion ``switch_seq_lands_a``).

The plan is one cycle of logic, a 9-bit distance and a 12-bit add, from the
framer's and the packer's registers into ``plan_seq_q``.

From the grant, the granter switches within the margin plus 63 flits, and
the requester, after a one-way latency, within the same again. At x8 with the
default margin of 8 flits that is at most 72 flits, or 307 cycles, on each
side. The specification's limit for x8 to x4 under full load is 1,000 cycles
from the grant.

Recovery remap
--------------

When a lane of the active receive map is lost (``rx_active_lost_i``), the
module cannot decode the partner any more. The unit counts the cycles from the
first one in which ``rx_active_lost_i`` is high. The count goes on through
cycles with no lane lost, so a lane that relocks does not restart it, and only
a verdict (``verdict_valid_i``) in a cycle with ``rx_active_lost_i`` low
clears it, because a flit received shows that the map is read again. In the
cycle after a cycle in which ``rx_active_lost_i`` is high and the count has
reached ``recovery_delay_i``, the unit raises ``tx_recovery_req_o`` with
``tx_recovery_map_o`` set to the chosen map of lane health, four healthy
locked lanes with the lowest window counts, and the framer carries both in
every marker. A loss with no break raises it in the cycle after the loss has
lasted ``recovery_delay_i + 1`` cycles. The request stays up until
``rx_map_i`` equals its map with no active lane lost, and ``recovery_remap_o``
then pulses. While it is up, a lane of its map that loses lock or is disabled
makes the unit take the chosen map of lane health again, so that the partner
is not asked to send on a lane that cannot be received. A delay of zero turns
recovery off. The 4-lane build never asks for recovery, because it has no
other map. If no four healthy lanes exist, no request is made until they do.

A recovery request from the partner (``rx_recovery_req_i`` with
``rx_recovery_map_i``, from the markers of any locked lane) is answered when
its map names four or eight enabled lanes and differs from the transmit map.
Locks are not checked, because the map is for this side's transmitter. A
request is answered once, and again only after the markers have dropped it
or changed its map, because the partner's markers show it until the first
marker after it was met. The transmit map switches to it at the next marker,
and ``recovery_remap_o`` pulses in the cycle after that marker. A switch of
the transmitter that was planned and not yet made is replaced by the
recovery map. An answer ends a switch in progress, which returns to
``SWITCH_IDLE`` without ``switch_done_o``, and no new switch starts while an
answer or a recovery request is pending.

The side that asked for recovery also ends a granted switch, in the cycle in
which its request is met, without ``switch_done_o``. The partner gave up that
switch when it took the recovery map, so ``rx_map_i`` would never become the
map of the switch, and the unit would stay busy and reject every later
request. A request that still waits for its answer goes on. A switch of the
own transmitter that is already planned still lands at its marker, and no
local request starts before it has.

Lanes lost before the first adoption
------------------------------------

While ``rx_map_i`` is zero (no map adopted since reset) the unit counts the
cycles from the first one in which ``rx_missing_i`` names a lane, that is, a
lane named in the markers of a locked lane that is not locked itself. The
count goes on through cycles with no missing lane, so a lane that relocks does
not restart it. The first adoption clears it, and so does a cycle in which
``rx_lane_locked_i`` is zero. Once the count has reached the lock bound of
*Link protocol* (section *Bring-up*), every lane of ``rx_missing_i`` counts as
lost, and in the next cycle the unit raises ``tx_recovery_req_o`` with the
chosen map of lane health. Before any flit is decoded every window count is
zero, so that map holds the four lowest healthy locked lanes (lanes 1 to 4
when lane 0 is dead, for example). From there on the request behaves as after
an adoption. It stays up until ``rx_map_i`` equals its map with no active lane
lost, ``recovery_remap_o`` then pulses, and the map is chosen again while the
request is up if one of its lanes loses lock. A recovery delay of zero turns
this request off as well, and the 4-lane build never makes it. If no four
healthy lanes exist, no request is made until they do.

Assertions keep a count of their own and check the rule against it:
``lock_bound_lost_a`` (the lost lanes in the cycle after the bound, and none
before it), ``lock_bound_requests_a`` and ``lock_bound_not_early_a`` (the
request in that cycle, and never earlier), and ``short_stays_locking_a`` (a
link in locking with fewer than four locked receive lanes is still in locking
in the next cycle). The cover point ``lock_bound_after_relock_c`` records a
bound reached by a count that ran through a cycle with no missing lane.
After the first adoption the recovery delay is checked in the same way against
a count of its own: ``recovery_delay_lost_a`` (the lost lanes in the cycle
after the count has reached the delay, and none before it),
``recovery_delay_requests_a`` and ``recovery_delay_not_early_a`` (the request
in that cycle, and never earlier). The cover point
``recovery_delay_after_relock_c`` records a request due after a count that
ran through a cycle with no lane lost.

The partner's recovery request is answered in every link state, as given in
*Recovery remap*, so a host that lost a lane toward it from reset is answered
in bring-up. ``recovery_answer_any_state_a`` checks that such a request is
taken in the next cycle whatever the link state, ``recovery_answer_marker_a``
that the next marker carries its map, and ``recovery_answer_lands_a`` that the
answer ends at that marker.

Lane status
-----------

``lane_lost_o`` and ``lanes_short_o`` are levels for the registers.

.. list-table::
   :header-rows: 1

   * - output
     - high
   * - ``lane_lost_o[l]``
     - lane ``l`` is in ``rx_missing_i`` and counts as lost. Before the first
       adoption that is once the count above has reached the lock bound.
       After it, a lane of ``rx_missing_i`` counts as lost in the cycles in
       which ``rx_active_lost_i`` is high and the count of *Recovery remap*
       has reached ``recovery_delay_i``, which with a delay of zero is every
       such cycle.
   * - ``lanes_short_o``
     - fewer than four lanes have been usable (locked and enabled) in every
       cycle for at least the lock bound, so no map can be adopted or kept

Both outputs are registered. ``lane_lost_o[l]`` rises in the cycle after
lane ``l`` counts as lost, and ``lanes_short_o`` at most 3 cycles after the
lock bound has passed. Each falls at most 2 cycles after the lock of a lane
that ends its condition. ``lanes_short_bound_a`` checks ``lanes_short_o``
against a count of its own.
The 4-lane build needs all four lanes, so a lane dead from reset there shows
in both outputs and the link stays in bring-up.

Limits
------

The planner relies on the framer filling every flit slot, which holds once
the packer offers a flit in every cycle after reset. A skipped slot would move
the switch by one flit, and ``switch_seq_lands_a`` would fail. Only the number of
the last reject is kept, so a new request whose number equals one rejected
4,096 flits or more earlier is rejected once, and the requester asks again
under a new number.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - description
   * - ``verdict_valid_i``, ``verdict_i``, ``report_i``
     - in
     - verdict of each received flit with its decoder report; the partner's
       link-control field is read from ``verdict_i.link_ctl``
   * - ``rx_map_i``, ``rx_lane_locked_i``, ``rx_active_lost_i``
     - in
     - active receive map, lock per lane, a lane of the receive map lost
   * - ``rx_recovery_req_i``, ``rx_recovery_map_i``
     - in
     - the partner's recovery request from its markers
   * - ``rx_missing_i``
     - in
     - per lane, a lane that the receive framer waits for is not locked
   * - ``tx_map_i``, ``tx_marker_i``, ``tx_flit_pos_i``
     - in
     - transmit map, marker built this cycle, position of the flit started
       last
   * - ``tx_flit_sent_i``, ``tx_seq_i``
     - in
     - the packer hands a flit to the encoder, sequence of the next flit
   * - ``link_state_i``
     - in
     - link state, for the containment rules
   * - ``lane_enable_i``, ``health_threshold_i``, ``bucket_flits_i``,
       ``switch_margin_i``, ``recovery_delay_i``
     - in
     - settings from the registers, the threshold and bucket length shadowed
   * - ``sw_rcfg_req_i``, ``sw_rcfg_map_i``
     - in
     - software request pulse and its map
   * - ``rcfg_op_o``, ``rcfg_map_o``, ``rcfg_seq_o``
     - out
     - link-control message of the next flit
   * - ``tx_next_map_o``
     - out
     - map for the next marker
   * - ``tx_recovery_req_o``, ``tx_recovery_map_o``
     - out
     - recovery request for the markers
   * - ``switch_busy_o``, ``switch_done_o``
     - out
     - a switch is in progress, both directions have switched (pulse)
   * - ``sw_rcfg_dropped_o``
     - out
     - pulse when a software request is dropped because a switch is in
       progress
   * - ``recovery_remap_o``
     - out
     - pulse when this side's recovery request is met or when the transmitter
       has taken the partner's recovery map
   * - ``degrade_request_o``
     - out
     - a lane of the receive map is over the threshold
   * - ``lane_lost_o``
     - out
     - per lane, the lane counts as lost (see *Lane status*)
   * - ``lanes_short_o``
     - out
     - fewer than four usable lanes past the lock bound

Verification
------------

The unit testbench (``make test TESTS_ONLY="reconfig reconfig_x4"``, and
``reconfig_flap`` and ``reconfig_flap_x4`` for the second last item below
alone, ``reconfig_flap_active`` and ``reconfig_flap_active_x4`` for the last)
drives verdicts every four or five cycles and emulates the packer's sequence,
the encoder's one-flit hold and the framer's markers, widths and PHY gaps. It
checks:

* every window count against a model of the buckets before each verdict,
  with random corrections, uncorrectable codewords, bucket lengths changed in
  flight, and buckets driven to their limit;
* the threshold crossing to the cycle, and the chosen map against the
  model's lowest counts, with ties, unlocked and disabled lanes and too few
  healthy lanes;
* no request for a lane outside the receive map;
* software requests from x8 to x4, x4 to x4 and x4 to x8, the request number
  in every request flit, a reject of another number being ignored, and the
  refusal of unlocked, disabled or three-lane maps, the current map,
  containment, sync and a switch in progress;
* for every grant and announcement, that the switch sequence is the first
  flit after a marker at least the margin ahead, at margins 4 to 63, at both
  widths, with and without PHY gaps, with the margin equal to the distance
  and one above it, and with the plan in a cycle in which the packer takes a
  flit, that only the marker before it carries the new map, and that
  ``switch_done_o`` waits for the receive map;
* the grant in every flit until the announcement or the marker, at random
  times before and after the own switch, and only the announcement ending it
  when the receive map already was the granted one;
* rejects by number in containment, in sync, for unlocked lanes and during a
  switch, a rejected number rejected again once the link is active, and a
  granted switch finishing in containment with the grant going on past the
  switch while the partner keeps asking;
* messages read from flits with sequence, viral and protocol verdicts, and
  ignored in uncorrectable and CRC-failed flits;
* yielding when both sides request, against software and lane health;
* in the granter and in the requester role, after the own switch and before
  the receive map follows, a reject of a partner request for another map, no
  answer to one for the new map, a dropped software request, and one
  ``switch_done_o`` once the receive map follows;
* one ``sw_rcfg_dropped_o`` pulse for a software request during a request,
  in the switch window and while the own switch is planned, and none for a
  request that starts or is refused for its map or the link state;
* a granted switch ended by a met recovery request, with the planned switch
  of the own transmitter still landing before a new request;
* recovery after the delay and not at it, its map, its end, the answer to a
  partner's request at the next marker, and the end of a switch by an answer;
* a partner's request answered once, kept while a later granted switch moves
  the transmitter away, and answered again after it has dropped;
* the recovery map chosen again when a lane of it loses lock, a switch ended
  by the partner's cold-start flag, and a reject of a request for the map
  already used in both directions;
* before the first adoption, a lane missing for the lock bound and not one
  cycle less, the count started again by a cycle with no lane locked, the
  request and ``lane_lost_o`` in the next cycle with the model's map, the
  request closed by the adoption of its map, no request with a recovery delay
  of zero, ``lanes_short_o`` with three usable lanes and no request until a
  fourth lane locks, ``lane_lost_o`` after an adoption past the recovery
  delay and not at it, and the partner's request answered in bring-up;
* before the first adoption, a lane that stays missing for 270 to 1,090
  cycles and then locks for 1 to 10, again and again, compared in every
  cycle with the lost lanes that the rule of *Link protocol* gives, the
  request together with the first lost lane, a map without the lane, the
  request kept through the relocks until its map is adopted, the count
  started again by three cycles with no lane locked, and no request with a
  recovery delay of zero;
* after an adoption, in sync and in containment, an active lane that is out
  of lock for 270 to 500 cycles, each shorter than the delay of 512, and then
  locks for 1 to 10 cycles with no flit received, again and again, compared in
  every cycle with the lost lanes that the rule of *Link protocol* gives, the
  request together with the first lost lane, a map without the lane, the
  request closed by the adoption of its map, the count started again by
  relocks in which flits are received for 20 to 60 cycles, and no request
  with a recovery delay of zero.

The 4-lane build runs the same tests and checks that nothing is requested or
granted, and that a lane dead from reset shows in ``lane_lost_o`` and
``lanes_short_o``. For an x8 to x4 switch requested by this side, the test checks that
``switch_done_o`` follows the partner's grant within the specification's
1,000 cycles, with a partner whose transmitter switches at most 40 cycles
after the module's. The degrade under full load with the partner's real loop
is measured by the top-level tests.
