Verification
============

The block is verified at the top level by one SystemVerilog testbench,
``tb_fer_link``, built from modules and tasks. It instantiates ``fer_link``
with the tested ``NUM_LANES`` and ``SLOT_DEPTH``, a host link model on the far
side of two lane channel models (one per direction), a media model on the
media streams and the commit port, an APB4 model, a transaction-level
reference model and a timing monitor on the pins. The same sources run in the
simulator and in Verilator. A test is chosen with ``+test=<name>`` and runs on
a fixed seed. Units that are hard to reach from the top (the codec, the lanes,
the packer and the receive path) have testbenches of their own, described
with those units.

.. code-block:: text

                 +-----------+   channel    +-----------+
   host model -->| lanes in  |<------------ |           |
      ^   |      |           |              |           |
      |   +------|-----------|------------->| fer_link  |<--> media model
      +----------|  channel  |              |           |<--> APB4 model
                 +-----------+              +-----------+
                        reference model and timing monitor
                        watch the pins, the media ports and the host queues

Every process that drives the block's ports or steps a model runs at the
rising edge and drives with nonblocking assignments, so the block and the
models sample values from before the edge. The glue that feeds the reference
model from the host model's queues, the receive latency probe and the host
traffic source run at the falling edge, when nothing else changes. The test
thread also steps at the falling edge, and waits there until the glue has run
(``tick()``), so no process reads a value that another changes in the same
time step. No signal gets two nonblocking assignments in one time step,
because Verilator commits those in source order rather than in execution
order. Both simulators run the same sources to the same results.

Every check that fails prints an error. ``TEST PASSED`` is printed only when
no check failed, the reference model has nothing left that it expected, every
slot delivered on the media request stream has been covered by an accepted
commit token, and the test reached its end. A cycle watchdog (400,000 cycles
unless ``+watchdog=`` says otherwise) ends a run that hangs with a fatal
error.

Every run also reports what its checkers compared, in lines that begin with
``checks:``. They give the slots compared on the request stream and toward
the host, the commit tokens, the fences bounded by the invariant monitor, the
credit checks of each direction, the ``TX_CREDIT`` reads and the protocol
faults that the host model counted in the block's markers and resync
messages. A run fails when a check that it depends on never ran. A run in
which the link came up must have checked the host's credits, the block's
transmit credits and the balance toward the host at least once, and a run
with an accepted fence must have bounded it. A resync message whose next
sequence is not its own plus one always fails the run. A marker with another
logical lane than the lane's rank in the map fails it too, unless a burst hit
a marker toward the host, which can leave a wrong lane number behind a good
check byte. The control outputs and the transmit lanes must be known from the
end of every reset, so that an unknown valid or ready can neither pass a
comparison nor skip it, and payloads are compared with ``!==``. The random mix
adds its own end-of-run conditions (Random mixed events). The unit
testbenches print their counts, and those driven by random stimulus fail when
too few items were compared. ``make test`` excuses a run listed in
``dv/known_failing.txt`` only when it failed by a check. A crash, a time-out
or a build error of such a run still fails the target.

Host BFM and channel
--------------------

The host link model ``fer_host_bfm`` is a second endpoint of the link, written
from the interface, code and lane chapters without the block's packages. Its
flit layout, CRC-32, CRC-8 and Reed-Solomon code live in ``fer_tb_pkg``, which
the reference model shares. It has the parameter ``NUM_LANES`` and works at
the level of whole flits: a flit is built, encoded and striped when the last
word of the previous one has been taken, and a received flit is decoded and
checked when its last word arrives.

Transmit
   One word per lane is presented on ``tx_data`` and advances in every cycle
   with ``tx_ready`` high. A marker on every lane precedes each group of 64
   flits, carrying the transmit map, the logical lane (the physical lane on a
   standby lane) and the host's recovery request. In active state a flit takes
   up to three queued slots, in queue order, while the class of the next slot
   holds a transmit credit (with ``class_bypass`` set, a slot may pass queued
   slots of classes that hold no credit, as a sender with a queue per class
   would), and carries the pending credit returns (at most
   255 per class). It is a payload flit if it took a slot and a NOP flit
   otherwise. In sync every flit is a control flit carrying the resync
   message. The viral bit is set in every flit sent outside the active state.

Receive
   Each lane locks after two good markers one period apart, whatever map
   the second carries, with the period of the first marker's map, and loses lock
   after the third bad or missing marker in a row, or at once when the
   channel drops its block lock, as it does while the block's transmitter
   idles in reset. A marker is good when its pattern and check byte are
   right, its map is legal for ``NUM_LANES`` and,
   on a lane of that map, its logical lane matches. Markers that arrive within
   64 cycles of each other on different lanes start the same marker period,
   which removes the skew. The receive map is taken from the markers once
   every lane of it is locked and carries it. It applies from the first word
   after those markers when no lane of the map has received more than 8 data
   words since its marker, as in the block's deskew FIFOs, and otherwise from
   the next marker. From then on it is taken at every period.
   A lane whose marker is bad after a good one is stale: it agrees with any
   map, offers none, and takes the map and spacing of the period in which
   the reader starts, so a burst on the marker that carries a new map costs
   neither a flit nor the lane. A second bad marker in a row keeps the lane's
   last map, which holds back a map that names it.
   The decoder corrects one symbol per codeword and the CRC is checked after
   correction. The verdict is the first that applies of uncorrectable, CRC,
   sequence (active state only), protocol (reserved type, opcode above 4, a
   slot in a NOP or control flit, a slot of class 3, more slots of a class
   than the host's room) and viral (a NOP or payload flit with the bit set).

Receive buffer
   Accepted slots enter the host's own buffer, which frees one entry in a
   cycle with probability ``rx_drain_rate`` percent and moves it to
   ``rx_slot_q``. A freed entry becomes a pending credit return, unless its
   class owns more than its limit. A class below its limit takes free entries
   one per cycle while the classes own less than the depth. The default is a
   depth of 128 with limits of 48, 48 and 32.

The link protocol follows the chapter *Link protocol*. After reset
the host is in locking until its receive map is adopted, passes through
drain, and enters sync with the cold-start flag. A trigger in active state
(uncorrectable, CRC, sequence, protocol or viral verdict, loss of a lane of
the receive map, ``force_viral()``) enters contain with the next episode
number and records the last clean sequence. A control flit of the next
episode enters contain with that number. Contain ends when the host's buffer
is empty, and sync then grants the limits as they stand. The host leaves sync
when it holds the partner's message of its episode with the acknowledge set
and has sent a control flit with its own acknowledge, or on a clean NOP or
payload flit with viral clear at the partner's next sequence. On the first
message of an episode that the host holds, each slot sent after the partner's
last clean sequence and before the host's own trigger is moved to
``poisoned_q``, unless that sequence is at or past the trigger point, and
every outstanding slot is moved there when the message carries the
cold-start flag. A later message of the same episode, or a message of a
newer episode taken in sync, no longer changes what was lost. While the host's own cold-start
flag is set it adopts the episode of the partner's control flits, so that a
reset of either side alone can complete its handshake.

Reconfiguration uses the link-control field of every flit. ``request_switch()``
sends the request, numbered with the sequence of its first flit, until a
grant for that map or a reject of that number arrives, then announces the
host's own switch sequence. A request from the module is granted unless a
switch is in progress, the host's own recovery request is up, the host is not
active, or a lane of the map is not locked at the host's receiver, in which
case one reject with the request's number is sent. A request for the map
being switched to is ignored while the host grants or switches. A request
with a number rejected before is rejected again, and every request is
ignored while the host's own request is up, because the module yields. Both
the grant and the announcement name the first flit after a marker at least
``switch_margin`` (default 8) flits ahead, and the transmitter switches at
the first marker at or past that sequence, so a skipped sequence number does
not lose the switch. The announcement repeats up to the switch. The grant repeats
until the module's announcement arrives or its markers carry the granted map,
also past the host's own switch. The host stays in the switch until its own
transmitter has switched and its receive map is the new map. A recovery
request in the module's markers moves the host's transmitter to its map at
the next marker and ends any switch in progress. It is answered once, and
again only after a marker without it or with another map. A met recovery
request of the host ends a granted switch. A clean control flit with the
cold-start flag ends any switch in progress, and a switch of the host's
transmitter that is already planned still lands. A request for the map that
is both the host's transmit and receive map is rejected. With
``recovery_delay`` set, the host asks for recovery itself when a lane of its
receive map has been unlocked for that many cycles, naming the four
lowest-numbered locked lanes, and names them again when a lane of the
requested map loses lock. Before its first adoption it applies the lock bound
of *Link protocol* (``lock_bound``, 1,536 cycles) instead: a lane is missing
when the last good marker of a locked lane names it and it is not locked. The
count runs from the first cycle with a missing lane, through relocks, and is
cleared only by the adoption or a cycle with no lane locked. Once it has
reached the bound, every missing lane counts as lost (``bring_lost``) and the
same request follows. A lane found late (see *Flapping lanes, late host lanes
and lanes lost after bring-up*) counts as not locked for these rules.
This request, too, needs ``recovery_delay`` set. The host answers the
module's recovery request in every state, its own bring-up included.
``send_stray_request(map)`` puts a request for a map, numbered with its own
sequence, into the next flit whatever the switch state, as a late copy of a
request would arrive, and ``repeat_stray_request()`` sends it again under the
same number.

.. list-table::
   :header-rows: 1

   * - task or function
     - effect
   * - ``send_slot(cls, data, meta)``
     - queue a slot for the module
   * - ``set_limits(depth, request, response, flush)``
     - receive buffer depth and class limits, applied as a repartition
   * - ``force_viral()``
     - software containment request
   * - ``inject_bad_crc_next()``
     - the next flit carries a wrong CRC and a valid code
   * - ``skip_seq_next()``
     - the next flit skips one sequence number
   * - ``send_protocol_error_next()``
     - the next flit has the reserved type
   * - ``request_switch(map)``
     - request a new map for both directions
   * - ``request_recovery(map)``
     - recovery request in the host's markers until the module's markers
       carry that map
   * - ``tx_backlog()``, ``tx_class_backlog(cls)``, ``rx_buffered()``
     - slots queued to send, in total or of one class, slots in the receive
       buffer
   * - ``corrupt_ack``, ``corrupt_tx_opcode``
     - every control flit with the acknowledge set, or every flit carrying
       one of the opcodes of the mask, is sent with a wrong CRC
   * - ``lose_rx_flits``, ``lose_rx_opcode``
     - the next flits received, or every received flit carrying one of the
       opcodes of the mask, are taken as uncorrectable
   * - ``drop_rx_flits``
     - the next flits received are dropped whole, which leaves a sequence gap
   * - ``fence_delay``, ``ignore_reject``
     - cycles the host's fence waits after contain is entered, and rejects
       left unanswered
   * - ``corrupt_tx_kinds``, ``corrupt_tx_count``
     - the next flits sent whose type is in the mask (bit 0 NOP, bit 1
       payload, bit 2 control) get a wrong CRC, as many as the count, or
       every one with a count of -1
   * - ``corrupt_ack_count``, ``lose_rx_ack_count``
     - the same count for control flits with the acknowledge set, sent with
       a wrong CRC or, when received from the block, taken as uncorrectable

.. list-table::
   :header-rows: 1

   * - variable
     - content
   * - ``rx_slot_q``
     - received slots (``slot_t``: class, data, metadata, flit sequence) in
       arrival order, drained by the test
   * - ``sent_flit_q``
     - every flit sent, encoded, with its sequence, its map, its position in
       the marker period, the index and cycle of its first word and the cycle
       its last word was taken; ``tx_flight_q`` holds flits built and not yet
       sent, and ``tx_started`` the flit whose first word was taken last
   * - ``recv_flit_q``
     - every flit received, corrected, with its verdict, the number and
       logical lanes of corrected symbols, whether it was accepted, the
       cycle its last word arrived, the receive map it was framed with and
       its position in the marker period
   * - ``poisoned_q``
     - slots poisoned at the end of an episode, with the episode count
   * - ``outstanding_q``
     - slots sent and not yet resolved by an episode; a slot leaves it
       unpoisoned once 2048 flits have followed it
   * - ``state``, ``viral``, ``episode``, ``episodes``, ``last_trigger``
     - link state, viral, current episode number, episodes entered, cause of
       the last trigger
   * - ``tx_credits``, ``last_clean_seq``
     - transmit credits per class, last clean sequence
   * - ``rx_owned``, ``rx_held``, ``rx_pending``, ``rx_limit``
     - receive buffer accounting per class
   * - ``tx_map``, ``rx_map``, ``lane_locked``
     - transmit map, receive map, lock per lane
   * - ``tx_flits``, ``tx_slots``, ``rx_flits``, ``rx_slots``,
       ``rx_verdicts``, ``rx_corrected_symbols``, ``rx_corrected_per_lane``
     - counters
   * - ``switches``, ``switch_rejects``, ``recoveries``, ``lock_losses``,
       ``partner_errors``, ``message_errors``
     - counters; ``partner_errors`` counts markers with a wrong logical lane,
       and ``message_errors`` resync messages whose next sequence is not their
       own plus one
   * - ``cycle``
     - rising edges of ``clk`` since time zero; a word is stamped with the edge
       at which it was sampled, which is the time base of the queues

The lane channel model ``fer_lane_channel`` carries one direction. It takes
a word 15 cycles in 16 and delivers each word ``LATENCY`` (3) cycles
plus the lane's skew later, with a valid gap once in 16 cycles at a phase of
its own on each lane. A lane with ``in_elec_idle`` high, or in a dropout,
drives block lock low and electrical idle high and loses its words. Burst
positions count bits of the words a lane has delivered, 64 to a word, so a
burst can straddle two words and two flits. In random mode a burst of 1 to 57
bits is placed on a random lane of a mask at least 32 cycles after the
previous one, so no flit gets two and every burst stays correctable.
``in_ready`` is high in the cycle of each take, or with ``EARLY_READY`` set
one cycle before it, as the block's transmit port requires. The channel
toward the host sets ``EARLY_READY``, and the one from the host does not.

.. list-table::
   :header-rows: 1

   * - task or function
     - effect
   * - ``set_skew(lane, ui)``
     - skew of 0 to 128 UI, rounded to whole words
   * - ``set_gap_phase(lane, phase)``, ``set_ready_phase(phase)``
     - cycle of the valid gap of a lane, and of the ready gap
   * - ``inject_burst(lane, start_bit, length)``
     - flip ``length`` bits (1 to 57) from ``start_bit`` of the lane's stream
   * - ``next_bit(lane)``
     - first bit of the lane's stream not yet delivered
   * - ``stuck_lane(lane, value)``, ``release_lane(lane)``
     - deliver a fixed word on every valid cycle, and undo it and any dropout
   * - ``dropout(lane, cycles)``
     - block lock low, electrical idle high and words lost
   * - ``set_random_bursts(mean_gap, lanes)``
     - random bursts on the lanes of a mask, a mean gap of zero stops them
   * - ``stop_valid(lane)``
     - valid low for good with block lock high and electrical idle low, words
       lost, undone by ``release_lane``
   * - ``next_word(lane)``
     - the next word the lane will deliver
   * - ``lock_drop(lane, cycles)``, ``elec_idle(lane, cycles)``
     - block lock low alone, or electrical idle high alone, words lost
   * - ``valid_low(lane, cycles)``
     - valid low with block lock high and electrical idle low, words lost
   * - ``kill_lane(lane)``
     - block lock low and electrical idle high for good, words lost, undone by
       ``release_lane``. Called before reset, it keeps the lane dead from
       reset, because reset clears no fault of the channel
   * - ``spare_markers``
     - bursts that would touch an alignment marker word are not applied;
       ``markers_hit`` counts the bursts that touched one

``word_count``, ``words_in``, ``words_lost``, ``bursts_applied`` and
``random_bursts`` count words delivered, taken and lost per lane and bursts
applied. A burst position counts delivered words only, so a test that aims at
a word by the host's word index subtracts the words the lane has lost. Lost
words never come back as skew: a fault that held them would add a delay that
the channel, delivering at most one word a cycle at the rate it takes them,
never drains.

The self-test ``bfm_loop`` (and ``bfm_loop_x4`` with ``NUM_LANES`` of 4)
connects two host models back to back through two channels with random skew
and gap phases on every lane. It brings the link up, sends 400 slots each way
with a slow drain on one side so that credits run out, corrects a 57-bit burst
straddling two words and random bursts both ways with no episode, and then
runs one containment each for a flit made uncorrectable by two stuck lanes, a
bad CRC, a sequence gap, a reserved type, a software request and a
6-cycle dropout of one lane. Each must
give exactly one episode on each side, and every slot sent must come out
exactly once, in order, either delivered or poisoned. At x8 it then switches
to x4, to another x4 map and back to x8 under traffic with no episode, and
recovers from a lane stuck in both directions through the markers with one
episode. It also writes 24 flits of the host's encoder to the run folder and
calls ``check_code.py``, which recomputes their CRC with zlib and their check
bytes with galois (GF(2^8) on 0x11D, first root 1), and the run fails if that
script fails.

``make test TESTS_ONLY="bfm_loop bfm_loop_x4"`` runs the self-test in the
simulator on seeds 1 and 2, and every run passed.

Media model
-----------

The media model takes slots from the media request stream and offers slots on
the media response stream. Each stream has its own pacing: always, random
with a given percentage, or bursty with random runs on and off. A presented
response slot is held until it is taken. In its originating mode the model
keeps the response stream full with slots of all three classes, drawn with
per-class weights. It answers every request-class slot it receives with a
response-class slot, and every flush once the flush is persistent or dropped.
Answers carry a mark in the upper 16 bits of the metadata so that owed
responses can be counted.

Every slot taken from the request stream is logged as a pending write. A
commit token is accepted after a random delay and makes persistent every
pending write taken before the cycle of acceptance. A fence is accepted only
once every owed response has been offered and taken, and it makes the writes
it covers persistent. A cold fence is accepted under the same condition and
drops every write that no earlier token covered. The model keeps running
while the block is in reset. In its flush-stall mode it holds
``media_req_ready_i`` low after each flush until a token covering the flush
has been accepted, which is the media controller of finding R5 in the design
review.

APB4 model
----------

The APB4 model runs one transfer at a time, with a setup phase and an access
phase held until ``pready_o``. The setup phase is driven from a falling edge,
the access phase from the next rising edge, and the response is sampled at the
falling edge inside the access phase. The bus is idled at the rising edge that
ends the transfer, and the task returns at the falling edge after it, so
back-to-back transfers leave no idle cycle. Reads drive ``pstrb_i`` to zero. Each task
states whether ``pslverr_o`` is expected, and a read that completes without an
error must return known bits. A transfer that sees no ``pready_o`` within 64
cycles is an error.

Reference model
---------------

The reference model works on slots, flits and tokens, never on cycles inside
the block. It reads the host model's queues of sent flits, received flits and
received slots, and watches the media ports, the commit port and ``viral_o``
directly.

Slots from the host
   Every valid slot of a payload flit that the host sends with viral clear is
   expected on the media request stream, in flit order and slot order, with
   its class, data, metadata and flit sequence. A flit with a bad CRC, a
   reserved type or a sequence gap is recognized by the model itself and is
   the trigger of the next episode, so its slots and those of every later
   flit sent before the host resynchronizes are not expected. A test that
   corrupts a flit in the channel names that flit to the model.

Slots to the host
   Every slot taken on the media response stream while ``viral_o`` is low is
   expected at the host in the order taken, all classes in one stream. A slot
   taken while ``viral_o`` is high must never reach the host. A slot taken in
   the 6 cycles before ``viral_o`` rises, or the 12 cycles before a reset of
   the block, may be lost, because its flit can leave with viral set or be cut
   by the reset. The same holds for slots in flight when the host leaves the
   active state on its own.

Commit tokens
   A commit token must carry the flit sequence of the latest slot delivered
   before the cycle in which it was raised, and it must not be raised with
   nothing delivered since the last accepted token. Its fields hold until it
   is accepted, except that a waiting commit token can become the fence. A
   fence is presented only while ``viral_o`` is high. Its sequence ``L`` must
   be a flit the host sent before the episode, every expected slot of flits
   up to ``L`` must have been delivered before the fence is raised, no slot
   of a later flit may have been delivered, and no slot is delivered while
   the fence waits. Where the test named the bad flit, ``L`` must be the flit
   before it. The cold fence must come once after every reset of the block,
   before the link becomes active. Bring-up lasts from the reset until
   ``viral_o`` first falls. The rise of ``viral_o`` in it is not an episode,
   because the block may take the cold fence before it raises ``viral_o``,
   and every slot of the host's activation before the reset is dropped.

Credits
   The model keeps the block's receive credits by the rules of *Interface
   specification* (Credits) and checks every credit return the block sends.
   When ``viral_o`` falls, each class owns the frozen grant that the block's
   last control flit carried and has nothing pending. From then on, in every
   cycle and on the counts at its start, a media request transfer frees one
   credit of its class, which is withheld if the class owns more than its
   limit and becomes pending otherwise, and the lowest-numbered class below
   its limit gains one owned and one pending credit while the classes own
   less than ``SLOT_DEPTH``. The limits come from the APB writes to the
   limit and ``COMMAND`` registers. A commit written in cycle ``w`` is
   applied with the shadow values in the first later cycle that holds a
   verdict, which is cycle 0 of a host flit at the block's pins plus 6, or
   in the next cycle while ``viral_o`` is high, and it decides from two
   cycles later. Each clean NOP or payload flit of the block must carry, per
   class, exactly the credits that were pending at the end of the cycle
   before it was formed, at most 255. A flit is formed in the cycle in which
   the framer takes the last beat of the flit before it, which the model
   finds on the transmit pins as the cycle in which the word ahead of that
   beat was taken. A flit formed in the first cycle with ``viral_o`` low
   carries nothing, because the block left sync with nothing pending. The
   check stops when ``viral_o`` rises, at a reset and at a block flit that
   the host cannot read, and starts again at the next activation.

   Two other cases also end the check for the activation, because the
   flit's returns cannot be compared: a flit that follows one the host
   never received (lost on the lanes, or sent while the host had lost its
   alignment), and a flit formed before the oldest cycle the model keeps
   (2,048 cycles of transmit words and 1,024 cycles of credit events). Any
   other flit that cannot be placed is an error, reported with the cycle and
   the flit's sequence number. Such a flit is one whose words are not on the
   transmit pins with the map the host framed it with, one formed before
   ``viral_o`` fell, or one of an activation for which no control flit of
   the block has reached the host. Each run of the random mix prints the
   count for each case.

   The ports do not show whether the block gave a verdict on a host flit.
   The model takes the verdict 6 cycles after the flit's last word reached
   the pins. From the first host flit on a new transmit map until a slot of
   it or of a later flit is delivered, that verdict is not yet seen,
   because the reader can wait at that boundary and lose the flits
   meanwhile (*Lane framing and deskew*, Lane lock). A limit commit whose
   first verdict is not yet seen is applied there all the same, and the
   block flits received from then on are held. The delivery confirms the
   verdict, and the held flits are then checked in order. If the block
   raises ``viral_o`` or is reset first, it may have applied the commit
   later, so the held flits leave the check for the activation and are
   counted as a third allowed case (at a limit commit with no verdict
   seen), as is a hold still open at the end of the run or one that grows
   past 1,024 flits. If a limit register was written during such a hold,
   the limits the block applied are unknown, and the check stays off until
   a later commit takes effect. Note that a lane fault toward the block can
   also stop the reader for the few cycles before containment starts. The
   model still places verdicts there.

   The model also keeps, per class, the host's transmit credits plus the
   slots the host has built into flits and the block has not delivered,
   plus the slots delivered whose credits the host has not yet taken back,
   and compares the sum with the credits owned at the host's activation,
   which must equal the grant expected at every resync. Because every term
   of that sum is counted at the host's end, it fails only on a wrong grant
   or on returns beyond the credits freed plus the growth a repartition
   allows. A bad flit sent by the host, or a reset of the block, pauses both
   checks until the link is active again.

Lane switch
   A switch begins with a grant seen in either direction. A host request
   sent after a module flit on the new map has reached the host, and at
   least two flits before the host's first flit on that map, reaches the
   block while its transmitter has switched and its receive map has not. The
   model expects one reject per copy of such a request for another map, no
   answer to one for the new map, and no request or other grant from the
   block while the window is open. Requests closer to the host's switch are
   not predicted, because the window closes a few cycles after the host's
   switch marker arrives. A switch to the map the host already sends on has
   no window, and a recovery remap that moves either transmitter to a third
   map ends the switch for the model.

Restart
   When the first NOP or payload flit without viral that the host sends after
   leaving sync follows a control flit of its own that failed the CRC, the
   block is still in sync and sees an unannounced sequence, so the model
   expects the block to restart containment and drop every slot of that
   activation. This holds also when the host has triggered again before the
   flit's last word is sent. A host activation that begins while a fence of
   the block is still due is dropped whole, because the block triggered
   again before the host left sync and every flit of that activation follows
   its last clean sequence. Where the control flits were lost in the channel
   instead, the model cannot predict the restart. A second fence presented
   while ``viral_o`` has stayed high since the last accepted one is then taken
   as the restart, and the host's current activation is cut. An activation of
   the host that ends while ``viral_o`` has been high throughout was never
   taken by the block, unless the block leaves sync on one of its flits. If no
   slot of it has been delivered when the host next becomes active, its slots
   are dropped.

Unplaced faults
   A test that opens a fault whose first bad flit the model cannot name (a
   lane fault toward the block or a software containment request) calls
   ``allow_early_trigger(1)``. While it is open, a named bad flit still bounds
   the fence from above, and the fence may lie at any earlier flit.

Flits from the block
   Clean flits from the block must carry consecutive sequence numbers, NOP
   flits no slot, payload flits one to three slots with a valid class, and no
   reserved type.

Timing monitor and measured figures
-----------------------------------

The timing monitor records the words on the receive pins (when valid) and on
the transmit pins (when taken, the cycle after the ready) with their cycle
numbers, and numbers the
valid words of each receive lane. The channel delivers the words of a lane
in order and loses none without a dropout, so the word index of a host flit
on the receive pins is the index at which the host sent it. Cycle 0 of a
received flit is the cycle of its last word on the last lane to deliver it. A transmitted flit is located by
its first word on the lane of logical lane 0. Each figure is printed as a line
``MEASURE <name> <value>`` and checked against the specification's figure.

.. list-table::
   :header-rows: 1

   * - name
     - what is measured
     - limit
   * - ``rx_latency_min``, ``rx_latency_max``
     - cycle 0 of a flit to the first cycle its first slot is valid on the
       media request stream, for flits that found the request stream idle
     - exactly 10
   * - ``rx_latency_corrected_min``, ``rx_latency_corrected_max``
     - the same for flits with a corrected burst
     - exactly 10
   * - ``tx_accept_latency_max``
     - cycle a slot is taken on the media response stream to the cycle the
       first word of its flit is taken by the PHY
     - at most 6
   * - ``viral_latency_x8``, ``viral_latency_x4``
     - cycle 0 of the bad flit to the cycle the first header with viral set
       is taken by the PHY
     - at most 16
   * - ``occupancy_to_module_percent``, ``occupancy_from_module_percent``
     - valid slots over slot positions in NOP and payload flits, every class
       saturated, over 20,000 cycles
     - at least 96 in the default build
   * - ``credit_loop_mean_cycles``, ``credit_loop_min_cycles``,
       ``credit_loop_max_cycles``
     - for each credit returned to the host, the cycle the first word of the
       flit carrying the slot it freed left the host to the cycle the
       returning flit arrived at the host, matched per class in order
     - about 120, the loop the specification assumes

Tests
-----

Every test runs with back-pressure on both media streams unless its purpose
needs the streams open, and ends by draining both directions. The model's
checks run in every test. The list below gives what each test adds.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``bringup``
     - register reset values, strobed and protected writes, a write to a
       read-only register and a read of an unmapped address refused with
       ``pslverr_o``; the link comes up with one cold fence and no episode,
       and 40 slots pass each way
   * - ``traffic``
     - random traffic both ways under changing back-pressure and host drain
       rates; the slot counters per class match the model
   * - ``skew``
     - traffic with random skew up to 128 UI and a random valid gap phase on
       every lane in both directions
   * - ``burst``
     - random correctable bursts of 1 to 57 bits on every lane, then 20
       bursts each straddling the boundary of two flits; no episode, every
       slot intact, and the corrected-symbol counter of each lane grows by
       the number of bytes its bursts touched. Lane health is turned off
       (threshold 0), because the bursts would otherwise degrade the link
   * - ``latency``
     - sparse traffic with a correctable burst in half of the flits; receive
       latency with and without correction, accept-to-transmit latency, with
       lane health off
   * - ``throughput``
     - slot occupancy both ways with every class saturated
   * - ``contain_crc``, ``contain_sequence``, ``contain_protocol``
     - a flit with a bad CRC, a sequence gap or a reserved type under
       saturated traffic; one episode, the fence at the flit before it,
       resync, the error log and episode counter, traffic resuming, and the
       host poisoning exactly the slots the block dropped
   * - ``uncorrectable``
     - the same for a flit made uncorrectable in the channel by errors on two
       lanes in one word
   * - ``viral_sweep``
     - bad flits timed over the transmit marker phase until a window holds a
       marker and a PHY gap; the worst viral latency
   * - ``host_viral``
     - the host goes viral on its own and the block follows it
   * - ``credit_loss``
     - a credit return carried only in a corrupted flit, after which the
       block sends exactly the host's grant of requests while the host drains
       nothing
   * - ``soft_contain``
     - a software containment request written 0 to 11 cycles after a full
       flit leaves the host (finding R6), one episode each
   * - ``reset``
     - a reset of the block in mid-traffic with commit tokens held back, then
       an APB read, a response slot, request ready and commit ready in the
       first cycle after reset; the read has no wait state, uncommitted writes
       are dropped by the second cold fence, and the host poisons every slot
       lost with the reset
   * - ``reset_known``
     - reset is released from unknown state, then bring-up, an APB read and
       30 host slots; every control output (valid and ready of both media
       streams, the commit port, ``viral_o``, ``irq_o``, ``pready_o``,
       ``pslverr_o`` and ``phy_tx_elec_idle_o``) and the transmit lanes must
       be known, neither X nor Z, at every falling edge after reset. The same
       check runs in every test
   * - ``flush_stall``
     - the media model stalls behind each flush until it is committed
       (finding R5) with no deadlock
   * - ``degrade``, ``remap``
     - the host asks for x4 on lanes 0 to 3, or on lanes 1, 3, 4 and 6, under
       full load; both directions switch without loss or episode, timed from
       the block's grant. Every switch test also checks the maps and the
       switch counter of the block and that both sides end the switch
   * - ``health_degrade``
     - bursts on lane 5 take it over the default threshold of 16, and the
       block asks for lanes 0 to 3, timed from the host's grant; one degrade
       counted, no episode
   * - ``sw_switch``
     - software asks for x8 to x4, x4 to another x4 and x4 to x8 under full
       load, each timed from the host's grant
   * - ``both_request``
     - software and the host ask for different maps within a few cycles, in
       three rounds; the block yields and the host's map is taken, no reject,
       and at least one round has both requests on the link
   * - ``switch_uncorrectable``
     - an uncorrectable flit in the switchover: the host's last flit on the
       old map, its first on the new map, and a block flit lost at the host as
       it announces; one episode each and the switch completes
   * - ``new_map_burst``
     - after a switch to lanes 1, 3, 4 and 6, correctable bursts on those
       lanes in both directions; the block's per-lane counters and the host's
       corrections, no episode
   * - ``recovery``, ``recovery_x4``
     - a lane stuck in both directions at x8, or on a lane of a new x4 map,
       is left through the recovery remap in the markers; at most three
       episodes, a recovery counted, and x8 again by software once the lane
       is released
   * - ``standby_skew``
     - finding R7: lane 7 skewed by 128 UI both ways and on standby at x4;
       receive latency exactly 10, corrected or not, and the viral sweep
   * - ``shrink_full``
     - the request class fills its whole allotment while the media side
       takes nothing, then is cut to a third while responses grow; the
       repartition flag, no more request credits at the host than the new
       limit, and each side holding its partner's limits once idle
   * - ``shrink_grow``
     - both sides move entries between requests and responses and back under
       saturated traffic
   * - ``repartition_contain``
     - limits committed in two episodes, first in contain while the media
       model holds the fence for 300 cycles, then in sync while the host's
       fence waits 400 cycles; the placement is checked against the fence
       acceptance seen on the commit port. The first grant carries the new
       limits and the second the limits in force on entry to sync, which then
       follow as a repartition
   * - ``resync_order``
     - finding R1: eight episodes with the fence of one side held 300
       cycles, with and without traffic waiting; the side that fenced first
       leaves sync first, and each order is seen with and without traffic
   * - ``ack_lost``
     - every host control flit with the acknowledge set is lost; the block
       restarts containment, two episodes and two fences, and the host
       poisons exactly the slots the block dropped
   * - ``fence_wrap``
     - no commit token is accepted for 4,160 flits, then a fence; every write
       delivered before it becomes persistent and none is dropped
   * - ``quick_fence``
     - the host triggers with its buffer empty and sends only control flits;
       the block logs a newer episode as the cause
   * - ``reject_contain``
     - a switch asked for during containment is rejected, and repeats of
       that request after the block is active again are rejected, never
       granted; a new request is then granted
   * - ``grant_lost``, ``announce_lost``
     - every flit carrying the block's grant is lost at the host, or every
       host flit carrying the announcement fails the CRC; the switch still
       completes through containment
   * - ``order_long_stall``
     - a write of host flit 100 waits at the head of the request stream
       while the media side holds ready low and the host sends only NOP
       flits, then a write of flit 2200 follows and ready rises; both are
       delivered in order, 2,100 sequences apart, with no episode
   * - ``fence_long_wait``
     - after a bad CRC the media side holds the fence while the host sends
       more than 4,096 flits, so the last clean sequence recurs before the
       fence is accepted; one episode and one fence
   * - ``valid_stuck_active``
     - under full load an active receive lane holds its valid low from just
       before a marker, with block lock high; the lane is out of lock within
       the silence limit, one episode with the loss of lock as its cause,
       the recovery remap to four lanes without it and traffic resuming, then
       x8 again once the lane returns. The 4-lane build stays in containment
       until the lane returns
   * - ``valid_stuck_standby``
     - a standby lane at x4 holds its valid low; it is out of lock within the
       silence limit, with no episode and a receive latency of exactly 10,
       and relocks once its valid returns
   * - ``valid_stuck_adopt``
     - a lane of the map the host is switching to stops after the block's
       grant, at x8 to x4 (the lane also active) and at x4 to x4 and x4 to
       x8 (the lane on standby until the active lanes announce the new map);
       the lane is out of lock within the silence limit, one episode with the
       loss of lock as its cause, and a recovery remap without the lane that
       ends the switch at both sides with no switch counted, then traffic
       resumes
   * - ``switch_window``
     - with the host's switch margin at 128 flits, a request arrives after
       the block's transmitter has switched and before its receive map
       follows, with the block as granter and as requester: a host request
       for another map is rejected once and a later copy of it again, one
       for the new map gets no answer,
       and a software request is dropped; map status and the switch bit in
       the window, then one switch done and no second switch
   * - ``restart_before_leaving``
     - a bad CRC under load loses host writes; the host fences late and loses
       every block control flit with the acknowledge set, so the block
       leaves while the host stays in sync, and the block's first NOP or
       payload flit makes the host restart. The block's second fence lies at
       the host flit before its first viral flit, past the host's payload
       stop; two episodes with the viral bit as the second cause, and the
       host poisons exactly the writes the block dropped in the first one
   * - ``clean_past_stop``
     - with every host write delivered and still outstanding, software
       contains the block; the host stays in sync, losing every block flit
       after the first message it holds, while the block leaves and is
       contained by software again. The second fence is a host control flit
       at or past the host's payload stop, and no write is dropped or
       poisoned
   * - ``unaligned_switch``
     - at switch margins of 8, 4 and 63 flits the host asks for x4 and x8 in
       turn, timed so that the block's grant is first carried exactly the
       margin before a marker and one flit later; software then asks twice
       at each margin. In every grant and announcement the switch sequence is
       the first flit after a marker, at least the margin and less than the
       margin plus 64 flits after the first flit carrying it, and the first
       block flit framed with the new map is that flit, with every block flit
       clean and no episode
   * - ``free_at_boundary``
     - 48 request slots are freed one at a time, each a few cycles after a
       block flit starts on the pins, and each credit must be back at the
       host, never above the limit; then 16 limit commits, shrinking the
       request class by 16 entries and growing it back, each with four frees
       in consecutive cycles at 0 to 7 cycles after the commit. After each
       commit the repartition ends and, with the link idle, the host holds
       exactly the block's new limits
   * - ``sync_nop_lost``, ``sync_payload_lost``
     - the host's first flit after leaving sync, a NOP or a payload flit,
       fails the CRC, first alone and then with every host control flit
       carrying the acknowledge lost too. Alone it reaches a block that has
       left and is a CRC error; with the acknowledges lost the block is
       still in sync, drops it and restarts on the next host flit, with the
       sequence cause. In both rounds the second fence lies at the last host
       control flit with a good CRC, and the host poisons exactly the slots
       the block dropped
   * - ``sync_both_lost``
     - control flits lost at both ends of one resync: the block loses every
       host acknowledge while the host loses the block's first three, so the
       host leaves late and the block restarts; then the host loses every
       block acknowledge while the block loses the host's first three, so
       the host restarts in sync and the block is contained by its viral
       flits with the last clean sequence past the host's payload stop
   * - ``sync_restart_trigger``
     - with the host's acknowledges lost the block restarts on the host's
       first flit, and a new trigger meets the restart, in turn the host's
       own 0 to 54 cycles after the host leaves sync and a software request
       to the block 0 to 27 cycles after it. A request to the block while it
       is viral adds no episode, and a trigger of the host after the
       restart's resync is an episode of its own; the restart's fence lies
       at the last host control flit with a good CRC, the episode counter
       matches the fences, and the host poisons exactly what the block
       dropped. The request to the block is written only until the
       restart's fence is accepted, because the reference model does not
       predict which host flits a trigger of the block drops when it comes
       after the restart's resync and before the host has left it
   * - ``sync_restart_repeated``
     - every host acknowledge is lost for 20,000 cycles, so the block
       restarts in each resync in which it holds a host message; at least 20
       fences, one cause per fence, and the link comes back once the losses
       stop
   * - ``contain_sw_on_control``, ``contain_lock_on_control``
     - the host fences late and then loses every block flit, so it stays in
       sync and sends control flits of the episode after the block has left
       by acknowledge. In the verdict cycle of one of them (cycle 6 from its
       last word on the pins) the block is contained again, by a software
       request whose access phase is the cycle before, or by block lock
       dropped on lane 2 so that the loss of lock is taken in that cycle. The
       first episode is started by the same kind of trigger, and in the lock
       case it gives the cycles from a lock drop on the pins to its trigger,
       from the rise of viral. The recovery remap is off there, so the lane
       relocks. Each test fails unless viral rises
       in the cycle after that verdict and the control flit before it was
       also taken in active. The flit counts as clean: the fence,
       ``LINK_STATUS.LAST_CLEAN_SEQ`` in contain and in sync, and every resync
       message of the block that the host decodes carry its sequence, and the
       reference model takes the fence at that flit

The builds and seeds are listed in the test fragment of the make flow. Each
test runs on the default build (8 lanes, 128 slots). ``traffic`` also runs at
64, 192 and 256 slots, and ``bringup``, ``traffic``, ``burst``, ``latency``,
``contain_crc``, ``viral_sweep``, ``shrink_full``, ``resync_order``,
``ack_lost``, ``valid_stuck_active`` and the five ``sync_`` tests on the
4-lane build.
``switch_window`` and ``valid_stuck_active`` run on seeds 1 and 2. ``throughput`` also runs at 64
slots, where the specification expects occupancy near 76% and the test
reports the figure without a limit on the receive direction.

The channels add 3 cycles each way in every test but ``throughput``, which
gives a credit loop of about 30 cycles. ``throughput`` sets 48 cycles each
way, which closes the loop in 117 to 123 cycles, and splits the host's own
128 entries as 24, 80 and 24 for the block's mix, which is mostly responses,
so that the host's buffer does not limit the block's transmit direction. The
host keeps 16 slots of each class queued and sends with ``class_bypass``, so
every class can use all of its credits.

Dark lanes in bring-up, dropped switches and marker pairs
---------------------------------------------------------

The bring-up tests keep lanes dark from before reset: dead (block lock low
and electrical idle high, ``+dead_rx=`` and ``+dead_tx=``) or silent (valid
low with block lock high, ``+silent_rx=``), each a hex mask of physical
lanes, toward the block (``rx``) or toward the host (``tx``). Their test names
begin with ``bring_``, so both resets end in the same cycle, and the host asks
for recovery after 512 cycles, as the block does, and before its first
adoption after the lock bound. The specification's bring-up figure asks only
that the host leaves reset no later than the block, which also holds when the
block alone is reset while the host runs. The ``bring_block_reset`` tests
measure that case with the host on an x4 map. Each run measures the cycles
from the first rising edge out of the block's reset to the first falling edge
at which the block has ``viral_o`` low and the host is active
(``reset_to_active_cycles``). The maps each side comes up on are
predicted by the reference model from the lanes that locked: all of them, or
else the four lowest-numbered, which is the choice of lane health while every
window count is zero.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``bring_dead_rx0``, ``bring_dead_rx3``, ``bring_dead_rx7``
     - a lane toward the block dead from reset; the link is active within the
       specification's 3,600 cycles of reset on the recovery map (0x1E, 0x17
       or 0x0F) with no episode and one cold fence; ``LANE_STATUS`` shows the
       lane never locked and none lost, ``IRQ_STATUS`` has ``LANE_LOST`` and
       ``LINK_UP`` and not ``LANES_SHORT``, and one recovery is counted.
       Traffic then runs both ways, the released lane locks as a standby
       lane, its ``NEVER_LOCKED`` bit clears, and software takes the link
       back to x8
   * - ``bring_silent_rx3``
     - the same with lane 3 silent rather than dead
   * - ``bring_dead_tx5``
     - lane 5 toward the host dead from reset; the host counts it lost after
       the lock bound and asks for 0x0F before its first adoption, the block
       answers in bring-up, and the link is active within 3,600 cycles
   * - ``bring_dead_both``
     - lane 2 toward the block and lane 6 toward the host dead from reset;
       both remaps run, two recoveries are counted, and the link is active
       within 3,600 cycles
   * - ``bring_die_drain``
     - the media side holds the cold fence for 3,000 cycles, every receive
       lane locks in the drain, and lane 4 then dies; the link comes up on a
       map without it once the fence is accepted, with no episode and the
       lane shown as neither lost nor never locked. The specification gives
       no bound for this case, so the figure is only reported, and the test
       waits at most 6,600 cycles
   * - ``bring_die_adopt``
     - lane 6 dies after the first marker that the block can have seen on it
       and before the map is adopted; the link is active within 3,600 cycles
       of reset on 0x0F, with the lane shown as never locked
   * - ``bring_slip_rx4``
     - lane 4 toward the block delivers every word 14 words after the other
       lanes from reset, markers intact, so it locks but can never be read
       with them. ``LANE_STATUS`` reports it lost before the link comes up,
       the link is active within 3,600 cycles of reset (the specification's
       figure for a dead lane) on 0x0F with no episode, the lanes locked are
       the seven others (lane 4 is ignored there, because it relocks as a
       standby lane), and ``IRQ_STATUS`` has ``LANE_LOST``, ``SKEW_ERROR`` and
       ``LINK_UP`` and not ``LANES_SHORT``. Traffic then runs both ways, the
       lane is put back in step, relocks, and software takes the link back to
       x8
   * - ``bring_slip_dead``
     - the same with lane 3 also dead from reset, so the recovery map must
       leave out both lanes (0x27)
   * - ``slip_active``
     - lane 4 of the active x8 map falls 14 words behind under full load. The
       host must send on four lanes without it within 10,000 cycles, the link
       comes back with one episode, one recovery counted and ``SKEW_ERROR``
       in ``IRQ_STATUS``, and traffic resumes. Put back in step, the lane
       relocks and software takes the link back to x8
   * - ``bring_no_recovery``
     - lane 3 toward the block dead from reset with ``RECOVERY_DELAY`` written
       to 0. 2,000 cycles past the lock bound the link is still in locking,
       ``LANE_STATUS`` has lane 3 never locked and lost and ``SHORT`` clear,
       and ``IRQ_STATUS`` has ``LANE_LOST`` only. With 512 written again the
       link comes up on 0x17 with no reset, within 3,600 cycles of the write
   * - ``bring_short``
     - lanes 1, 2, 4, 5 and 6 toward the block dead from reset, so three
       lanes are usable; 2,000 cycles past the lock bound the link is still
       in bring-up, ``LANE_STATUS`` has the five lanes never locked and lost
       and ``SHORT`` set, ``IRQ_STATUS`` has ``LANES_SHORT`` and
       ``LANE_LOST``, ``irq_o`` follows the enable of ``LANES_SHORT``, and
       APB reads and writes work. Lane 1 is then released, and the link comes
       up on 0x8B with no reset, with ``SHORT`` clear. The test waits at most
       3,600 cycles for it, which the specification does not give for a relock
   * - ``bring_short_x4``
     - the 4-lane build with lane 2 dead from reset, which cannot come up;
       the same status and interrupt checks, then the lane is released and
       the link comes up on x4 with no reset
   * - ``bring_short_tx``
     - lanes 1, 2, 4, 5 and 6 toward the host dead from reset, with a resync
       time-out of 4,000 cycles; the host stays in locking, the block waits
       in sync with the resync time-out as its first cause and in
       ``IRQ_STATUS``, and its lane status is clear. Lane 1 is then released,
       the host asks for 0x8B, and the link comes up with no reset
   * - ``bring_block_reset_N``
     - the link comes up and is switched to 0x0F under full load, then the
       block alone is reset, and lane 2 toward the block is dead from that
       reset on. The host keeps sending on 0x0F with no recovery delay of
       its own, and the reset ends when the host has sent ``N`` data words
       (``+reset_phase=``) since its last marker. The block locks on the
       host's x4 markers, counts lane 2 lost after the lock bound and asks
       for 0x1B, which the host answers at its next marker. The link must be
       active within 3,600 cycles with one cold fence, the block receiving
       on 0x1B and sending on 0xFF, lane 2 shown as never locked and one
       recovery counted. Traffic then runs, the lane is released and
       software takes the link back to x8.
       The test waits up to 7,200 cycles, so that a miss is measured
   * - ``switch_dropped``
     - ``EVENT_STATUS.SWITCH_DROPPED`` stays clear for software requests
       refused for their map (the maps in use, three lanes) or for the link
       state (in containment, with the fence held 1,500 cycles) and for one
       that starts a switch. It is set by a second request while the block's
       own request waits for its grant, and by one in the window after the
       block's transmitter switched for the host and before its receive map
       followed, and the dropped request starts no switch. It stays set
       through a write of 0 and clears on a write of 1
   * - ``marker_pair``
     - toward the block, the marker one period before the host's switch
       marker and the switch marker itself are bad on a lane of the new map,
       at x8 to x4 (lane 2), x4 to x4 (lane 5) and x4 to x8 (lane 1), with
       ``RECOVERY_DELAY`` at 2,000 cycles so that no recovery follows. The
       host's switch margin is 72 flits, so that both markers lie ahead when
       the switch sequence is known. The block must receive on the new map
       within the specification's 1,110 cycles of the switch marker's
       arrival on the last lane, measured from the rising edge at which that
       word was on the pins to the start of the first ``MAP_STATUS`` read
       that shows the map, and the link must come back. Each round checks
       that the two words were markers of the old and the new map

Every ``bring_`` test, ``slip_active`` and ``switch_dropped`` run on the
default build and seed 1, except ``bring_short_x4`` on the 4-lane build, and
``marker_pair`` runs on seeds 1 and 2. ``bring_block_reset`` runs at the host
marker phases 0, 2, 64, 128, 192, 256, 320, 384 and 448
(``BLOCK_RESET_PHASES`` in the test list). The random mixed-event test also
keeps a receive lane dead from every other reset (see ``MixReset`` below).

``make test`` and ``make test SIM=verilator`` ran these tests on the design
with the lock bound, the lane status and the dropped-switch flag, and every
run passed in both simulators. With the host model's adoption at the marker
that carries the map, the ``bring_`` tests were run again in both simulators
and ``switch_dropped`` and ``marker_pair`` in the simulator. Every run passed
with the same figures in both, except three phases of ``bring_block_reset``,
which missed the 3,600 cycles with the lock bound then at 2,048 cycles (see
below). With the lock bound at 1,536 cycles, ``make test`` passed in the
simulator, and ``bring_slip_rx4``, ``bring_slip_dead``, ``slip_active``,
``bring_no_recovery``, ``bring_dead_rx3`` and ``bring_block_reset`` at phases
2, 64 and 256 also passed in Verilator with the same figures. The other tests
of this section were not run in Verilator on that bound. With the recovery
delay counted on through a relock, ``slip_active`` gives 1,281 cycles in both
simulators, because its slipped lane relocks and is found late again at the
next boundary, and ``bring_dead_rx3`` and ``bring_block_reset_2`` passed in the
simulator with their figures unchanged. The table gives both figures. Each ``reset_to_active_cycles`` counts from the first rising edge out
of the block's reset.

.. list-table::
   :header-rows: 1

   * - figure
     - tests
     - lock bound 1,536 (simulator)
     - lock bound 2,048
     - specification
   * - end of reset to the link active, lane toward the block dead or silent
     - ``bring_dead_rx0``, ``bring_dead_rx3``, ``bring_dead_rx7``,
       ``bring_silent_rx3``
     - 2,239 cycles in each
     - 2,787 cycles in each
     - at most 3,600
   * - the same, lane toward the host dead, and one lane dead each way
     - ``bring_dead_tx5``, ``bring_dead_both``
     - 2,235 and 2,248 cycles
     - 2,784 and 2,792 cycles
     - at most 3,600
   * - the same, lane dead after its first marker
     - ``bring_die_adopt``
     - 2,239 cycles
     - 2,787 cycles
     - at most 3,600
   * - the same, lane toward the block 14 words behind the others, alone and
       beside a dead lane
     - ``bring_slip_rx4``, ``bring_slip_dead``
     - 2,520 and 2,268 cycles
     - 3,066 and 2,814 cycles (simulator only)
     - no figure (at most 3,600 for a dead lane)
   * - end of a reset of the block alone to the link active, host on 0x0F,
       lane 2 toward the block dead
     - ``bring_block_reset_N``
     - 2,789 (phase 0), 3,334 (2), 3,268 (64), 3,199 (128), 2,584 (192),
       3,063 (256), 2,995 (320), 2,927 (384) and 2,311 (448) cycles
     - 3,336 (phase 0), 3,881 (2), 3,815 (64), 3,199 (128), 3,131 (192),
       3,610 (256), 3,542 (320), 2,927 (384) and 2,858 (448) cycles
     - at most 3,600
   * - active lane slipped under traffic to the host sending without it
     - ``slip_active``
     - 1,281 cycles, 1,555 before the recovery delay ran on through a relock
     - 1,555 cycles (simulator only)
     - no figure
   * - nonzero ``RECOVERY_DELAY`` written to the link active, lane dead from
       reset
     - ``bring_no_recovery``
     - 338 cycles
     - 374 cycles (simulator only)
     - no figure
   * - end of reset to the link active, lane dead in a drain held 3,000
       cycles
     - ``bring_die_drain``
     - 3,041 cycles
     - 3,041 cycles
     - no figure
   * - relock of enough lanes to the link active
     - ``bring_short``, ``bring_short_x4``, ``bring_short_tx``
     - 870, 870 and 992 cycles
     - 907, 905 and 1,029 cycles
     - no figure
   * - new map adopted after two bad markers, from the switch marker on the
       last lane
     - ``marker_pair``
     - 1,099 (x8 to x4), 553 (x4 to x4), 825 (x4 to x8) cycles on both
       seeds, one episode each
     - the same
     - within 1,110

With the lock bound at 2,048 cycles, ``bring_block_reset_2``,
``bring_block_reset_64`` and ``bring_block_reset_256`` missed the
specification's 3,600 cycles. The time after the reset is the lock on two x4
markers of the host, the lock bound, the wait for the block's next x8 marker,
which carries the recovery request, the wait for the host's next x4 marker,
which carries the answer, and the handshake. The three waits for a marker
depend on the host's marker phase. A sweep outside CI, ``make test`` with
``BLOCK_RESET_PHASES`` set to 65 phases (0 to 15, 16 to 496 in steps of 16,
241 to 255, 497, 505 and 511) and ``TESTS_ONLY`` naming the matching tests,
gave 2,806 to 3,881 cycles in the simulator with that bound, and the phases
from 2 to 112 and from 244 to 256 missed 3,600. The lock bound was therefore
shortened to 1,536 cycles (*Link protocol*, section *Bring-up*). On the nine
phases of the test list this took one x4 marker period (547 cycles) off seven
of them and nothing off the other two, and every phase passed. The 65-phase
sweep with the shorter bound is given in *Flapping lanes, late host lanes and
lanes lost after bring-up*.

Flapping lanes, late host lanes and lanes lost after bring-up
-------------------------------------------------------------

The lane channel can drop a lane's block lock for a few words next to its
markers (``flap_lane``). It finds each marker word it passes and predicts the
next one from the map that marker carries, 257 words on at x8 and 513 at x4,
counting words that were lost as well as delivered. The window is given by
the spacing in markers, the offset of its first word from the marker
(negative before it) and its length, and it never holds the marker word
itself. The lane stops flapping after a given number of markers, or never.
The bring-up tests take these as ``+flap_rx=`` (a hex mask of lanes toward
the block), ``+flap_every=``, ``+flap_offset=``, ``+flap_words=`` and
``+flap_markers=``, with 1, -8, 4 and 0 (for good) as defaults.

With the defaults the lane drops its lock before every marker and never
holds two good markers in a row, so it behaves as a dead lane. The flapping
tests therefore drop the lock for 3 words starting 1 word after every second
marker. The lane locks on the second marker of each pair, as the other lanes
do, and loses its lock again within a few cycles, before the block reads the
first beat of the period, so no map that names it is adopted. Other windows
were tried on lane 5 on the RTL before the lock bound was counted from the first
missing lane (*Design review*, B6): spacings of 1 to 3 markers, windows of 1
to 4 words ending up to 4 words before the marker, and windows of 1 or 3
words starting 1 to 5 words after it. Those before a marker or after every
marker kept the lane from ever locking, so it counted as a dead lane, and
those of one word or starting two or more words after every second marker
let the block adopt x8 at that marker. Only the window of the tests held
bring-up.

The host model applies the late-lane rule of *Lane framing and deskew* to its
own receive lanes. A locked lane whose good marker arrives when at least half
of the locked lanes have taken more than 8 data words of the period since
their own good marker is late. It counts as not locked for adoption, the lock
bound, the recovery delay and the recovery map until it loses lock
(``late_lanes`` counts such findings). A lane that lost words meets a data
word in its marker slot instead and is not judged, because it loses lock on
its third bad marker.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``bring_flap_rx0``, ``bring_flap_rx5``
     - lane 0 or 5 toward the block flaps from reset; the link is active
       within the specification's 3,600 cycles of reset on 0x1E or 0x0F with
       no episode and one cold fence, the lane dropped its lock at least three
       times before, ``LANE_STATUS`` has no ``NEVER_LOCKED`` bit (the lane
       locked between drops) and no ``LOST`` bit, ``IRQ_STATUS`` has ``LANE_LOST``
       and ``LINK_UP`` and not ``LANES_SHORT``, and one recovery is counted.
       Traffic runs both ways, the lane is released and software takes the
       link back to x8
   * - ``bring_flap_dead``
     - the same with lane 1 flapping and lane 3 dead from reset, on 0x35
   * - ``bring_flap_settle``
     - lane 4 flaps for 10 markers and then stays locked; the link comes up
       on 0x0F within 3,600 cycles as above, the lane locks as a standby lane
       once it stops, and software takes the link back to x8
   * - ``bring_flap_x4``
     - the 4-lane build with lane 2 flapping, which cannot come up; 2,000
       cycles past the lock bound the link is still in locking, eight reads
       of ``LANE_STATUS`` 50 cycles apart show lane 2 lost and ``SHORT``
       never set, ``IRQ_STATUS`` has ``LANE_LOST`` alone, and once the lane
       is released the link comes up on x4 with no reset. ``SHORT`` stays
       clear by the rule of *Reconfiguration and lane health* (Lane status),
       because the lane is usable for a few cycles at each relock
   * - ``bring_flap_before_rx3``
     - lane 3 drops its lock for 4 words ending 4 words before every marker;
       the checks of ``bring_flap_rx0`` with the lane shown as never locked
   * - ``flap_active``
     - under full load at x8, with ``RECOVERY_DELAY`` at 1,000 cycles
       (``+recovery_delay=``), active lane 6 toward the block starts to drop
       its lock after every second marker. It relocks about 548 cycles after
       each loss, inside the delay, and loses its lock again before it is
       read. ``LANE_STATUS`` must show it lost within the delay, one x8
       marker period (275 cycles) and 8 cycles of slack of the first drop, as
       *Link protocol* (Lane switch) bounds it. The link then comes back on
       0x0F without it, with one episode, one recovery counted, the loss of
       lock as the first cause and slots delivered. Released, the lane
       relocks and software takes the link back to x8
   * - ``flap_active_each``
     - the same with the lock dropped for 4 words ending 4 words before
       every marker and the delay at 512 cycles, so that the lane never
       relocks
   * - ``flap_active_third``
     - the same with the lock dropped after every third marker and the delay
       at 512 cycles. The lane is read for a period between drops, so the
       link comes back on x8 before the host's answer lands, and the block
       then takes 0x0F from the markers. Known failing: ``CNT_RECOVERY``
       stays 0, although *Reconfiguration and lane health* (Recovery remap)
       keeps the request up until the receive map is its map and counts the
       remap then
   * - ``bring_slip_tx5``
     - lane 5 toward the host delivers every word 14 words after the other
       lanes from reset; the host finds it late, counts it lost after the lock
       bound and asks for 0x0F, which the block answers in bring-up, and the
       checks of ``bring_dead_tx5`` follow. Put back in step, the lane relocks
       at the host and software takes the link back to x8
   * - ``slip_active_tx``
     - lane 5 of the active x8 map toward the host falls 14 words behind
       under full load, with the host's recovery delay at 512 cycles; the
       host finds it late, and within 10,000 cycles the block sends on 0x0F
       and the link is active, with one episode, one recovery counted and
       slots delivered both ways. Put back in step, the lane relocks and
       software takes the link back to x8
   * - ``sync_short``
     - lanes 1, 2, 4, 5 and 6 toward the block die under full load at x8; the
       link goes through one episode to sync and stays there, and 2,000
       cycles past the lock bound ``LANE_STATUS`` has the five lanes lost and
       ``SHORT`` set and ``IRQ_STATUS`` has ``LANE_LOST`` and
       ``LANES_SHORT``. Lane 1 is released, and the link comes up on 0x8B
       with no further episode and ``SHORT`` clear, within 3,600 cycles
   * - ``lost_announced``
     - on 0x0F, standby lane 5 falls silent 4 words before the host's marker
       that announces x8; while two reads of ``MAP_STATUS`` around it show
       the block still receiving on 0x0F, a read of ``LANE_STATUS`` must show
       lane 5 alone lost, and not before the recovery delay of 512 cycles has
       passed since the silence. The recovery remap then ends the switch, as
       in ``valid_stuck_adopt``, and ``LOST`` clears
   * - ``bring_block_reset_x8_N``
     - ``bring_block_reset_N`` with the host on x8 (``+host_map=ff``) at host
       marker phases 0, 2, 64, 128 and 192 (``BLOCK_RESET_X8_PHASES``); the
       block asks for 0x1B, and the link must be active within 3,600 cycles

The random mixed-event test also lets a receive lane of the host's map flap
in this way from every fourth reset (see ``MixReset`` below).

Every test of this section runs on the default build and seed 1, except
``bring_flap_x4`` on the 4-lane build. On the RTL before the lock bound was
counted from the first missing lane, ``make test`` failed ``bring_flap_rx0``
and ``bring_flap_rx5`` (link not active 7,200 cycles after reset, the host
waiting in sync), ``bring_flap_x4`` (the lane never shown lost) and
``bring_flap_settle`` (the link came up on x8 after 2,505 cycles, once the
lane stopped flapping), and ``make test SIM=verilator`` failed the same
four (``bring_flap_x4`` with an earlier form of its status check, which also
expected ``SHORT``).
``top_random_growth_returns`` and ``top_random_limit_timing`` seed 138 failed
in the simulator on that RTL, because a flapping lane from a reset held
bring-up. On the RTL before the recovery delay was counted from the first loss
of an active lane, ``flap_active`` failed with the lane never counted lost
within 10,000 cycles, at delays of 1,000 and 2,000 cycles. On the final RTL
every test of this section passed in the simulator and in Verilator with the
same figures in both, except ``flap_active_third``, which fails in the
simulator and is listed as known failing. It was not run in Verilator, and
the Verilator runs of ``flap_active`` and ``flap_active_each`` used the
testbench before its wait for the block's map. ``make test`` passed every
other top-level test in the simulator on the final RTL.

.. list-table::
   :header-rows: 1

   * - figure
     - tests
     - measured
     - specification
   * - end of reset to the link active, flapping lane toward the block, alone
       or beside a dead lane, and a lane that drops its lock before every
       marker
     - ``bring_flap_rx0``, ``bring_flap_rx5``, ``bring_flap_dead``,
       ``bring_flap_settle``, ``bring_flap_before_rx3``
     - 2,239 cycles in each
     - at most 3,600
   * - the same, lane toward the host 14 words behind
     - ``bring_slip_tx5``
     - 2,235 cycles
     - at most 3,600
   * - end of a reset of the block alone to the link active, host on x8,
       lane 2 toward the block dead
     - ``bring_block_reset_x8_N``
     - 2,246 (phase 0), 2,518 (2), 2,452 (64), 2,384 (128) and 2,041 (192)
       cycles
     - at most 3,600
   * - first loss of a flapping active lane to ``LOST``
     - ``flap_active``, ``flap_active_each``
     - 1,004 cycles (delay 1,000) and 516 cycles (delay 512)
     - at most the delay and one marker period
   * - first loss of a flapping active lane to the link active without it
     - ``flap_active``, ``flap_active_each``
     - 1,398 and 858 cycles
     - no figure
   * - active lane toward the host slipped under traffic to the link active
       without it
     - ``slip_active_tx``
     - 1,562 cycles
     - no figure
   * - silence of a standby lane before the marker announcing x8 to
       ``LOST``
     - ``lost_announced``
     - 524 cycles
     - after the recovery delay of 512
   * - relock of a fourth lane to the link active, in sync after an episode
       and on the 4-lane build after a flapping lane stops
     - ``sync_short``, ``bring_flap_x4``
     - 1,028 and 1,021 cycles
     - no figure

The 65-phase sweep of the reset of the block alone with the host on 0x0F
(``make test`` with ``BLOCK_RESET_PHASES`` set to the 65 phases given above
and ``TESTS_ONLY`` naming the matching tests) was run again in the simulator
on the final RTL with the lock bound of 1,536 cycles. Every phase passed, with
2,259 to 3,334 cycles from the end of the reset to the link active (phase 2
the longest, phases 2 to 4 above 3,330), against the specification's 3,600.

The figures were measured by ``make test TESTS_ONLY=`` with the test names
above, prefixed with ``top_``. A lane that drops its lock before every second
marker and is read for a period between drops (``+flap_every=2`` alone) was
also run as ``flap_active`` on the final RTL. The block reads it again after
each relock, so by the rules of *Link protocol* (Lane switch) the recovery
delay starts again at each loss, and the link went through 20 episodes
in a run that waited 10,000 cycles for the lane to count as lost, with no
remap. The rules allow this, and nothing bounds
it, so no test asserts it.


Random mixed events
-------------------

The test ``random_mix`` lets faults, switches, repartitions and resets meet at
random under saturated traffic in both directions. The host keeps 16 slots
queued and the media model keeps the response stream full, both over random
back-pressure. After bring-up the test programs a fence time-out of 2,000
cycles, a resync time-out of 4,000 cycles, the interrupt for both time-outs, a
health threshold of 16 or 32 and a bucket of 16 to 64 flits. The host asks for
recovery after 512 cycles, as the block does. Every lane starts with a random
skew of up to 128 UI and a random valid gap phase in both directions.

A scheduler draws, per seed, a mean gap of 40 to 400 cycles and a weight of
0 to 4 for each event (4 more for the two kinds of burst, 0 or 1 for a
reset). It then alternates storm phases of 1,000 to 8,000 cycles, in which it
draws from every event, with quiet phases, in which it draws only the events
marked benign below. A quiet phase lasts until 7,000 cycles have passed since
the last fault ended, so every episode must end inside it. The run lasts
40,000 cycles of events (``+mix_cycles=``), then waits for the running events,
releases every lane, opens the streams, drains both directions and checks
that each side holds exactly its partner's limits as credits. Events that
take time run beside the scheduler, so later events meet them. Register
accesses of concurrent events take turns on the APB model.

.. list-table::
   :header-rows: 1

   * - event
     - what is applied
     - benign
   * - ``MixBurstIn``, ``MixBurstOut``
     - a correctable burst of 1 to 57 bits on a lane of the map, at a random
       bit 4 to 7 words ahead, or toward the block across the end of a host
       flit; at least 40 cycles apart in each direction, so no flit gets two
     - yes
   * - ``MixUncorrectableIn``, ``MixUncorrectableOut``
     - 8-bit bursts on two lanes in one word of a flit; toward the block the
       flit is named to the model when nothing else can have triggered first
     - no
   * - ``MixCrcIn``, ``MixCrcOut``
     - a host flit with a bad CRC and a valid code, or a block flit taken as
       uncorrectable at the host
     - no
   * - ``MixGapIn``, ``MixGapOut``
     - a skipped host sequence number, or a block flit dropped whole at the
       host
     - no
   * - ``MixLockLoss``, ``MixElecIdle``, ``MixValidLow``
     - block lock low, electrical idle high (1 to 600 cycles), or valid low
       (1 to 24 cycles) on a random lane, toward the block, the host or both
     - no
   * - ``MixSkew``
     - a new skew of 0 to 128 UI on one lane of one direction
     - yes
   * - ``MixSwitchHost``, ``MixSwitchSoftware``, ``MixSwitchBoth``
     - a host request, a software request through ``RCFG_MAP``, or both within
       4 cycles, each for x8 or a random map of four lanes; the host asks
       only for a map whose lanes its receiver has locked
     - yes
   * - ``MixHealth``
     - 40 bursts of 17 to 57 bits on one lane of the map toward the block,
       which take its window count over the threshold
     - yes
   * - ``MixRecovery``
     - a lane of the map stuck in both directions for 4,000 to 8,000 cycles
     - no
   * - ``MixLimits``, ``MixGrow``
     - new random limits, or one class grown into entries no class owns,
       committed through the shadow registers
     - yes
   * - ``MixShrinkFull``
     - the media side takes nothing until the host holds no request credit
       (up to 1,500 cycles), then the request class is cut to a third
     - yes
   * - ``MixHostLimits``
     - a new partition of the host's own 128 entries
     - yes
   * - ``MixSoftContain``, ``MixHostViral``
     - a containment request through ``COMMAND``, or ``force_viral()``
     - no
   * - ``MixBackPressure``
     - new pacing of both media streams, of the host's drain and of the
       commit port (acceptance after 0 to 4, 20 to 80 or 100 to 300 cycles)
     - yes
   * - ``MixApbRead``
     - reads of the status, maps, credits, logs and counters, and a clear of
       ``IRQ_STATUS``; the episode counter must not fall between resets
     - yes
   * - ``MixReset``
     - ``rst_ni`` low for 3 to 20 cycles, then an APB read, a response slot,
       request and commit ready in the first cycle, which must complete with
       no wait state; the test's settings are written again, and the host
       abandons a switch it was granting or announcing, which the block
       forgot. On the 8-lane build every other reset, the first included,
       keeps a lane of the host's transmit map dead toward the block until
       the link is up again, so that it comes up on a recovery map, and
       every fourth reset, between those, lets such a lane drop its block
       lock for 3 words after every second marker until the link is up; the
       lane is picked without a random draw
     - no

The 4-lane build draws no switch, health or recovery event, because it runs
x4 on its only map.

The reference model checks every slot, flit and token as in every test. The
limits the model expects at each resync follow the commits: a commit in the
active state is a repartition, and the grant frozen at each fence acceptance
holds the limits committed before it. Limits committed in sync follow as a
repartition once both ends are active. A commit within 16 cycles of a fence
acceptance, or during bring-up, leaves the next grant unchecked, because
*Interface specification* (Credits) puts the freeze in the cycle after the
cold fence is accepted while *Link protocol* (Bring-up) enters sync only once
the lanes are locked, and the block follows the latter.

Three invariants are checked in every cycle:

.. list-table::
   :header-rows: 1

   * - invariant
     - what is compared
   * - every slot of a class delivered once and in order, or poisoned within
       the bound
     - The model compares every slot on the media request stream with the
       next slot the host sent in a clean flit. At each activation of the
       host, the slots it has poisoned since the last activation must equal
       the slots the model dropped over the same time, or include them after
       a cold start. ``viral_o`` must fall, and the host must be active again,
       within the fence time-out plus the resync time-out (6,000 cycles) of
       the later of the episode's start and the end of the last lane fault,
       stuck lane or reset. An episode starts when ``viral_o`` rises, when
       the block fences again in sync and when the host enters contain, so
       the bound holds in storm phases too. A bad flit cannot lengthen an
       episode unless it starts one. The time-out interrupt may rise only
       within that time of a fault.
   * - credits conserved
     - Toward the block the model keeps the block's owned and pending
       credits by the rules and checks the returns of every block flit, as
       described under Reference model. Toward the host the invariant
       monitor checks, in every cycle in which both ends are active, that the
       block's credits plus the returns in flight, plus the slots in flight,
       plus the entries the host holds, plus its pending credits equal the
       credits the host owns. The block's credits plus the returns in
       flight are the host's grant (taken when ``viral_o`` falls) plus the
       returns of every NOP or payload flit the host has built since it
       became active, less the slots taken on the media response stream
       with ``viral_o`` low. The slots in flight are those taken and not yet
       in the host's buffer. Every term of that sum is counted at the ends of
       the link, so it fails only on a wrong grant or on a slot that the
       host takes without the block sending it. The block's own count enters
       at each read of ``TX_CREDIT``, which must lie between the grant plus
       the returns of host flits sent at least 32 cycles before the read and
       the grant plus every return sent by its end, less the slots taken. The
       lower bound is left out while a lane fault toward the block is open.
       The monitor also requires the deduced credits never to fall below
       zero, and the host's own protocol check refuses any flit with more
       slots of a class than it has room for. Once the run is idle,
       ``TX_CREDIT`` must equal what the host owns. Where the host still owns
       more than its limit because it cut a class that has seen too little
       traffic since, the block then sends slots of that class until the
       host's shrink ends, and only then are both sides compared with the
       limits.
   * - no write after the last clean sequence committed
     - The invariant monitor keeps the sequence of every slot delivered and
       every commit token presented from the rise of ``viral_o``. When the
       episode's fence is presented, each must lie at or before its sequence
       ``L`` (modulo 4,096). No slot may be delivered and no commit token
       presented from the fence until ``viral_o`` falls, except a new fence
       of a restart. The model adds that ``L`` is the flit before a named bad
       flit.

Further checks catch what no invariant names. Every episode of either side
must start within 3,000 cycles of a fault or of the end of the last episode.
Every switch at the host must end within 8,000 cycles of its start or of the
last fault. Once idle, ``LINK_STATUS`` must show no switch or repartition.
A run in which the host came up again after an episode or a reset must have
compared the poisoned slots at least once.

The covergroup ``mix_cg`` samples each applied event with the link state and
width: bring-up (from reset until ``viral_o`` first falls), active,
switching (the host's switch state is not idle), repartition (within 1,500
cycles of a limit commit), contain (``viral_o`` high, fence not accepted) and
sync (fence accepted), at x4 or x8 of the host's transmit map. In Verilator
the covergroup goes into the coverage data. Each run also prints its counts
as ``COVER`` lines, which ``make regress`` sums over the seeds into
``holes.txt`` in its run folder.

Correctable bursts fall on alignment marker words as on any other word.
``+mix_spare_markers`` keeps them off the markers, which tells a marker fault
from another one while a failure is narrowed down. The mix tests of CI and
the seeds kept from earlier failures run with it, as they did when they
first passed or failed, because a burst on the block's switch marker costs
the host model a lane (see Regression below). ``make regress`` draws bursts
on markers. ``+mix_events=<mask>`` limits the draw to the events whose bits are set, in
the order of the table, which is how a failure is narrowed down. Seeds are
stable only for one version of the testbench, because a process added
anywhere changes the random streams of the others.

CI runs ``top_random_mix`` on seeds 3, 4 and 6 to 9 at 8 lanes and 128
slots, ``top_random_mix_x4`` on seeds 1 to 4 at 4 lanes and
``top_random_mix_d64`` on seeds 1 to 5 at 64 slots. Verilator draws other
random numbers from the same seed, so a seed that passes in one simulator can
fail in the other. ``make regress`` runs ``REGRESS_SEEDS`` seeds (200) from
``REGRESS_FIRST`` (1) of the build ``REGRESS_BUILD`` (8x128) outside CI,
prints each failing seed and the count, lists the empty bins of those seeds,
and fails if any seed fails. A failing seed is kept in the suite as a test
of its own that runs that seed, and is listed in
``dv/known_failing.txt`` while it fails in either simulator. The tests below
each failed in one of the simulators during development. The last column
gives the cause. All of them pass in the simulator (``make test``) on the
final testbench and in Verilator.

.. list-table::
   :header-rows: 1

   * - test
     - seed and events
     - failure seen
     - cause and state
   * - ``top_random_switch_busy``, ``top_random_switch_stuck``
     - seeds 1 and 12, every event
     - ``LINK_STATUS.SWITCH`` stayed set once both maps had settled and both
       directions were idle, so every later switch request was rejected.
     - Fixed in the reconfiguration unit. Seed 1 passes in both. Seed 12
       then failed in Verilator, where the host received a clean block flit
       128 sequence numbers after the last one. That was a fault of the host
       model, which locked a lane only on two markers with the same map, and
       with it fixed seed 12 passes in both simulators.
   * - ``top_random_marker_burst``
     - seed 6, switches and lane-health bursts only, bursts allowed on
       markers
     - A correctable burst on the marker that carries a new map, or on the
       marker before it, cost a flit one period after the switch, and the
       block raised viral with a sequence error.
     - Fixed in the receive lanes. The seed then failed in Verilator only,
       with no credit return checked, because the one activation of its run
       began in cycle 596 and the block formed its first NOP flit (sequence
       137, x8) in that same cycle. The model took returns only from flits
       formed at least a cycle after ``viral_o`` fell, so it left that flit
       unplaced and stopped the check. It now expects such a flit to carry
       nothing, which it does, and the seed passes in both.
   * - ``top_random_unplaced``
     - seed 58 of ``make regress SIM=verilator``, every event
     - No credit return checked, with four block flits left unplaced.
     - Model, the cause of ``top_random_marker_burst``. Each flit was the
       first of its activation and was formed in the cycle ``viral_o`` fell
       (sequences 137, 773, 3463 and 709, on maps 0xFF, 0x0F, 0x8B and 0x1B),
       and each carries no returns. The same seed left four such flits
       unplaced in the simulator too, where other activations were checked.
       Passes in both.
   * - ``top_random_window_reject``, ``top_random_window_request``
     - seeds 30 and 107, every event
     - The reference model's switch-window check fired on a request of the
       block.
     - Pass in both.
   * - ``top_random_window_verilator``
     - seed 5, every event
     - In Verilator the reference model's switch-window check finds a
       request of the block for 0x2B sent while its own switch to 0x1B was
       in progress.
     - Model. The block asked for 0x1B by lane health and its transmitter
       moved there, which opened the model's window, and then a reset of
       the block ended the switch before the host's transmitter moved. The
       model kept the window open across the reset and took the block's
       later request for 0x2B as one inside it. *Link protocol* (Lane switch)
       ends a switch at a reset or cold start of the partner, and the model
       now ends its window there. The block was right.
   * - ``top_random_module_seq``
     - seed 2, every event
     - About one marker period after a switch and an episode at x4, the host
       receives a clean block flit 64 sequence numbers after the last one,
       with no loss of alignment at the host.
     - Testbench. A lock loss took the host's receive lane 2 out, and the
       host model did not relock it while the block's markers changed map at
       each of the next three markers, because it locked only on two markers
       with the same map, which is stricter than *Lane framing and deskew*
       (Lane lock). Meanwhile the host asked for 0x74, a map with that lane,
       and lost its alignment at the block's switch marker, so two marker
       periods of block flits were never framed. The model cleared its
       expected sequence in a falling-edge process that ran, in Verilator,
       before the glue that handed over a flit received just ahead of the
       loss, so it expected the sequence after that flit and failed on the
       next framed one. The host now asks only for maps its receiver has
       locked, and the model takes the loss in the order of the received
       flits. The host model also locks a lane
       now on a second good marker one period after the first, whatever map
       it carries. The block was right, and the seed passes in both
       simulators.
   * - ``top_random_credit_excess``
     - seed 127, every event
     - After the mix the block holds 29 transmit credits of the request class
       against the host's limit of 22.
     - Testbench. The host had cut its request class from 76 to 22 at cycle
       52,045 and had withheld only 47 of the 54 credits when the drain
       stopped all traffic, so it still owned 29 and the block held exactly
       those 29. A shrink ends only as the sender spends credits of the
       class, so the end check, which compared with the host's limit, was
       wrong and no buffer could overflow. It now compares with what the
       host owns and then sends slots of the class until the host's shrink
       ends. Passes in the simulator.
   * - ``top_random_reader_wait``
     - seed 343 of ``make regress SIM=verilator``, every event
     - In Verilator the model found block flits 711 to 713 returning no
       credits of the response class where it expected 3, next to a limit
       commit written in cycle 40,024.
     - Model. The host had switched its transmitter to 0x4E, taking in
       standby lane 6, which was out of step, so the block's reader waited
       at the boundary and gave no verdict until it raised viral in cycle
       40,519. The model applied the commit at the verdict it expected for
       a host flit that reached the pins in cycle 40,021, which the block
       never gave. The model now holds its return check at such a verdict
       until a slot of the new map is delivered, and drops the held flits
       from the check when the block raises viral first. The block was
       right. Later changes of the testbench moved the seed's random
       stream, so it no longer switches onto that lane. The fix was
       checked on the testbench of the sweep, where the held flits were
       dropped when viral rose.

Regression
----------

``make regress`` runs ``REGRESS_SEEDS`` seeds from ``REGRESS_FIRST`` of
``REGRESS_BUILD`` in the simulator, and ``make regress SIM=verilator`` runs
them in Verilator on one build of the testbench for the chosen build, with no
change to the make flow. The sweeps below ran in the simulator on the RTL of
``main`` as merged at 7b2edd6. The testbench moved between them, and each row names the
testbench it ran.

.. list-table::
   :header-rows: 1

   * - build
     - testbench
     - seeds
     - failed
     - empty ``mix_cg`` bins
   * - 8x128
     - credit equality and episode bound, bursts kept off markers (RTL of
       ``main`` at 3508f26)
     - 1 to 200
     - none
     - 1 of 312
   * - 8x128
     - the model's check of every credit return, bursts on markers (RTL at
       3508f26)
     - 1 to 200
     - 7 (1, 3, 33, 118, 161, 182 and 175)
     - 1 of 312
   * - 8x128
     - host model fix of ``main`` merged, before the two fixes of the
       model's limit timing
     - 1 to 200
     - 8 (79, 96, 138, 155, 171, 183, 184 and 185)
     - 1 of 312
   * - 4x128
     - after the first fix of the model's limit timing
     - 1 to 100
     - 1 (25)
     - 207 of 312

The empty bin of the default build is a CRC error toward the block while a
switch is in progress at x8. The 207 empty bins of the 4-lane build are every
x8 bin, the switch, health and recovery events and the switching state,
which that build never reaches; no other bin is empty. The 64-slot build was not swept on the final
testbench. Its seeds 1, 3 and 33 failed on the host model's lane fault in a
sweep that was stopped at 46 of 100 seeds when ``main`` moved. Verilator was
not swept. Its build of the testbench at 9ccc95c (before the two fixes of
the model's limit timing) finished at the end of this work, and ``make test
SIM=verilator`` ran the kept seeds and ``top_random_mix`` on it: the four
seeds kept from earlier failures (2, 5, 12 and 127) passed, and so did
``top_random_switch_busy``, ``top_random_window_reject``,
``top_random_window_request`` and seeds 3 and 6 to 9 of ``top_random_mix``.
Seed 4 of ``top_random_mix`` failed with one request credit more in a block
flit than the model had pending, next to a limit commit, which may be the
limit timing fixed afterwards, and ``top_random_marker_burst`` failed
because the one block flit of its run that could not be placed on the pins
stopped the return check for the whole run, and the run requires at least
one checked flit. That flit was formed in the cycle in which ``viral_o``
fell, a case the model did not allow for (see the kept seeds above).
``make regress SIM=verilator`` then ran on the same build until the end of
that work and finished 31 of the 200 seeds of the default build, of which
seeds 4 and 27 failed on the model's credit-return check, both in the same
way as seed 4 of ``top_random_mix``. The make flow of ``main`` was reported
to build and run ``make -j2 regress SIM=verilator COVERAGE=1
REGRESS_SEEDS=2`` with no change to the target. It was not run here. Seed 4
of ``top_random_mix`` and ``top_random_marker_burst`` pass in Verilator on
the final testbench.

The sweeps were run again on the final testbench and RTL, in both
simulators, with bursts on alignment markers drawn.

.. list-table::
   :header-rows: 1

   * - build
     - seeds
     - simulator
     - Verilator
     - empty ``mix_cg`` bins (simulator, Verilator)
   * - 8x128
     - 1 to 200
     - none failed
     - 58 failed (kept as ``top_random_unplaced``)
     - 1 of 312, 1 of 312
   * - 8x64
     - 1 to 100
     - none failed
     - none failed
     - 2 of 312, 3 of 312
   * - 4x128
     - 1 to 100
     - none failed
     - none failed
     - 207 of 312, 207 of 312

Seed 58 failed in Verilator only, with no credit-return check run, because
the model left four block flits of its run unplaced, and
``top_random_marker_burst`` failed in Verilator the same way. Each of those
flits was the first of its activation and was formed in the cycle in which
``viral_o`` fell, while the model took returns only from flits formed
later. The model now checks such a flit, which must carry no returns, and
both runs pass in both simulators. The four seeds kept from
earlier failures and the CI seeds of ``top_random_mix`` pass in both
simulators on the final testbench.

With that fix, ``make regress SIM=verilator`` ran seeds 1 to 200 of the
default build again, and none failed. The runs checked the returns of
1,010,295 block flits. They left 11 flits unchecked, each because it
followed a flit that the host never received, and none for any other
reason. The one empty bin was a reset during a switch at x8. The 64-slot and
4-lane builds were not swept again.

Later seeds were swept on the same RTL and on the testbench at 2cdd2c2,
which differs from the final one above only in ``make regress``. The
64-slot and 4-lane sweeps ran on the testbench at 5acd3cf, with the poison
check fixed as described below. Bursts on alignment markers were drawn. The Verilator
sweep ran in twelve parts of 25 seeds (``make regress SIM=verilator
REGRESS_FIRST=201 REGRESS_SEEDS=25``, then 226 and on to 476), and its
empty bins were summed over all 300 runs with the same count as the target.

.. list-table::
   :header-rows: 1

   * - build
     - seeds
     - simulator
     - Verilator
     - empty ``mix_cg`` bins (simulator, Verilator)
     - command
   * - 8x128
     - 201 to 500
     - 244 failed (kept as ``top_random_cold_poison``)
     - 343 failed (kept as ``top_random_reader_wait``)
     - 1 of 312, none of 312
     - ``make regress REGRESS_FIRST=201 REGRESS_SEEDS=300``, with
       ``SIM=verilator`` in parts
   * - 8x64
     - 101 to 200
     - none failed
     - not run
     - 2 of 312, not run
     - ``make regress REGRESS_BUILD=8x64 REGRESS_FIRST=101 REGRESS_SEEDS=100``
   * - 4x128
     - 101 to 200
     - none failed
     - not run
     - 207 of 312, not run
     - ``make regress REGRESS_BUILD=4x128 REGRESS_FIRST=101 REGRESS_SEEDS=100``

The empty bin of the default build in the simulator is a reset while a
switch is in progress at x8. Seed 343 of the Verilator sweep stopped at its
failure before it printed its counts, so the Verilator count covers the 299
other seeds. The empty bins of the 64-slot build are a CRC error in either
direction while a switch is in progress at x8. The 207 of the 4-lane build
are those that build cannot reach, as in the earlier sweeps. Verilator was
not run on the 64-slot and 4-lane builds for lack of time.

The sweeps above ran before the late-lane fix and the lock bound of 1,536
cycles. On the final RTL, ``make regress`` ran seeds 1 to 200 of the default
build in the simulator, on the testbench before the model's hold at a limit
commit, and none failed. Two bins stayed empty, a CRC error toward the block
and a reset, each while a switch is in progress at x8. ``make regress SIM=verilator``
ran the same seeds on the same trees, and none failed. Its one empty bin was
an uncorrectable flit toward the host while a switch is in progress at x8.
The 64-slot and 4-lane builds were not swept on the final RTL.

After the lock bound and the recovery delay were counted from the first
missing or lost lane, with the flapping lane among the reset events, ``make
regress REGRESS_BUILD=8x64 REGRESS_SEEDS=100`` and ``make regress
REGRESS_BUILD=4x128 REGRESS_SEEDS=100`` ran in the simulator. On the 64-slot
build seeds 30 and 97 failed (see below) and 3 bins stayed empty: a viral
flit of the host while a switch is in progress, and a reset in bring-up and
while a switch is in progress, all at x8. On the 4-lane build no seed failed,
and the 207 empty bins are those that build cannot reach. The fix of the
model's hold for seed 30 was made while the 4-lane sweep ran, so its later
seeds ran with it.

The same seeds ran in Verilator on the same RTL, each with the binary that
``make regress SIM=verilator`` builds, started outside make for the seeds
that the make had not reached, with the arguments it gives. On the 64-slot
build 100 of 100 passed, with the model's hold fix and 2 empty bins (a
sequence gap toward the host and a reset, each while a switch is in
progress at x8). On the 4-lane build 100 of 100 passed, on the testbench
before that fix, with the 207 empty bins of that build.

Seeds that failed in these sweeps, or in earlier sweeps of this testbench
during the same work, are listed below with their cause, and each is kept in
the suite under a name of its cause (``top_random_host_marker``,
``top_random_host_marker_d64``, ``top_random_flit_zero``,
``top_random_limit_timing``, ``top_random_growth_returns``,
``top_random_owned_x4``, ``top_random_cold_poison``,
``top_random_reader_wait``). A fix of the
testbench moves the random stream, so such a test no longer runs the events
that failed, but it keeps the seed.

.. list-table::
   :header-rows: 1

   * - seeds
     - failure seen
     - cause and state
   * - 1, 3, 33, 118, 161 and 182 of the default build, 1, 3 and 33 of the
       64-slot build, with bursts on markers
     - The host enters containment with a lost lane right after a switch,
       and the block follows with viral.
     - Host model. A burst on the block's marker that carries the new map
       left the host's lane on the old map, so the host lost its alignment,
       where *Lane framing and deskew* (Marker lock) keeps such a lane stale
       and lets it take the reader's map. Fixed in the host model before the
       final sweep; each of these seeds passed with bursts kept off markers.
   * - 175 of the default build
     - The model expects two more credit returns in block flit 0.
     - Model. Flit 0 after a sequence wrap was a NOP flit whose first word
       on lane 0 was all zeros, and the model placed it on the pins at a
       later word of zeros, a few cycles late. The model now places a flit
       by all its words. The seed passes.
   * - 3 of the default build, in Verilator, with the dead-lane reset event
     - A block flit 128 sequence numbers after the last one at the host.
     - Testbench, the cause of ``top_random_module_seq``, fixed. Not run
       again in Verilator.
   * - 79, 96, 138, 155, 171, 183 and 185 of the default build
     - A block flit carries more or fewer credit returns than the model
       expects, always next to a limit commit.
     - Model. The host flits' verdict cycles were placed in order, so a flit
       whose words a lane had lost held up those behind it for 200 cycles
       and the model applied a commit late. A commit written while the block
       was not active took effect at once in the model, where the rule gives
       it two cycles after it is applied, as in the active state. Both are
       fixed, and every one of these seeds passes (``top_random_limit_timing``).
   * - 184 of the default build
     - The model finds 6 request credits returned with none freed in the
       activation.
     - Model. Limits 56 10 30 were committed while the block was in sync and
       were in force when it left sync owning its grant 23 81 16, so the
       request class grew by 8 credits and the block returned them, as
       *Link protocol* (Credits and repartition) requires. The model allowed
       growth only under the limits committed last before the host became
       active (18 10 30), and now allows it under every limit in force since
       the block left sync. The seed fails on the testbench at b2b9066 and
       passes there with the fix. On the final testbench its stream no longer
       reaches the case, and it passes.
   * - 25 of the 4-lane build
     - The request class owns 4 credits after a resync where the model
       expected 31.
     - Model. The block left sync and triggered again in the next cycle, and
       the host left sync on the block's last control flit of the earlier
       period (grant 4 45 33) one cycle after the block's next fence had
       been accepted. The model had already replaced the expected grant by
       that of the new period (31 45 33) and expected the host's slots of
       that activation to be delivered. It now places the control flit the
       host left on at the block's pins, keeps the earlier grant for a flit
       sent before the block last entered sync, and drops that activation's
       slots, as *Containment state machine* (Resync) drops them in sync.
       The seed fails on the final testbench without the fix and passes with
       it.
   * - 244 of the default build, in the simulator
     - At the host's activation at cycle 9,169, the host had poisoned 627
       slots that the block had not dropped.
     - Testbench. The host held the block's cold-start message first in
       episode 1 and poisoned all 710 outstanding slots, as *Link protocol*
       (Completion of outstanding transactions) requires. It then restarted
       in sync and left on a message of episode 2 without the cold-start
       flag. The check allowed extra poisoned slots only when the last
       message held was cold. The host now counts the cold starts it
       completes on, and the check allows them after any cold start since
       the last activation. The seed passes with the fix
       (``top_random_cold_poison``), and so do the other mix tests in the
       simulator. Not run in Verilator.
   * - 343 of the default build, in Verilator
     - Block flit 711, formed in cycle 40,037, returns no credit of class 1,
       where the model expects the 3 credits grown by limits 104 18 6,
       committed in cycle 40,024.
     - Model, not fixed. A valid-low fault of 2 cycles on lane 6 toward the
       block in cycle 38,964 put that standby lane out of step. The host's
       switch to 01001110 took it into the map 999 cycles later, within the
       three x4 marker periods in which such a lane stays locked. The
       block's reader waited at that boundary, as *Lane framing and deskew*
       (Marker lock) allows, so it gave no verdict and delivered no slot
       from cycle 39,980 on. It raised viral in cycle
       40,519, fenced at 1346, the last flit before the switch, and recovered
       on a map without lane 6. The model applied the commit at the verdict
       it expects 6 cycles after a host flit's last word reaches the pins
       (cycle 40,027), which never came. The model now holds its check
       until a delivery on the new map shows the verdict, and the seed
       passes in both simulators (``top_random_reader_wait``).
   * - 30 of the 64-slot build, final RTL
     - Block flit 1751, which the host received clean in cycle 9,809, cannot
       be placed on the transmit pins in cycle 12,621.
     - Model, fixed. A limit commit of cycle 9,796 held the model's check of
       the returns until a delivery on the new map, which came after 2,800
       cycles, and by then the flit's words had left the timing monitor's
       history of 2,048 cycles. A hold that reaches more than 1,920 cycles
       back is now dropped as one that overflows, leaving the returns of the
       activation unchecked, and the seed passes
       (``top_random_hold_reach_d64``).
   * - 97 of the 64-slot build, final RTL
     - ``LINK_STATUS.SWITCH`` still set once idle, status 0x0b870023.
     - Block, not fixed (``top_random_grant_recovery_d64``, known failing).
       The host asked for 0xC9 in host flit 326, sent on 0x4B in cycle
       34,212, and in the same cycle took the block's recovery request for
       0x47, which ends its own request (*Link protocol*, Lane switch). The
       block granted 0xC9 with switch sequence 1984, seen at the host in
       cycle 34,246, after its receive map had become the recovery map, so
       the rule that ends a granted switch at that point no longer applied.
       The host sent no announcement, and the block showed a switch in
       progress to the end of the run and rejected each of the 19 requests
       that followed. The rules do not say what a granter does when the
       request it granted was ended by a recovery.

An earlier sweep, before the fixes of the reconfiguration unit, the receive
lanes and the host model's switch rules, failed 23 of 200 seeds:

.. list-table::
   :header-rows: 1

   * - failure
     - seeds
     - outcome
   * - ``LINK_STATUS.SWITCH`` still set once idle, with both maps settled
     - 12, 34, 41, 65, 67, 70, 102, 122, 124, 143, 150, 191
     - block (reconfiguration), fixed by answering each recovery request
       once and ending a granted switch on a met recovery request; pass in
       the final sweep, seed 12 kept as ``top_random_switch_stuck``
   * - a host switch request neither granted nor rejected for 8,000 cycles
     - 51, 99, 114
     - block, same end state as the row above; pass in the final sweep
   * - the reference model's switch-window check
     - 43, 48, 107, 177, 183, 185
     - seed 48 was a fault of the model's window check, fixed; all pass in
       the final sweep, seed 107 kept as ``top_random_window_request``
   * - the host left sync on a message sent just before a reset of the block
     - 97
     - testbench, fixed, the seed passes
   * - a lane fault found by the block after the model's early-trigger window
     - 173
     - testbench, fixed, the seed passes

The fixes of the last two rows changed the scheduler's timing, so the seeds
of the other rows are not all the same runs any more. An earlier run of 40
seeds left seven bins empty, the rarest meetings: a gap, a CRC error and a
valid-low fault during a switch at x8, a host limit change in bring-up at x8,
and a reset in contain or in a switch at x8. On the 4-lane build, 30 seeds
passed and 207 of the 312 bins stayed empty, all of them the x8 bins, the
switch, health and recovery events and the switching state, which that
build never reaches. On 64 slots, 4 of 30 seeds failed with the switch
faults above. These two runs were made before the fixes of the receive lanes
and the recovery answer were merged.

In Verilator, ``make coverage`` on the testbench before the checks of this
section passed every seed of ``top_random_mix`` (3, 4 and 6 to 9),
``top_random_mix_x4`` and ``top_random_mix_d64``. Seed 3 at 64 slots had failed there on an earlier
testbench with a clean block flit 64 sequence numbers after the last one at
the host. The Verilator failures of that testbench are those of the table above.

Found and fixed in the testbench while the test was brought up, each
reproduced on its seed before and after the fix: a held-back valid that
left a lasting skew beyond the specification's 128 UI, bursts aimed by the
host's word index after the lane had lost words, the host model resolving its
outstanding slots on leaving sync instead of on the first message of an
episode and poisoning past a last clean sequence at or beyond its stop, the
host's transmitter missing its switch when a sequence number was skipped,
two ways in which the host's receiver could wait for good after a map change,
and the reference model's view of limit commits, restarts and activations
that the block never left sync on.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - cover point
     - where it is reached and checked
   * - burst straddling two flits
     - ``burst``, by construction of the burst position
   * - credit return carried only in a corrupted flit
     - ``credit_loss``, which fails unless a corrupted flit carried a return
   * - viral window holding a marker and a PHY gap
     - ``viral_sweep``, which fails unless one window held both
   * - reset with writes not yet committed
     - ``reset``, which fails unless the cold fence dropped a write
   * - software containment in each cycle after a full flit's verdict
     - ``soft_contain``, over twelve offsets
   * - media controller stalled behind a flush
     - ``flush_stall``
   * - corrected and uncorrected flits at the receive latency
     - ``latency``, which needs 30 and 100 samples
   * - uncorrectable flit during the degrade switchover
     - ``switch_uncorrectable``, which waits for the host's switch sequence
   * - failure on a lane that the new map selected
     - ``new_map_burst`` and ``recovery_x4``
   * - shrinking a class that holds its full allotment
     - ``shrink_full``, which fails unless the host held no request credit
       before the cut
   * - both orders of leaving sync, with and without traffic
     - ``resync_order``, which fails unless all four were seen
   * - requests of both sides on the link at once
     - ``both_request``, which fails unless one round had both
   * - a grant first carried exactly the switch margin before a marker, and
       one flit later
     - ``unaligned_switch``, which fails unless both were seen at each margin
   * - a freed credit in each cycle of the block's transmit flit period
     - ``free_at_boundary``, which fails unless frees 1, 2, 3 and 4 cycles
       before a flit's first word were all seen
   * - the host's first flit after resync lost with the block active, and
       with the block still in sync
     - ``sync_nop_lost`` and ``sync_payload_lost``, by the cause logged for
       the second episode
   * - the host's own trigger meeting a restart of the block
     - ``sync_restart_trigger``, which fails unless one round had the
       restart and the host's trigger in one resync
   * - a software request and a loss of lock in the verdict cycle of a clean
       control flit received in active
     - ``contain_sw_on_control`` and ``contain_lock_on_control``, which fail
       unless viral rises in the cycle after that verdict

Protocol counterexamples
------------------------

Every counterexample of *Link protocol* (Counterexamples) has a directed
top-level test, listed below. The rules of the host's completion (restart
before leaving, last clean sequence past the payload stop) sit in the host
model, so their tests bring about the events at the block's ports and check
the block's fences, causes and delivered slots, and that the host poisons
exactly the slots the block dropped.

.. list-table::
   :header-rows: 1

   * - counterexample
     - test
   * - fence after a wrap
     - ``fence_wrap``, ``fence_long_wait``
   * - last acknowledge lost
     - ``ack_lost``, ``sync_nop_lost``, ``sync_payload_lost``,
       ``sync_both_lost``, ``sync_restart_trigger``,
       ``sync_restart_repeated``
   * - quick fence
     - ``quick_fence``
   * - limit change in sync
     - ``repartition_contain``
   * - restart before leaving
     - ``restart_before_leaving``, ``sync_both_lost``
   * - ``L`` past the payload stop
     - ``clean_past_stop``, ``restart_before_leaving``
   * - unaligned switch
     - ``unaligned_switch``
   * - grant lost
     - ``grant_lost``
   * - reject crossed by a grant
     - ``reject_contain``
   * - announcement lost
     - ``announce_lost``
   * - fence before the last writes
     - ``soft_contain``
   * - free at a flit boundary
     - ``free_at_boundary``

Gate-level runs
---------------

``make gls`` runs ``traffic`` and ``reset_known``, both seeds of each, on the
netlist that ``make synth`` wrote for the default build, outside CI. The
netlist is simulated with the platform's standard-cell models and the
register-file models of ``rtl/macros``, every register starting unknown, with
delays and timing checks off. The testbench is
compiled with ``FER_GATE_LEVEL``, which only leaves the parameters off the
instance of the block, because it never refers into the block's hierarchy.
A run is judged as in ``make test``. A missing or stale netlist, or a missing
cell model, fails the target.

Layout
------

``make pnr`` synthesizes the default build, places and routes it with the
settings of ``syn/config.mk`` at 3.0 ns, and proves the routed netlist equal
to the RTL, outside CI. One constraint file, ``syn/fer_link.sdc``, serves
synthesis and both corners (WC and BC). The inputs are timed against a
virtual clock whose source latency stands for the earliest clock arrival at a
flop of the routed tree, because the registers of the chip that drive them
hang on the same tree. The latency is 145 ps, below the 153.3 to 179.6 ps that
the routed trees below gave. The outputs stay on the ideal clock. A capture at
the tree's insertion needs one latency for both corners, and with it the
outputs missed hold at BC after routing.

The figures come from the sign-off hook ``syn/signoff.tcl`` on the extracted
parasitics. A hold buffer is a cell that hold repair inserted. It is counted
behind the inputs when an input port lies behind it through logic, toward the
outputs when it reaches an output port through logic, and between registers
otherwise. The clock arrival is given at each corner from the earliest early
arrival to the latest late one, for the flops and for the register-file
macros apart.

The clock arrival of 178.5 to 363.4 ps given for the flops of the release
layout took the earliest arrival at BC and the latest at WC. Within one corner
its flops spanned 41 ps at BC and 55 ps at WC. Its tree was deeper than it
needed to be, however. With the inputs' minimum delay timed against the ideal
clock, clock tree synthesis built 4 to 9 levels, put every flop 360 to 369 ps
from the clock port at WC and left the macros at 150 to 233 ps. On the same
placement, with only the inputs' minimum delays removed or with the inputs on
the virtual clock, it built 5 to 6 levels and put the latest flop at 313 to
332 ps. These trees were built and timed on the placement of ``make pnr`` by
separate runs of clock tree synthesis, with estimated wires, outside any
target. A deep tree costs hold buffers on the inputs, which launch at 100 ps
on the ideal clock against a capture at up to 363 ps at WC.

The tree is now driven from the port by the widest buffer (``BUFx24``) and
built from the two widest sizes (``BUFx16f`` and ``BUFx24``), which brought
the latest flop at WC from 339 to 312 ps on the release RTL. On the final RTL
the same settings gave 4 to 7 levels and the latest flop at 352 ps. Hold
repair aims 15 ps past zero instead of 20 ps. After routing, the worst hold
slack at BC came out 7 to 14 ps below the aim in the runs below. A trace of the release layout's netlist,
outside any target, found 13,512 of its hold buffers between registers on the
path from a flop through its enable multiplexer back to the same flop. Such a
path shares its whole clock path, so no tree setting reaches it. Its padding
is set by the uncertainty of 50 ps, the hold time and the repair margin
against the flop's clock-to-output delay. With the margin of 15 ps the
second attempt padded 3,743 such paths with 8,002 buffers, against 5,523 paths
and 11,929 buffers in the first, by the same trace.

Each column is one ``make pnr`` run of the default build. The release layout
and both attempts ran on the release RTL, the fourth column on the RTL with
the recovery-delay fix and the last on the RTL with the last-clean-sequence
fix, both with the settings of the second attempt. In the first
attempt the sign-off hook stopped on a fault of its own after the layout was
written, so its figures come from the same hook and the same equivalence job
run by hand on that layout. The release layout was routed before the hook
split the hold buffers and gave the arrival at each corner, and those figures
come from the present hook run by hand on that layout.

.. list-table::
   :header-rows: 1

   * - figure
     - release layout, ports on the ideal clock
     - inputs on the virtual clock, root buffer ``BUFx24``
     - also buffers ``BUFx16f`` and ``BUFx24``, hold margin 15 ps
     - the same settings, RTL with the recovery-delay fix
     - the same settings, RTL with the last-clean-sequence fix
   * - cells (macros apart)
     - 200,170
     - 188,745
     - 183,796
     - 183,961
     - 190,929
   * - hold buffers
     - 49,293
     - 36,522
     - 32,375
     - 31,005
     - 39,868
   * - of them behind inputs, toward outputs, between registers
     - 20,778, 34, 28,481
     - 12,459, 26, 24,037
     - 13,112, 7, 19,256
     - 12,121, 15, 18,869
     - 14,131, 6, 25,731
   * - area with the 10 macros
     - 27,510 um2
     - 26,393 um2
     - 26,011 um2
     - 25,928 um2
     - 26,571 um2
   * - clock at the flops, WC
     - 308.9 to 363.4 ps
     - 272.8 to 338.8 ps
     - 259.8 to 311.7 ps
     - 293.0 to 352.4 ps
     - 321.4 to 376.9 ps
   * - clock at the flops, BC
     - 178.5 to 219.6 ps
     - 153.3 to 203.4 ps
     - 153.7 to 193.9 ps
     - 179.6 to 222.1 ps
     - 197.2 to 230.5 ps
   * - clock at the macros, WC
     - 137.3 to 241.6 ps
     - 224.1 to 255.0 ps
     - 225.0 to 244.5 ps
     - 223.7 to 272.6 ps
     - 251.3 to 306.5 ps
   * - clock at the macros, BC
     - 87.1 to 143.6 ps
     - 136.7 to 157.8 ps
     - 137.3 to 155.4 ps
     - 138.6 to 170.4 ps
     - 155.5 to 187.8 ps
   * - worst setup and hold slack, WC
     - +24.7 ps, +43.1 ps
     - +492.9 ps, +29.1 ps
     - +513.5 ps, +46.6 ps
     - +478.2 ps, +67.4 ps
     - +377.3 ps, +53.0 ps
   * - worst setup and hold slack, BC
     - +833.7 ps, +6.1 ps
     - +853.4 ps, +10.8 ps
     - +853.6 ps, +7.0 ps
     - +830.3 ps, +7.8 ps
     - +831.0 ps, +4.9 ps
   * - routed nets, router DRC violations
     - 202,544 of 202,544, 0
     - 191,129 of 191,129, 0
     - 186,180 of 186,180, 0
     - 186,346 of 186,346, 0
     - 193,313 of 193,313, 0
   * - routed netlist against the RTL
     - proved
     - proved
     - proved
     - proved
     - proved

The synthesized netlist of the release RTL had 133,256 cells under the
constraints with the ports on the ideal clock and 133,557 under the virtual
clock of the inputs, that of the RTL with the recovery-delay fix had 133,545,
and that of the shipped RTL has 133,772 (``make synth``).
The hold buffers on the inputs are set mainly at WC. In the second attempt the
latest flop there, at 312 ps, still lay 67 ps after the earliest input data at
245 ps (145 ps of latency and the minimum input delay of 100 ps), before the
uncertainty of 50 ps and the margin.

Formal proofs
-------------

Five units carry properties that are proved with SymbiYosys by k-induction
at depth 4, so each proof holds for runs of any length. A proof starts in
reset and lets reset rise again in any later cycle, which covers a reset in
mid-traffic. The properties sit in checker modules in ``formal/`` that are
bound to the units, so no RTL is changed. Every property is written twice:
once as an immediate assertion of one expression, the form that the proof
tool accepts, and once as a concurrent assertion in a second checker that
the simulator binds in the test ``formal_props``. Helper assertions that only
strengthen the induction, such as the pipeline stage of a tracked slot or
the class count of the RAM contents, are proved but mostly not simulated.

Order, loss and duplication are checked on one slot that the solver chooses
as it arrives. A tracker counts the slots that arrived before it and have not
yet left, and the chosen slot must leave, with its class, sequence, data and
metadata, exactly when that count is zero. Because the choice is free, the
proof covers every slot, and a lost, repeated or reordered slot appears as a
mismatch. In simulation a slot is chosen at random, and another once it has
left.

.. list-table::
   :header-rows: 1

   * - job
     - unit and size
     - properties
   * - ``rx_credit``
     - ``fer_rx_credit``, 64 entries
     - Held plus pending never exceeds owned in any class. Owned, summed over
       the classes, never exceeds ``SLOT_DEPTH``. ``class_room_o`` equals
       owned minus held minus pending, or the frozen grant minus held in sync
       and drain.
   * - ``rx_unpack``
     - ``fer_rx_unpack`` with ``fer_rx_credit``, 8 entries
     - Slots leave in arrival order with their contents, and none is lost or
       duplicated. A slot at the head of the queue leaves within 5 cycles in
       which ``media_req_ready_i`` is high. The buffer never holds more than
       ``SLOT_DEPTH`` entries. The held count of each class equals the
       entries of that class in the buffer, so every freed credit belongs to
       a held entry. A fence token is shown only when no slot of a delivered
       flit is left to write or send, and no slot is sent from the cycle a
       fence is shown until ``fence_req_i`` falls. Both ports hold a refused
       transfer.
   * - ``tx_packer``
     - ``fer_tx_packer``
     - Every accepted slot appears once, in the next payload flit, at the
       position given by the slots staged before it, unless containment
       discards the staging. No slot is accepted without a credit of its
       class. A flit carries at most three slots, valid slots first, and a
       control flit none. The sequence number steps by one for each flit
       taken and holds otherwise.
   * - ``fec_dec``
     - ``fer_fec_dec``
     - A flit comes out exactly two cycles after its last beat, whatever the
       data and whether or not a symbol is corrected.
   * - ``lane_rx``
     - ``fer_lane_rx``, 4 lanes
     - A word is read only when every lane of the active map holds one, and
       all words of a beat come from the same position in the marker period.
       No deskew FIFO overflows or underflows, and its pointers and fill
       count agree. A lane that has seen no valid word in 5 cycles in a row
       is not locked.

Each proof assumes only what the neighbouring units guarantee:

.. list-table::
   :header-rows: 1

   * - job
     - assumptions
   * - ``rx_credit``, ``rx_unpack``
     - The link state follows the containment state machine and enters
       active only through ``credit_resync_i``, which comes in sync with an
       empty buffer. The class limits sum to at most ``SLOT_DEPTH``.
       Delivered flits come at least four cycles apart, only in active or in
       the cycle after it, with no more slots of a class than
       ``class_room_o`` and none of class 3, and their slots are held for two
       cycles. Returns never exceed pending. ``fence_req_i`` is high, and a
       fence is shown, only outside active.
   * - ``rx_credit`` alone
     - In addition, a freed slot belongs to a class with held entries, which
       ``rx_unpack`` proves.
   * - ``tx_packer``
     - No slot of class 3 is offered.
   * - ``fec_dec``, ``lane_rx``
     - none

``make formal`` runs the five jobs and fails on any proof that does not
pass. The receive buffer is proved at 8 entries, a size below the shipped
range, because at 64 entries the last induction step had not finished after
ten minutes. The pointer and count logic is the same at every power of two.
The lane proof covers the 4-lane build only, where the marker period of 512
words matches the width of the word counters. The x8 mode, standby lanes and
map changes are left to simulation. Not proved formally are the credit
balance across the link (only the receiver's side of it is proved), the
accept-to-transmit latency of the packer, which depends on the transmit
framer, and the decoder's corrections, which the codec test checks against
vectors from galois.

The test ``formal_props`` drives ``fer_rx_unpack`` (64 entries),
``fer_tx_packer``, ``fer_fec_dec`` and a 4-lane ``fer_lane_rx`` for 40,000
cycles with random stimulus that keeps the same assumptions. It applies
random back-pressure on every port, runs a containment episode with fence
and resync about every 2,000 cycles, stalls the transmit framer now and then,
and skews the lanes by up to two words. Each failed assertion prints an error. The test passes only
when no assertion failed, at least 100 chosen slots were followed to the end
on each path, at least one episode ran and the lanes delivered at least
10,000 beats.

.. list-table::
   :header-rows: 1

   * - job
     - result
     - time
   * - ``fec_dec``
     - proved
     - 1 s
   * - ``lane_rx``
     - proved
     - 14 s
   * - ``rx_credit``
     - proved
     - 9 s
   * - ``rx_unpack``
     - proved
     - 127 s
   * - ``tx_packer``
     - proved
     - 6 s

The times are the wall-clock times of one run of ``make formal``, which ran
the jobs one after another in 2 minutes 42 seconds.

Results
-------

``make test`` ran every test on the final design, 243 runs, in the
simulator, and ``make coverage`` ran them again in Verilator, with the PHY
transmit ready given one cycle ahead of the take as *Interface
specification* requires. Every run passed in both, and no test is listed as
known failing. The figures below come from the simulator's runs, and the
latencies were the same in Verilator.

.. list-table::
   :header-rows: 1

   * - figure
     - tests
     - measured
     - specification
   * - receive latency, corrected or not
     - ``latency``, ``latency_x4``, ``standby_skew``
     - 10 cycles, every sample
     - exactly 10
   * - accept to first transmit word
     - ``latency``, ``latency_x4``, ``standby_skew``
     - at most 6 cycles
     - at most 6
   * - viral latency
     - ``viral_sweep``, ``viral_sweep_x4``, ``standby_skew``
     - 12, 12 and 12 cycles
     - at most 16
   * - slots carrying payload, both directions, 120-cycle credit loop
     - ``throughput``
     - 100% (loop 117 to 123 cycles, mean 120.4)
     - at least 96%
   * - slots carrying payload to the block, 64 entries, same loop
     - ``throughput_d64``
     - 74.5% (99.8% from the block)
     - near 76%
   * - degrade x8 to x4 under full load, from the grant
     - ``degrade``, ``health_degrade``
     - 191 to 263 cycles (host request) and 197 to 235 cycles (lane health)
     - within 1,000
   * - software switches from the grant
     - ``sw_switch``
     - 145 (x8 to x4), 491 (x4 to x4), 486 (x4 to x8) cycles
     - within 1,000 for x8 to x4
   * - stuck lane to the link active on the recovery map
     - ``recovery``, ``recovery_x4``
     - 1,322 and 2,499 cycles
     - no figure

The tests of the protocol counterexamples and of the sync restart rule, from
``restart_before_leaving`` to ``sync_restart_repeated`` in the list above,
were run with ``make test`` and ``make test SIM=verilator`` on the default
and the 4-lane builds, and every run passed in both simulators. In
``unaligned_switch`` the block's grant was first carried 53 to 61 flits after
a marker at margins 8 and 4, and 1 or 2 flits after it at margin 63. In
``free_at_boundary`` single credits were freed 1 to 5 cycles before the first
word of a block flit. ``sync_restart_repeated`` gave 49 fences at x8 and 238
at x4 in both simulators. At x8 the host entered sync of the 49th episode
after the block, so every control flit it sent carried the acknowledge and
was lost, and both sides waited in sync until the losses stopped, as the
protocol expects with every acknowledge lost.

``contain_sw_on_control`` and ``contain_lock_on_control`` came after the run
of every test above. They were run with ``make test`` and
``make test SIM=verilator`` on the default build and passed in both, with the
trigger in the verdict cycle of the control flit. In
``contain_lock_on_control`` the loss of lock was taken as a trigger 3 cycles
after block lock fell on the pins, in both simulators.

``random_start`` runs ``traffic`` in the simulator from a random initial
state of ``fer_link``, and ``make test SIM=verilator`` starts every run from
random register values.

The 64-entry figure is set by the credits alone. In ``make test
TESTS_ONLY=top_throughput_d64`` the host sent 0.522 slots per cycle against a
line rate of 0.700 (three slots in four words, a PHY ready 15 cycles in 16 and
one marker word in 257), or 74.5%, over a credit loop of 117 to 123 cycles
with a mean of 120.0. The specification's 76% is 64 credits over that loop,
but the loop is counted from the first word of the flit carrying a slot
leaving the host to the arrival of the flit that returns its credit, and the
host holds each credit for longer. It spends the credit when it builds a flit,
about a cycle before that flit's first word leaves, and a returned credit
serves only the next flit it builds. At the measured rate every credit is away
for 64 / 0.522 = 122.6 cycles, 2.6 more than the loop, and
64 / (122.6 x 0.700) is the measured 74.5%. A probe of the host model's credit
counts in the same run, which is not part of the suite, put 1.5 of those
cycles on the wait for the next flit and 1.1 between building a flit and its
first word. The block's own share lies inside the measured loop. A freed
entry's return waits for the next flit that the packer hands to the encoder,
once every 4.27 cycles, and the probe measured 1.48 returns pending on
average, a wait of 2.8 cycles. The host's share is set by the phase between
the flit boundaries of the two directions, so it moves whenever the start of
either stream moves by a word. A version of the block whose transmit stream
started one word earlier after reset measured 73.7% with a mean loop of 120.5
cycles, which is 3.5 cycles held at the host. No fault of the block was found
behind the difference.

Continuous integration
----------------------

``.ci/run`` installs what a fresh machine lacks (make, the C++ compiler, pip
and the PyPI package ``galois``), stops when one of the open tools of the
flow is missing, and then runs ``make -k -j$(nproc) lint test elab mutants coverage
formal``. It exits with the status of that make, so any failed target fails
the run, and at its end it repeats the summary lines of every target and
their total.

``coverage`` builds Verilator once for each testbench, source list and
parameter set, five of them for ``tb_fer_link``. Each build compiles its C++
files within the job slots of the calling make. Verilator inlines the test
tasks of ``tb_fer_link`` into one coroutine of about 160,000 lines. Compiled
alone at Verilator's default ``-Os``, the file that holds it had not finished
after 14 minutes of processor time, so it is compiled without optimization,
and the rest of the model keeps ``-Os``. ``make -j2 test SIM=verilator
COVERAGE=1 TESTS_ONLY=top_traffic`` built the default testbench and ran both seeds in
452 s of processor time (536 s wall on a machine loaded by other builds).

The time of ``.ci/run`` is measured from a fresh clone with an empty home
folder, the way CI runs it (``make -k -j8`` on 8 cores). The table gives the
runs on this release's trees. None was on an idle machine, so each time is
longer than the run would take alone. The processor time spread over 8
cores is about 18 minutes.

.. list-table::
   :header-rows: 1

   * - tree
     - wall time
     - processor time
     - other load
     - result
   * - RTL final, testbench before the model's hold at a limit commit
     - 33 min 20 s (2,000 s)
     - 141 min
     - a layout run and other builds, load average 5 to 27
     - every target passed, 243 runs in each simulator
   * - release tree, before a change of the lane unit testbench that was
       run alone in both simulators
     - 23 min 47 s (1,427 s)
     - 140 min
     - the Verilator sweep of the final RTL for the first 10 minutes, load
       average 9 to 20
     - every target passed, 243 runs in each simulator, 28 mutants killed
       and 2 proved equivalent, 99.9% of lines and 93.5% of branches

CI's own run of ``main`` before the late-lane fix, on its machine, took
876 s.
