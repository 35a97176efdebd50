Link protocol
=============

The link protocol keeps the two ends of the link in agreement on sequence numbers, credits, persistence and lane maps. It has no replay. An uncorrectable flit or a sequence gap stops delivery at the last clean flit, fences the media side there and resynchronizes both ends in control flits. Both ends run the rules in this chapter. Where the host end behaves differently, the text says so.

In this chapter *sequence* means the 12-bit flit sequence number, and every comparison of two sequences is modulo 4096. *Clean* means that the flit passed correction and the CRC. A clean flit can still carry viral. The slot buffer, the commit port and the media streams are those of the module. The host end has the same link rules, and its persistence and poison handling is specified here from the view of the link.

Fields
------

The protocol uses the following fields. Widths are in bits.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Use
   * - header type
     - 2
     - NOP, payload or control
   * - header sequence
     - 12
     - every flit, control and NOP flits included, takes the next sequence
   * - header viral
     - 1
     - set in every flit that leaves a side which is not active
   * - header slot valid and class
     - 3 x 3
     - one valid bit and class per slot
   * - credit returns
     - 3 x 8
     - credits returned per class (request, response, persistent flush)
   * - reconfiguration opcode
     - 4
     - none, request, grant, reject, switch announcement
   * - lane map
     - 8
     - map of the reconfiguration message
   * - sequence argument
     - 12
     - request number, switch sequence or rejected request number
   * - control: next sequence
     - 12
     - sequence of the carrying flit plus one
   * - control: last clean sequence
     - 12
     - last clean sequence received by the sender in the current episode
   * - control: cold start
     - 1
     - the sender has come out of reset, and the last clean sequence is void
   * - control: acknowledge
     - 1
     - the sender holds a message of the current episode from its partner
   * - control: episode
     - 8
     - containment episode number
   * - control: credit grant
     - 3 x 9
     - credits granted per class for the first flits after resync
   * - marker: lane map
     - 8
     - map of the flits that follow the marker
   * - marker: recovery request and map
     - 1 + 8
     - recovery remap carried lane by lane

The receiver ignores viral and the credit returns of a control flit. The reconfiguration message of every clean flit is read in every link state, so an agreed switch is never missed.

Link states
-----------

.. list-table::
   :header-rows: 1

   * - State
     - Sent at each flit boundary
     - Received flits
   * - locking
     - viral NOP flits
     - none decoded until the receive lanes lock
   * - drain
     - viral NOP flits
     - dropped, reconfiguration messages read
   * - contain
     - viral NOP flits
     - dropped, reconfiguration messages read
   * - sync
     - control flits
     - resync rules below
   * - active
     - payload, NOP or control flits
     - checked and delivered

``viral_o`` is high in every state but active. The packer accepts and discards every slot of the media response stream in locking, drain, contain and sync, and counts them.

Active state
------------

A received flit is checked against the expected sequence. A clean flit at the expected sequence without viral is delivered: its credit returns are added to the transmit credits, its slots are written to the slot buffer, the expected sequence advances and a commit token is presented. A clean control flit at the expected sequence only advances the expected sequence, unless its episode number is newer than the own one (see Episodes).

The following trigger containment:

- a flit that is uncorrectable or fails the CRC;
- a flit whose sequence is not the expected one;
- a clean NOP or payload flit with viral set;
- a clean control flit with a newer episode number;
- a protocol error (bad type, bad opcode, a slot beyond the credits of its class);
- loss of lock on a lane of the receive map;
- a software request.

Commit and fence tokens
-----------------------

A commit or fence token covers every write slot that was delivered on the media request stream before the token is accepted (the cycle with ``commit_valid_o`` and ``commit_ready_i`` both high). The media controller never compares sequences to decide what a token covers. ``commit_seq_o`` reports the flit sequence of the latest slot delivered when the token was raised, for logging only, because a write can wait in the media controller while the 12-bit sequence wraps. The rule is safe because only slots of clean flits at or below the last clean sequence ever enter the slot buffer.

.. list-table::
   :header-rows: 1

   * - ``commit_fence_o``
     - ``commit_cold_o``
     - Token
     - Media action before ``commit_ready_i``
   * - 0
     - 0
     - commit
     - may make persistent every write delivered so far
   * - 1
     - 0
     - fence
     - makes persistent every write delivered so far and offers every response it owes
   * - 1
     - 1
     - cold fence
     - drops every write not yet persistent and offers every response it owes

``commit_cold_o`` and ``commit_fence_o`` are stable while ``commit_valid_o`` is high, and ``commit_seq_o`` is ignored when ``commit_cold_o`` is set. A commit token is raised whenever a slot has been delivered since the last accepted token, and a token that waits covers the slots delivered meanwhile. A write delivered after a token was accepted is therefore covered by a later token, and the media side never needs a token before it accepts a slot.

Containment
-----------

On a trigger a side records its last clean sequence ``L`` as the expected sequence minus one and enters contain. A trigger in the same cycle as a clean verdict follows that verdict, so the flit counts as clean and its slots are written. The flit that triggered and every later flit are dropped. Slots already in the slot buffer, and slots of clean flits at or below ``L`` between the flit check and the buffer, are delivered normally. A side that was active also records its payload stop, the sequence of its next transmitted flit.

The fence is presented once the slot buffer is empty and no slot is left between the flit check and the buffer. When the media side accepts it, the side enters sync. On that entry the credit grant of every class is frozen at the current limit, the owned credits are set to the frozen grant and the pending returns are dropped. The transmit credits are void until the partner's grant is held.

Episodes
--------

Every side keeps an 8-bit episode number, zero after reset. A trigger raised by the side itself increments it. A side that enters contain because of a control flit with a newer number takes that number. A number is newer when it differs from the own number by 1 to 127 modulo 256, and older when it differs by 129 to 255. A control flit with an older number has no effect beyond advancing the expected sequence of an active side, and a side in drain, contain or sync that receives a newer number takes it. The two sides never differ by more than one.

The episode number is needed because a fence can be accepted before the first flit after a trigger is sent. The partner then sees only control flits, in which viral is ignored, and without the number it would stay active while the other side waits in sync.

Resync
------

In sync a side sends a control flit at every flit boundary. Its message carries its next sequence, ``L`` (or the cold-start flag after reset), the acknowledge flag, the episode number and the frozen grant. The acknowledge flag is set when the side holds a message of the current episode from its partner. A side has sent its acknowledge once a control flit with the flag set has left it.

.. list-table::
   :header-rows: 1

   * - Received in sync
     - Action
   * - uncorrectable or CRC-failed flit
     - dropped, no new fence
   * - control flit, older episode
     - ignored
   * - control flit, newer episode
     - takes the number, clears the held message and the sent acknowledge, stays in sync and then treats the flit as one of the current episode
   * - control flit, current episode
     - holds the message (the latest one replaces an earlier one), completes the outstanding transactions on the first one, then leaves if the message has acknowledge set and the own acknowledge has been sent
   * - NOP or payload flit without viral at the announced sequence, message held
     - leaves sync and processes the flit as the first flit after resync
   * - NOP or payload flit without viral at any other sequence, message held
     - dropped, then a new trigger with ``L`` set to the announced sequence minus one
   * - any other NOP or payload flit
     - dropped

The announced sequence is the next sequence of the latest held message. The restart in the second last row catches a lost control flit with acknowledge set, after which the partner sends only NOP and payload flits at a later sequence than announced. A restarted side sends viral NOP flits until its fence is accepted and then control flits with the new episode number, so the partner leaves the active state again.

On leaving, a side sets its transmit credits to the partner's held grant and its expected sequence to the partner's announced sequence, clears the cold-start flag and viral, and enters active. Its owned credits stay at the frozen grant. Limits that took effect while the side was in sync are applied after leaving as an ordinary repartition, so the two sides never use different grants. Limits that took effect in contain, before the fence was accepted, are already part of the frozen grant. Control flits that arrive after a side has left only advance its expected sequence.

Completion of outstanding transactions
--------------------------------------

On the first message it holds in an episode, a side completes every transaction that it sent and has no response for. A cold-start message completes all of them as poisoned. Otherwise the flits lost in the episode are those after the partner's ``L`` and before the own payload stop. Let ``D`` be the payload stop minus ``L`` modulo 4096. If ``D`` is below 2048 the lost flits are ``L`` + 1 to the payload stop minus one, and otherwise ``L`` is at or past the stop and no flit was lost. A write sent in a lost flit is completed as poisoned and any other outstanding write is taken as persistent. A write after which the side has sent 2048 flits in the active state is never in the lost range, because the partner triggers within a few flits of receiving it. Without this ageing a write that waits for its response while the sequence wraps would be poisoned although it is persistent.

Completing on the first held message, and not on leaving sync, matters when the partner restarts containment before this side leaves. ``L`` of the new episode is then past the writes lost in the first one.

Bring-up
--------

After reset a side first enters drain with the cold-start flag set. In drain the commit port presents a cold fence (``commit_fence_o`` and ``commit_cold_o`` both high), so the media side drops its uncommitted work while the lanes lock. When the media side has accepted it, the side waits in locking until its receive map is adopted, then enters sync with episode number zero and sends the cold-start flag in every control flit until it leaves sync. The resync rules are those above. The models start from drain with the lanes locked, so the order of drain and locking is not part of what they check.

Every marker names the lanes of its map, and a map is adopted only once all of them are locked, so a receive lane that never locks would hold a side in bring-up for good. Before its first adoption a side therefore treats a lane as missing when the map in the last good marker of some locked lane names it and it is not locked itself. The side counts cycles from the first one in which some lane is missing. From the cycle 1,536 cycles after that one (the lock bound) up to the adoption, every lane that is missing counts as lost. A missing lane that locks does not stop or clear the count, because a lane that locks and loses its lock again before every adoption boundary would otherwise restart it without end. The count is cleared only by the adoption and by a cycle in which no receive lane is locked, as when the partner is reset. Once a lane counts as lost, the side raises its recovery request in its markers, with a map of four locked lanes, as it does for an active lane lost past the recovery delay (see *Lane switch*). The partner switches its transmitter to that map at its next marker, and the side adopts the map from the markers and goes on to sync. The bound is two x4 marker periods with about 440 cycles to spare (a marker period is about 274 cycles at x8 and 548 at x4 with a PHY that takes 15 words in 16). A good lane whose first markers were hit by a burst locks two marker periods after the others, so it must not count as lost within that time. A longer bound would break the bring-up figure of *Interface specification* (section *Performance*) when the block alone is reset while the host sends on an x4 map, because the lanes then lock only on the second x4 marker and the answer waits for the host's next x4 marker. A lane that locks but trails the other lanes by more than the receiver can deskew can never be read with them either, so from the first marker boundary at which the receiver finds it late until it loses lock it counts as not locked, for these rules and for the choice of a recovery map.

After the first adoption the rules of *Lane switch* apply in every link state, bring-up included. A lane of the adopted map that is lost before the link is active is therefore remapped after the recovery delay, and the loss triggers no containment, because containment starts only from the active state.

A side with fewer than four usable receive lanes (locked and enabled) cannot name a recovery map. It stays in bring-up and asks for a map as soon as four lanes are usable, with no reset. A side cannot see its own transmit lanes. When the partner loses one of them from reset, the side adopts the partner's map, enters sync and waits there until the partner's recovery request arrives, which it answers as in any other state. If the partner has fewer than four usable receive lanes, the side waits in sync until the partner has four, and its resync time-out reports the wait.

Both ends follow these rules. The host must apply the same lock bound to its own receive lanes, and must answer a recovery request from the module in every link state, before its own first adoption included. A side whose recovery remap is turned off (for the module, ``RECOVERY_DELAY`` at zero) makes no request, so a lane that never locks then holds it in bring-up until the lane locks or recovery is turned on.

Timeouts
--------

If the media side does not accept a fence, or sync does not end, within the timeouts in the CSRs, the side stays where it is, logs the cause and raises the interrupt. No state is left on a timeout.

Credits and repartition
-----------------------

Each direction has its own credits. The receiver owns a number of credits per class, and the sender may send one slot of a class for each credit of that class it holds. For every class and every direction the following equality holds at the end of every cycle, after all events of that cycle, from the cycle in which the later of the two sides leaves sync until the next fault:

    sender's credits + slots in flight + entries held + credits pending + returns in flight = credits owned

.. list-table::
   :header-rows: 1

   * - Term
     - Side
     - Counts
     - From
     - Until
   * - sender's credits
     - sender
     - credits the sender may still spend
     - the grant loaded on leaving sync, or the delivered verdict of a flit whose returns it adds
     - the sender accepts a slot of the class
   * - slots in flight
     - both
     - slots the sender has accepted
     - the accept
     - the delivered verdict of their flit at the receiver
   * - entries held
     - receiver
     - slots of delivered flits in the slot buffer
     - the delivered verdict
     - the slot leaves on the media request stream
   * - credits pending
     - receiver
     - credits freed or grown and not yet put into a flit
     - the free or the growth step
     - the flit boundary at which the packer takes them
   * - returns in flight
     - both
     - credit returns in flits the receiver has formed
     - the flit boundary
     - the delivered verdict of that flit at the sender
   * - credits owned
     - receiver
     - credits of the class the receiver owns
     - the frozen grant on leaving sync, or a growth step
     - a withheld free

Every event moves credits from one term to the next in the same cycle, except a withheld free, which takes one entry from held and one credit from owned, and a growth step, which adds one credit to pending and one to owned. The sum therefore changes only with owned. A fault is a NOP or payload flit that an active receiver does not deliver (an uncorrectable, CRC, sequence, protocol or viral verdict, or a flit lost on the lanes), a trigger of either side for any other reason, or a reset of either side. The equality holds through repartitions, limit commits and lane switches, which are not faults. A side that leaves sync starts with the partner's grant as its credits, its frozen grant as owned, an empty buffer apart from the slots of a flit that ended resync, and nothing pending. Every credit that the side leaving first frees or grows before its partner leaves reaches the partner in the flit that ends the partner's resync or in a later one, so the equality holds from the cycle in which the later side leaves.

The sum of owned credits over the classes never exceeds ``SLOT_DEPTH``. A slot that leaves the buffer frees one credit of its class. If the class owns more than its limit at the start of that cycle, the credit is withheld and ownership drops by one. Otherwise it becomes pending. In every cycle in which a class owns less than its limit and the classes together own less than ``SLOT_DEPTH``, the lowest-numbered such class grows by one credit, which becomes pending. At a flit boundary the packer puts every pending credit into the flit, at most 255 per class, and a credit freed in the boundary cycle stays pending for the next flit. Control flits carry no returns.

A shrink finishes when the class owns no more than its limit. Only a slot leaving the buffer can be withheld, so a shrink finishes only as the sender spends the credits of that class, and a shrink of a class without traffic stays unfinished. Until then the sender can hold more credits of the class than the receiver's new limit, and the buffer still cannot overflow, because the sender holds no more than the receiver owns. The sender's credits equal the receiver's limit only when the repartition has finished and no slot, entry, pending credit or return of the class is left.

Lane switch
-----------

A switch changes the lane map of both directions. The requester asks for a map, the granter answers, and each transmitter switches at its own switch sequence. The switch sequence of a side is the first flit after an alignment marker at least the switch margin ahead of the flit being formed. The marker before that flit carries the new map, and the receiver adopts the map at that marker and counts flits by position from there, so a receiver never decodes a flit with another map than it was sent with.

.. list-table::
   :header-rows: 1

   * - Message
     - Lane map
     - Sequence argument
     - Repeated
   * - request
     - requested map
     - request number, the sequence of the first flit that carried this request
     - in every flit until a grant for the map or a reject of this number is received
   * - grant
     - granted map
     - granter's switch sequence
     - in every flit until the announcement is received or a marker from the requester carries the granted map
   * - switch announcement
     - granted map
     - requester's switch sequence
     - in every flit up to its switch sequence
   * - reject
     - unused
     - rejected request number
     - one flit, sent ahead of any other message in that flit

A side is idle, requesting, granting or switching.

.. list-table::
   :header-rows: 1

   * - Received message
     - Side
     - Action
   * - request with a number the side has rejected before
     - any
     - reject again
   * - request for the map that is both the transmit and the receive map
     - idle or module requesting
     - reject and remember the number
   * - request
     - idle and active
     - grant, switch the transmitter at the own switch sequence
   * - request
     - module requesting
     - drop the own request and grant the host's map
   * - request
     - host requesting
     - none, the module yields
   * - request for the map being switched to
     - granting or switching
     - none
   * - request
     - otherwise
     - reject and remember the number
   * - grant for the requested map
     - requesting
     - switching, announce the own switch sequence
   * - switch announcement, or a marker with the granted map
     - granting
     - the requester is heard, the grant stops
   * - reject of the own request number
     - requesting
     - idle

Any other message has no effect. A request is rejected when the side is not active, when a switch is in progress, or when a lane of the map is not locked. A side asks only for a map whose lanes are all enabled and locked at its own receiver, because it must receive the partner on that map, and the granter checks its own receiver in the same way. The requester accepts a grant even when the granter's switch sequence has passed, because each transmitter switches on its own sequence. A switch that was already granted goes ahead through containment, because both transmitters switch by position.

A switch is in progress at a side from the grant or the request until both directions use the new map, that is, until its own transmitter has switched and its receive map is the new map. The granter also waits until the requester is heard. A side whose transmitter switches before the partner's therefore stays busy after its own switch until the partner's switch marker arrives, and a side whose partner switched first has no such window. A request for another map that arrives in this window is rejected as during any switch in progress, in the granter and in the requester role, and its number is remembered. A request for the map being switched to is ignored, because it can be a copy sent before the requester heard a lost grant. The requester goes idle on the reject and may ask again under a new number, which is granted once the window has closed. The window closes when the partner's switch marker arrives, which the switch sequences fix by position once the grant has been received, or when a recovery remap or a reset of the partner ends the switch (see below). The side stays busy until its receive map has followed so that a new request is checked against the map that the partner sends with, and so that at most one switch is in flight in each direction.

When an active lane stays lost past the recovery delay, or before the first adoption a lane stays missing past the lock bound (see *Bring-up*), the recovery request and its map travel in the alignment markers. The partner switches its transmitter to that map at its next marker, whatever its link state, and the side adopts it from the markers and relocks. Containment runs as for any other trigger, and resync follows the relock.

The recovery delay is counted in cycles from the first one in which a lane of the active receive map, or of the map that the active lanes announce, is not locked. A lane that relocks does not stop or clear the count, because a lane that locks and loses its lock again before every marker boundary would otherwise restart it without end and hold the link in sync or contain. The count is cleared only when a flit is received while every such lane is locked, which shows that the map is read again. Once the count has reached the delay, every such lane that is not locked counts as lost, and the side raises its recovery request. A relocked lane is read at the next marker boundary, so a lane that keeps losing its lock before the boundary counts as lost at most the recovery delay plus one marker period after its first loss of lock. With the module's default delay of 512 cycles that is about 786 cycles at x8 and 1,060 at x4.

A side answers a recovery request once. It answers again only after it has received a marker without the request or with another map. The request is still shown in the markers until the first marker after it was met, and a switch agreed in that time must not be undone by a second answer, which would end that switch at one side only.

A side that receives a control flit with the cold-start flag ends any switch in progress, with no switch completed, because the partner has been reset and has dropped the switch. A switch of its own transmitter that is already planned still lands at its marker.

While its recovery request is up, a side chooses the map again when a lane of the requested map loses lock, and its markers carry the new map. A recovery remap ends a granted switch at both sides, with no switch completed. The partner ends any switch in progress when it takes the recovery request, and a switch of its transmitter that was planned and not yet made is replaced by the recovery map at the next marker. The side that asked ends a granted switch when its receive map is the recovery map, and a request of its own that still waits for an answer goes on. The second rule matters because the partner has given up the switch, so the receive map would never become the map of the switch and every later request would be rejected.

Model checking
--------------

The protocol was model-checked with three Murphi models, run by ``make model`` outside CI. Each run must report no error within five minutes on two verifier threads. The containment model runs twice, once at the sizes below for safety and deadlock, and once with one class and no limit change for liveness. The verifier proves liveness in a pass on one thread after the search, and at full size that pass takes the run past five minutes. Each rule choice is a boolean constant in its model. ``make model-variants`` sets each one to false in a copy, which restores the rule of the plan or of an earlier draft, and requires a counterexample, so every rule below is shown to matter. The switch model's ``BUSY_UNTIL_RECEIVED`` is the exception. Set to false, it lets a side go idle once its own transmitter has switched. The invariant of an idle side with one map in both of its directions is then not checked, and the other properties still hold, because the rule is chosen for the checks of later requests. It is therefore not among the variants.

.. list-table::
   :header-rows: 1

   * - Model
     - Covers
     - Sizes
     - Properties
   * - ``contain.m``
     - bring-up, containment, fence, resync, episodes, credit returns and repartition, host writes and their completion
     - 2 classes, 4 slots, 2 credits per class, sequence modulo 8, episode modulo 4, 1 host write in the first class, 1 flit in flight per direction, skew of 1 flit, either 1 uncorrectable flit from module to host or 1 lost flit from host to module, 1 software request at the module, 1 limit change while the module is in sync, at most 2 flits sent between a trigger and the fence
     - in-order exactly-once delivery, poisoned writes never committed, persistent writes committed, credit conservation, owned credits within the buffer, episodes within one, no deadlock; return to active from every state in a second run with 1 class and no limit change
   * - ``switch.m``
     - request, grant, reject, announcement, collision, uncorrectable flits and containment during the switchover
     - 3 lane maps, marker every 2 flits, margin 1, sequence modulo 4, 1 request per side, 2 uncorrectable flits
     - flits decoded with the map they were sent with, one map in both directions when neither side switches, an idle side with one map in both of its directions, every switch settles
   * - ``pipeline.m``
     - verdict, slot staging and buffer writes, fence condition, credit returns at flit formation, withholding, limit change at a flit boundary
     - 2 classes, 4 slots, 2 slots per flit, a flit every 3 cycles, 2 triggers
     - no slot after ``L`` staged, fence only with nothing left to write, credit conservation cycle by cycle, return to active

The models leave out the following: the locking state and lane lock, lanes that never lock and the lock bound, mid-traffic reset of one side (bring-up is checked from reset of both), slot payloads and metadata, the module's own writes to the host (and with them the last clean sequence, cold-start flag and grant in the host's control flits), responses (a write completes at the host only through resync), writes in the second class, software requests at the host, uncorrectable flits from host to module and lost flits from module to host (the rules are the same at both ends), reads, the third class, recovery remap through the markers (before and after the first adoption), slow fences (the containment model sends at most two viral flits before the fence is accepted), the timeouts and sequence widths above the model sizes. The containment model uses a lost-range and ageing threshold of 7 flits in a sequence space of 8 in place of 2048 in 4096. This is sound because ``L`` is at least one flit behind the payload stop whenever a write is outstanding, and the model finds no misclassified write at that size. At a sequence space of 4 with a threshold of 3, a lost range of two flits and ``L`` one flit past the stop give the same difference, and the model takes a lost write as persistent, so the sequence space stays at 8. Limit changes in the active state are checked only in the pipeline model. The switch model replaces the resync handshake with one step once both sides are in contain.

The liveness run of the containment model leaves out the second class and the limit change in sync, which the safety run holds. Within ``make model`` a return to active is therefore not checked with a second class growing its credits, with a limit change waiting to be applied after resync, or with a grant frozen at changed limits. It keeps the two flits between a trigger and the fence. ``make model-liveness-full`` runs the liveness check on the full configuration with a limit of 20 minutes, outside ``make model``.

The lock bound and the recovery request before the first adoption change none of the rules that the models hold, because the models leave out lane lock and the recovery remap.

A field that a state does not use is left undefined (for example the payload stop and the sequence of a write once the write is completed, and the pending returns in contain), so that states differing only in such a field count once. Nothing that a rule or property reads is removed this way, and the verifier stops on any read of an undefined field. This took the containment model from about 74.6 million states to 15,110,930 and the switch model from 1,226,618 to 586,550, at the same sizes.

The results below were measured by ``make model`` with two verifier threads, on a machine shared with other builds (load average about 20 on 8 cores), and by ``make model-liveness-full`` on the same machine. Times are the verifier's own.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time
     - Result
   * - ``contain.m``, safety and deadlock
     - 15,110,930
     - 209 s
     - no error
   * - ``contain.m``, liveness
     - 3,322,152
     - 70 s
     - no error, liveness included
   * - ``switch.m``
     - 586,550
     - 4 s
     - no error, liveness included
   * - ``pipeline.m``
     - 395,432
     - 29 s
     - no error, liveness included
   * - ``contain.m``, liveness at full size
     - 15,110,930
     - 436 s
     - no error, liveness included

The safety run of ``contain.m`` is the longest run of ``make model`` and its time depends on the load. The verifier that ``make model`` builds, run again under ``time`` at a load average of about 32, took 292 s with 269 s of processor time over its two threads. On two free cores it should take about half that processor time, which was not measured.

``make model-variants`` was run at the same sizes, and every variant gave a counterexample. The containment variants run without the liveness check, so a variant whose case is a hang shows the first error that the hang leads to.

.. list-table::
   :header-rows: 1

   * - Variant
     - Case
     - Counterexample
   * - ``contain.m``, ``FENCE_BY_DELIVERY``
     - fence after a wrap
     - write taken as persistent was not committed
   * - ``contain.m``, ``SYNC_RESTART``
     - last acknowledge lost
     - write taken as persistent was not committed (the module stays in sync and drops the host's flits until the host's sequence wraps to the announced one, and a write sent meanwhile is lost)
   * - ``contain.m``, ``EPISODES``
     - quick fence
     - credits not conserved (after a quick fence the host never sees the second episode and keeps its credits, while the module leaves sync owning its new limits)
   * - ``contain.m``, ``FREEZE_GRANT``
     - limit change in sync
     - credits not conserved
   * - ``switch.m``, ``MARKER_ALIGNED``
     - unaligned switch
     - flit decoded with another lane map than it was sent with
   * - ``switch.m``, ``GRANT_UNTIL_ANNOUNCED``
     - grant lost
     - an idle side with its two directions on different maps
   * - ``switch.m``, ``REQUEST_NUMBERED``
     - reject crossed by a grant
     - an idle side with its two directions on different maps
   * - ``switch.m``, ``MARKER_ANNOUNCES``
     - announcement lost
     - the switch never settles
   * - ``pipeline.m``, ``FENCE_WAITS_FOR_WRITES``
     - fence before the last writes
     - fence accepted with slots still to deliver
   * - ``pipeline.m``, ``FREE_AT_BOUNDARY_KEPT``
     - free at a flit boundary
     - credits not conserved

Counterexamples
---------------

Each case below was found by a model, with the rule of the plan or with an earlier draft of the rule in this chapter, and is the basis of a directed test. The cases restart before leaving and ``L`` past the payload stop came from drafts that have no switch in the models, so ``make model-variants`` does not reproduce them.

.. list-table::
   :header-rows: 1

   * - Case
     - What happened
     - Rule that fixes it
   * - fence after a wrap
     - A write waited in the media controller while the sequence wrapped, and the fence at ``L`` dropped it as later than ``L`` although the host took it as persistent.
     - Tokens cover every write delivered before acceptance, without comparing sequences.
   * - last acknowledge lost
     - The partner's control flit with acknowledge set was lost, the partner left and sent NOP flits at a later sequence, and this side stayed in sync for ever.
     - A NOP or payload flit without viral at another sequence than announced restarts containment.
   * - quick fence
     - The fence was accepted before the first flit after the trigger, the partner saw only control flits and stayed active, and the link hung.
     - Episode numbers in control flits, a newer number triggers an active side, acknowledge counts only in the current episode.
   * - limit change in sync
     - Limits were committed while both sides were in sync, the partner left with the first grant and the owner counted the new one, so credits were not conserved.
     - The grant is frozen on entry to sync and later limits become a repartition after leaving.
   * - restart before leaving
     - A side completed its writes on leaving sync with the ``L`` of a restarted episode, which lay past a write lost in the first episode, and took that write as persistent.
     - Outstanding writes are completed on the first held message of the episode.
   * - ``L`` past the payload stop
     - ``L`` of a restarted episode was ahead of the sender's payload stop, and a window taken from ``L`` to the stop covered almost the whole sequence space.
     - The lost range is used only when the stop minus ``L`` is below 2048, and writes age out of it.
   * - unaligned switch
     - A transmitter switched between markers, the last marker carried the old map and the receiver decoded the next flit with it.
     - Switch sequences are the first flit after a marker, and that marker carries the new map.
   * - grant lost
     - Every grant flit was uncorrectable, the granter switched its transmitter and rejected the repeated request as a switch in progress, and the directions stayed on different maps.
     - The grant repeats until the announcement is received and is accepted after the granter's switch sequence.
   * - reject crossed by a grant
     - A request was rejected during containment, a later copy of it was granted, and with a collision both sides ended up granting.
     - Requests carry a number, a rejected number is rejected again and never granted, and a reject takes the next flit ahead of any other message.
   * - announcement lost
     - The only announcement flit was uncorrectable and the granter waited for ever although the requester had switched.
     - A marker from the requester with the granted map counts as the announcement.
   * - fence before the last writes
     - A software trigger came while slots of a clean flit were still staged, the fence was presented with the buffer empty, and those slots reached the buffer after it.
     - The fence also waits until no slot is staged.
   * - free at a flit boundary
     - A credit freed in the cycle in which the packer took the pending returns was overwritten and lost.
     - The freed credit stays pending for the next flit.
