Interface specification
=======================

Ferrierite-LL is the module-side link layer of a persistent-memory module. It
sends and receives 256-byte flits over four or eight PHY lanes, corrects any
single-lane burst of up to 57 bits with eight interleaved Reed-Solomon
codewords, and checks a CRC-32 after correction. Received slots are delivered
on the media request stream, and slots offered on the media response stream
are packed into flits for the host. An uncorrectable flit is never replayed.
The link goes viral, fences persistence at the last clean flit and
resynchronizes credits and sequence numbers without a retrain. The lane width
and the credit partition can change under live traffic.

This chapter specifies what is seen at the ports. The link protocol
(containment, resync, reconfiguration) is specified in the chapter
*Link protocol*, the code in *SSC-DSD code*, the lanes in *Lane framing*, the
registers in *Registers*, and the internal structure in *Microarchitecture*.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - values
     - default
     - meaning
   * - ``NUM_LANES``
     - 4, 8
     - 8
     - lanes of the PHY; a 4-lane build runs x4 only
   * - ``SLOT_DEPTH``
     - 64, 128, 192, 256
     - 128
     - entries of the receive slot buffer

Clock and reset
---------------

The block has one clock, ``clk_i``, at 333 MHz (3.0 ns). Every port is
sampled and driven on its rising edge. ``rst_ni`` is an asynchronous
active-low reset whose release must be synchronous to ``clk_i``. The block has
a single reset domain, and the APB4 port has no reset of its own. The PHY
presents data in ``clk_i``. ``phy_rx_block_lock_i`` and
``phy_rx_elec_idle_i`` are treated as asynchronous and are synchronized inside
the block.

While ``rst_ni`` is low no port accepts or offers a transfer:
``media_rsp_ready_o``, ``media_req_valid_o``, ``commit_valid_o``,
``pready_o`` and ``irq_o`` are low, ``viral_o`` is low, every transmit lane
drives electrical idle with zero data, and the inputs are ignored. The first
cycle after ``rst_ni`` rises is an ordinary cycle. An APB access started in it
completes normally, and a media response slot offered in it waits, because
the link is draining and has no credits yet. See *Bring-up after reset* for
what follows.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``phy_rx_data_i``
     - in
     - ``NUM_LANES`` x 64
     - receive word per lane
   * - ``phy_rx_valid_i``
     - in
     - ``NUM_LANES``
     - receive word valid per lane, with the gaps allowed in *Lanes*
   * - ``phy_rx_block_lock_i``
     - in
     - ``NUM_LANES``
     - PHY block lock per lane, asynchronous
   * - ``phy_rx_elec_idle_i``
     - in
     - ``NUM_LANES``
     - PHY electrical idle per lane, asynchronous
   * - ``phy_tx_data_o``
     - out
     - ``NUM_LANES`` x 64
     - transmit word per lane
   * - ``phy_tx_elec_idle_o``
     - out
     - ``NUM_LANES``
     - transmit electrical idle per lane (disabled lanes and reset)
   * - ``phy_tx_ready_i``
     - in
     - 1
     - the PHY takes the word presented in the next cycle on every lane
   * - ``media_req_valid_o``
     - out
     - 1
     - a received slot is offered
   * - ``media_req_ready_i``
     - in
     - 1
     - the media controller takes the slot
   * - ``media_req_class_o``
     - out
     - 2
     - class of the slot (request 0, response 1, persistent flush 2)
   * - ``media_req_data_o``
     - out
     - 512
     - slot data, byte 0 in bits 7 to 0
   * - ``media_req_meta_o``
     - out
     - 64
     - slot metadata
   * - ``media_req_seq_o``
     - out
     - 12
     - sequence number of the flit that carried the slot
   * - ``media_rsp_valid_i``
     - in
     - 1
     - the media controller offers a slot to send
   * - ``media_rsp_ready_o``
     - out
     - 1
     - the block takes the slot
   * - ``media_rsp_class_i``
     - in
     - 2
     - class of the slot; 3 must not be offered
   * - ``media_rsp_data_i``
     - in
     - 512
     - slot data
   * - ``media_rsp_meta_i``
     - in
     - 64
     - slot metadata
   * - ``commit_valid_o``
     - out
     - 1
     - a commit or fence token is offered
   * - ``commit_ready_i``
     - in
     - 1
     - the media controller accepts the token
   * - ``commit_seq_o``
     - out
     - 12
     - sequence of the token (see *Commit port*)
   * - ``commit_fence_o``
     - out
     - 1
     - the token is a fence
   * - ``commit_cold_o``
     - out
     - 1
     - the fence is the cold fence after reset
   * - ``viral_o``
     - out
     - 1
     - the link is viral (containment or bring-up drain)
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata_i``, ``prdata_o``
     - in, out
     - 32 each
     - APB4 data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, accepted and ignored
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1 each
     - APB4 response
   * - ``irq_o``
     - out
     - 1
     - interrupt, level, high while an unmasked cause is pending

Every valid/ready pair follows the usual rules: a transfer happens in a cycle
with both high, and an offer, once made, holds its payload stable until it is
taken. The block never lowers ``media_req_valid_o`` or ``commit_valid_o``
before the transfer, except by reset.

Flit format
-----------

A flit is 256 bytes, numbered 0 to 255 in transmission order. As a vector,
byte ``i`` occupies bits ``8i+7`` to ``8i``, and multi-byte fields are
little-endian.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 0 to 3
     - header
   * - 4 to 11
     - link control
   * - 12 to 83, 84 to 155, 156 to 227
     - slots 0, 1 and 2, each 64 data bytes then 8 metadata bytes
   * - 228 to 231
     - CRC-32 over bytes 0 to 227
   * - 232 to 255
     - 24 check bytes of the Reed-Solomon code

Header (bits of the 32-bit field in bytes 0 to 3):

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - values
   * - 1:0
     - type
     - 0 NOP, 1 payload, 2 control, 3 reserved (a protocol error)
   * - 13:2
     - sequence
     - 12 bits, one more than the previous flit, wrapping
   * - 14
     - viral
     - set in every flit sent while the sender is viral
   * - 17:15
     - slot valid
     - bit ``k`` for slot ``k``
   * - 23:18
     - slot class
     - two bits per slot, slot ``k`` at bits ``18+2k`` and up
   * - 31:24
     - reserved
     - sent as zero, ignored

Link control (bits of the 64-bit field in bytes 4 to 11):

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - values
   * - 7:0, 15:8, 23:16
     - credit return
     - credits returned for classes 0, 1 and 2, at most 255 each
   * - 27:24
     - reconfiguration opcode
     - 0 none, 1 request, 2 grant, 3 reject, 4 switch announcement; others a
       protocol error
   * - 35:28
     - lane map
     - argument of the opcode
   * - 47:36
     - switch sequence
     - argument of the opcode
   * - 63:48
     - reserved
     - sent as zero, ignored

A payload flit carries one to three valid slots, packed from slot 0 in the
order the slots were accepted. A NOP flit carries no slot. A control flit
carries no slot, and its bytes 12 to 19 hold the resync message below, the
rest of the slot area being zero. The receiver ignores the viral bit and the
credit returns of a control flit. Every flit, NOP and control flits included,
takes the next sequence number.

Resync message (bits of the 64-bit field in bytes 12 to 19 of a control flit):

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 11:0
     - next sequence of the sender (the sequence of this flit plus one)
   * - 23:12
     - last clean sequence the sender received
   * - 24
     - cold start: the sender has come out of reset and has no last clean
       sequence
   * - 25
     - acknowledge: the sender holds the partner's message of this episode
   * - 33:26
     - episode number
   * - 42:34, 51:43, 60:52
     - credits the sender grants for classes 0, 1 and 2
   * - 63:61
     - reserved, zero

The CRC is the IEEE 802.3 CRC-32 (reflected, polynomial 0x04C11DB7, initial
value and final XOR 0xFFFFFFFF, as computed by ``zlib.crc32``) over bytes 0
to 227, stored little-endian in bytes 228 to 231. The code is specified in
*SSC-DSD code*: byte ``i`` is symbol ``i div 8`` of codeword ``i mod 8``,
bytes 232 to 255 are the check symbols, and any error confined to one
symbol of each codeword is corrected.

Lanes
-----

Every lane carries eight consecutive flit bytes per 64-bit word, byte ``8n``
of the word in bits 7 to 0. At x8 logical lane ``l`` carries bytes
``64b+8l`` to ``64b+8l+7`` in word ``b`` of the flit (four words per lane). At
x4 logical lane ``l`` carries bytes ``32w+8l`` to ``32w+8l+7`` in word ``w``
(eight words per lane). Logical lane ``k`` is the ``k``-th set bit, counting
from lane 0, of the lane map, an 8-bit mask of physical lanes. A burst of up
to 57 bits on one lane touches at most eight consecutive bytes of that lane,
which always lie in eight different codewords.

Every 64 flits the transmitter sends one alignment marker word on every
enabled lane at the same word time, and the next flit starts right after it.
A marker carries:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - check byte, CRC-8 (polynomial 0x07, zero initial value, most significant
       bit first) over bits 63 to 8
   * - 11:8
     - reserved, zero
   * - 14:12
     - logical lane of this lane in the map
   * - 15
     - recovery request
   * - 23:16
     - recovery map
   * - 31:24
     - lane map of the flits that follow the marker
   * - 63:32
     - pattern 0x4F1DB7A2

A lane map changes only at a marker, and the marker already carries the new
map. A single bad marker on a lane (one hit by a burst, for example) costs no
flit, also when it is the marker that carries a new map. Enabled lanes outside
the map (standby lanes) carry the markers and an all-zero idle word otherwise,
so the partner keeps them locked. Lanes disabled in the registers drive
``phy_tx_elec_idle_o`` high and zero data. The receiver accepts up to 128 UI
(two words) of lane-to-lane skew and a ``phy_rx_valid_i`` pattern on each lane
that keeps two limits:

* no lane holds ``phy_rx_valid_i`` low for more than 4 cycles in a row;
* the words sent in one transmit word time reach every enabled lane within 4
  cycles of the first lane to deliver one of them, skew included.

A PHY at 20 Gb/s delivers a 64-bit word in 15 cycles of 16, so it holds valid
low in one cycle of 16 on each lane, at a phase of its own, and stays inside
both limits with the full skew. Within them every word is delivered and the
receive latency is as stated under *Performance*.

A lane that delivers no valid word in 5 consecutive cycles (the silence limit,
one more than the longest gap allowed) loses its lock. If ``phy_rx_valid_i``
of a lane that is locked, or confirming its lock, is low in cycles t to t+4,
the lane is out of lock from cycle t+5 at the latest (``MAP_STATUS.LOCKED``),
and it relocks on two markers once valid words return. Block lock low and
electrical idle high drop the lock at once. On a lane of the active receive
map, or of a map that the markers of the active lanes announce, the loss of
lock triggers containment and, past the recovery delay, the recovery remap.
The delay runs from the first loss of lock until a flit is received again, so
a lane that relocks and loses its lock before every marker boundary is
remapped too (*Link protocol*, section *Lane switch*). On any other standby
lane the loss of lock causes no containment episode, leaves the receive
latency unchanged, and removes the lane from the maps that the block requests
until it relocks. An active lane whose valid stops can also be dropped by the
deskew logic at about the same time, when the FIFO of another active lane
fills, and a standby lane that stops close to its marker by the skew window
check. The details of lock, deskew and map adoption are in *Lane framing*.

PHY transmit
------------

The PHY gives its ready one cycle ahead of the word it takes.
``phy_tx_ready_i`` high in cycle t means that the PHY takes the word presented
on every lane of ``phy_tx_data_o`` in cycle t+1, and low means that it does
not take that word. A word stays on the pins until the cycle in which it is
taken, and the next word is presented in the cycle after that. All lanes
advance together. The block registers ``phy_tx_ready_i`` before any use, so
the pin is timed like any other registered input. Latencies to a transmit word
count to the cycle in which the PHY takes it.

The block ignores ``phy_tx_ready_i`` while ``rst_ni`` is low. In the first
cycle after reset the pins still hold their reset value (zero data,
electrical idle high), and the block counts no word as taken in it, whatever
ready was in the last cycle of reset, so a PHY that takes the reset value
there takes nothing of the link. Ready in the first cycle after reset is the
first that counts. The first word taken on its strength is a zero word, and
the first alignment marker follows it.

Media streams
-------------

The media request stream delivers received slots, one per transfer, in the
order their flits were received and, within a flit, in slot order. It carries
all three classes in one stream, so each class is in order and a persistent
flush stays behind the writes it follows. Only slots of clean flits received
while the link is active are delivered, and every such slot is delivered
exactly once. The media controller can hold ``media_req_ready_i`` low for any
time. It never needs a commit token before it takes a slot.

The media response stream takes slots to send, one per transfer, in order.
A slot is taken only when its class has a transmit credit, so a slot of a
class without credit holds the stream. Taken slots are sent in flits in the
order taken, up to three per flit. While the link is viral (containment and
the bring-up drain) the block takes every offered slot at one per cycle and
discards it. The discarded slots are counted in the registers. The host
completes as poisoned every transaction whose response it has not received.

Commit port
-----------

A token on the commit port releases writes to persistence. A token covers
every slot delivered on the media request stream before the cycle in which the
token is accepted. Sequence numbers are never compared, so a slot that waited
in the buffer across a sequence wrap is covered like any other.

.. list-table::
   :header-rows: 1

   * - token
     - ``commit_fence_o``
     - ``commit_cold_o``
     - ``commit_seq_o``
     - media controller action on acceptance
   * - commit
     - 0
     - 0
     - sequence of the latest slot delivered when the token was raised
     - may make persistent every write the token covers
   * - fence
     - 1
     - 0
     - last clean sequence ``L``
     - makes persistent every write the token covers, then offers every
       response it owes
   * - cold fence
     - 1
     - 1
     - ignored
     - drops every write not covered by an earlier accepted token, then offers
       every response it owes

A commit token is raised when at least one slot has been delivered since the
last accepted token. While it waits, later deliveries are covered by it
too. Its fields hold stable until it is accepted. A fence is raised during
containment once the buffer is empty and no slot of a flit up to ``L`` is
still on its way into it, so every slot of flits up to ``L`` has been
delivered before the fence is raised. A commit token still shown at that
moment is accepted first, unchanged, and the fence follows it. A token due
but not yet shown is not raised, and the fence covers its slots. No slot is
delivered between the raising of a fence and its acceptance. The cold fence
is raised during the bring-up drain after reset, and tells the media
controller that every write it had not been told to commit is lost.

Credits
-------

Both directions use credit flow control per class, by the rules and the
credit equality of *Link protocol* (Credits and repartition). The module's
transmit credits for each class come from the host's grant in the resync
message and from the host's credit returns in delivered flits. A partner
grants at most 256 credits per class, although the grant field can hold 511.
A credit is taken when a slot is accepted on the media response stream.

The receive slot buffer has ``SLOT_DEPTH`` entries shared by the classes.
Each class has a limit, set in the registers, and the limits sum to at most
``SLOT_DEPTH``. A freed entry becomes a pending credit return of its class,
and every flit sent carries up to 255 pending returns per class (control
flits carry none). A flit that carries more slots of a class than the host
could hold credits for is a protocol error.

New limits are written to shadow registers and committed. A commit written
in cycle ``w`` (the access phase) is applied in the first cycle ``v`` after
``w`` in which the module gives a verdict on a received flit or the link is
not active. The new limits decide withholding and growth from cycle
``v + 2``, so a slot sent in cycle ``v + 1`` is judged against the old ones.
A class above its new limit withholds each credit freed in it, instead of
returning it, until it owns no more than its new limit. A class below its new
limit receives extra returns only from entries that no class owns, so the
buffer cannot overflow. A repartition in progress is shown in a status
register. The grant sent in the resync message is frozen at the limits in
force when the link enters sync. That is the cycle after the media controller
accepts the fence, and after reset the cycle in which the receive map is
adopted once the cold fence has been accepted. Limits that take effect while
the link is in sync apply as an ordinary repartition after resync. Limits
that take effect between a trigger and the acceptance of the fence are part
of the frozen grant.

Cycle numbers below count from cycle 0 of a received flit, the cycle in
which its last word is valid on the receive pins of the last lane to deliver
it. The module gives the verdict on it in cycle 6. Each event counts from
the end of the cycle in which it happens. The terms of the equality are seen
as follows:

.. list-table::
   :header-rows: 1

   * - term
     - host to module (the module receives)
     - module to host (the module sends)
   * - sender's credits
     - kept by the host
     - ``TX_CREDIT``, which returns the credits held in the setup phase of
       the read
   * - slots in flight
     - slots the host has taken credits for, until the verdict of their flit
     - media response transfers while ``viral_o`` is low, until the host
       takes the slot from a delivered flit
   * - entries held
     - slots of delivered flits from their verdict, less media request
       transfers of the class
     - kept by the host
   * - credits pending
     - credits freed or grown, less the returns of module flits formed since
       the module left sync
     - kept by the host
   * - returns in flight
     - returns in module flits from the flit boundary until the host takes
       them
     - returns in host flits from their formation until the module's verdict
       on the flit
   * - credits owned
     - the frozen grant, changed by withheld frees and growth steps
     - kept by the host

In the module-to-host direction ``TX_CREDIT`` follows from the ports between
reads. From the first cycle in which ``viral_o`` is low it holds the host's
grant, plus the returns of the flit that ended resync when resync ended by
flit. It then gains the returns of every host flit the module delivers, from
the end of the verdict cycle, and loses one for each media response transfer
while ``viral_o`` is low, from the end of that transfer's cycle.

In the host-to-module direction the module's held, pending and owned counts
are not visible, and follow from the transfers on the media request stream
and the returns in module flits:

- The slots in flight plus the entries held of a class are the slots of the
  class the host has taken credits for since it last left sync, less the
  media request transfers of the class since ``viral_o`` last fell.
- A media request transfer in cycle ``t`` frees one credit of its class in
  that cycle. The credit is withheld, and owned drops by one, if the class
  owned more than its limit at the start of cycle ``t``. Otherwise it becomes
  pending.
- In every cycle in which a class owned less than its limit at the start of
  the cycle, and the classes together owned less than ``SLOT_DEPTH``, the
  lowest-numbered such class gains one owned and one pending credit.
- Module flit ``s`` is formed in the cycle in which the framer takes the last
  beat of flit ``s - 1``, which is the cycle before the first word of that
  beat is on the transmit pins (the fourth word of the flit on each lane at
  x8, the seventh at x4). It carries, per class, every credit that became
  pending before that cycle and that no earlier flit carried, at most 255.

Hence the credits pending at the end of any cycle equal owned minus the other
four terms, and the returns of each module flit equal the credits pending at
the end of the cycle before it is formed, at most 255 per class. Once the
repartitions of both sides have finished and the link is idle, the host holds
exactly the module's limits as credits and ``TX_CREDIT`` shows exactly the
host's limits. While a shrink is unfinished the sender can hold more credits
than the receiver's new limit, but never more than the receiver owns.

Containment
-----------

The link has the states locking, drain, sync, active and contain. In active a
trigger moves the link to contain. The triggers are an uncorrectable flit, a
CRC error after correction, a sequence error, a clean payload or NOP flit with
the host's viral bit, a protocol error, loss of lock on a lane of the active
map or of a map announced in its markers, a software request, and a control
flit of a new episode from the host. On a trigger the last clean sequence
``L`` is the expected sequence minus one. The triggering flit and every later
flit until resync are dropped: no slot is written and no credit return is
taken, although their reconfiguration messages are still read from flits that
pass the CRC.

From the trigger until the end of resync ``viral_o`` is high, every header
sent carries viral, and no payload flit is sent. Slots of flits up to ``L``
still in the buffer are delivered normally, then the fence is raised. After
the media controller accepts it, the resync handshake runs in control flits,
as specified in *Link protocol*. On leaving it, the transmit credits are the
host's grant and the expected sequence is the host's next sequence, and
``viral_o`` falls.

Bring-up after reset
--------------------

After reset the link first drains the media side. ``viral_o`` is high, every
slot offered on the media response stream is taken and discarded, and the
cold fence is raised. The link then waits for the lanes to lock, sends
control flits with the cold-start flag, and runs the resync handshake. Fence
and resync time-outs are set in the registers. When one expires the link
stays where it is, logs the cause and raises the interrupt.

A host-to-module lane that is dead or silent from reset, that locks and
loses its lock again before every adoption, or that locks but trails the
other lanes by more than the deskew FIFOs cover, does not hold the link in
bring-up. A trailing lane raises ``SKEW_ERROR`` and is then treated as
unlocked. Once the lock bound of *Link protocol* has passed since the lanes
that lock first named it in their markers, the block counts it as lost while
it is not locked, asks the host for a map of four locked lanes through its
own markers, and adopts that map when the host's markers carry it. The block
answers a host that asks for a recovery map before its own first adoption in
the same way as in the active state, by switching its transmitter at its next
marker. With one lane dead in each direction, on different lanes, both remaps
run at once.

With fewer than four usable receive lanes after reset the link stays in
locking, and after a containment episode it stays in sync, where the resync
time-out reports the wait. The block reports it in ``LANE_STATUS``
(``SHORT``, and ``LOST`` for the lanes counted as lost) and in the interrupt
causes ``LANES_SHORT`` and ``LANE_LOST``, and the APB port works as usual.
When enough lanes lock again, the link comes up with no reset. ``LANE_STATUS.NEVER_LOCKED`` shows each lane that has not
locked since reset. The 4-lane build needs all four lanes and cannot come up
with one of them dead.

``RECOVERY_DELAY`` at zero turns the recovery remap off, the one before the
first adoption included. A lane dead from reset then holds the link in
locking by configuration. Once the lock bound has passed, ``LANE_STATUS.LOST``
names the lane and ``LANE_LOST`` is raised, and the link stays in locking until
the lane locks or a nonzero delay is written, after which the block asks for
a recovery map at once.

Reconfiguration
---------------

The lane map of each direction can change between x8 and x4, and between x4
maps, at an agreed flit sequence aligned to a marker, under traffic and
without loss. A degrade is requested by lane health (corrected-symbol counts
per lane over a sliding window against a threshold) or by software, and is
agreed through the link-control field. A lane lost for longer than the
recovery delay, counted from its first loss of lock until a flit is received
again, is remapped through the markers. The rules are in *Link
protocol*.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - a credit return and a resync grant for the same class in one cycle
     - the grant is loaded and the return is discarded
   * - a slot accept and a credit return of the same class in one cycle
     - both apply
   * - a software containment request or a loss of lock that triggers
       containment, in the cycle of a clean verdict
     - the clean flit counts as received, a control flit included: ``L`` is
       its sequence and its slots are delivered before the fence
   * - a fence due while a commit token is shown, or due but not shown
     - a shown token stays unchanged until accepted and the fence follows it,
       and a token not yet shown is merged into the fence
   * - a limit commit during containment, before the fence is accepted
     - part of the grant frozen on entry to sync
   * - a limit commit while the link is in sync
     - applied after resync as an ordinary repartition
   * - a limit commit whose limits sum above ``SLOT_DEPTH``
     - refused, reported in the status and interrupt registers
   * - an APB write and a hardware update of the same counter in one cycle
     - the write wins
   * - a degrade request from both sides at once
     - the module yields and grants the host's request
   * - a switch request from the host or from software after the module's
       transmitter has switched and before its receive map has followed
     - the switch is still in progress, so a host request for another map is
       rejected, one for the map being switched to is ignored, and the
       software request is dropped, as given in *Reconfiguration and lane
       health*, section *Requests during a switch*

Performance
-----------

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - last word of a received flit on the last lane to its first slot on
       ``media_req_valid_o``, buffer empty, ready high
     - exactly 10 cycles, corrected or not
   * - slot accepted on the media response stream to the first transmit word
       of its flit, PHY ready 15 cycles in 16
     - at most 6 cycles
   * - last word of an uncorrectable flit to viral in an outgoing header
     - at most 16 cycles, at x8 and x4
   * - slots carrying payload with every class saturated at x8, default build
     - at least 96%
   * - degrade from x8 to x4 under full load, from the grant
     - within 1,000 cycles
   * - end of reset to the link active, with one lane dead from reset in
       either direction or one in each, the host out of reset no later than
       the block, PHY ready and valid 15 cycles in 16, and the cold fence
       accepted within 500 cycles
     - at most 3,600 cycles

At x8 a flit takes four words of a PHY that is ready 15 cycles in 16, one flit
every 4.27 cycles, or 15 GB/s of line data per direction. A credit loop of
about 120 cycles needs about 84 credits in circulation, which the default
128 entries cover. A 64-entry build cannot cover it, and the specification
expects saturated occupancy near 76% for it.
