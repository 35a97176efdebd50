Lane framing and deskew
=======================

The transmit framer ``fer_lane_tx`` spreads the encoder's 512-bit beats over
the PHY lanes and inserts alignment markers. The receive framer
``fer_lane_rx`` locks each lane on its markers in ``fer_lane_rx_lane``,
removes the skew between lanes in an 8-word FIFO per lane, and rebuilds the
beats for the decoder. Both follow the lane map, which selects all eight lanes
(x8) or any four of them (x4). The 4-lane build runs x4 on lanes 0 to 3 only.
Constants and the lock and read states are in ``fer_lane_pkg``.

Lane format
-----------

Every lane word carries eight consecutive flit bytes. Logical lane ``k`` is the
``k``-th set bit of the map, counted from lane 0.

.. list-table::
   :header-rows: 1

   * - width
     - word times per flit
     - bytes on logical lane ``k`` in word ``w`` of the flit
     - beat of the decoder
   * - x8
     - 4
     - ``64w + 8k`` to ``64w + 8k + 7``
     - one word from each lane
   * - x4
     - 8
     - ``32w + 8k`` to ``32w + 8k + 7``
     - two consecutive words from each lane

A marker period is one marker word on every enabled lane followed by 64
flits, which is 256 data words per lane at x8 and 512 at x4. Flits start right
after a marker, so flit and beat boundaries follow from the marker position
alone. Enabled lanes outside the map (standby lanes) carry markers in the same
word time as the active lanes and ``IdleWord`` otherwise. A lane whose
``lane_enable_i`` is low drives zero data with ``phy_tx_elec_idle_o`` high.

The marker word is ``marker_t``:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - content
   * - 63:32
     - ``pattern``
     - ``MarkerPattern`` (``0x4f1db7a2``)
   * - 31:24
     - ``lane_map``
     - map of the flits that follow the marker
   * - 23:16
     - ``recovery_map``
     - map asked for by a recovery request
   * - 15
     - ``recovery_req``
     - recovery request
   * - 14:12
     - ``logical_lane``
     - logical lane in ``lane_map``, or the physical lane number on a standby
       lane
   * - 11:8
     - ``reserved``
     - zero
   * - 7:0
     - ``check``
     - CRC-8 (polynomial ``0x07``, start value zero) over bits 63:8, most
       significant bit first

A standby lane carries its physical number, so that a marker can never be
mistaken for that of an active lane, whose logical numbers run 0 to 3 at x4.

Transmit framer
---------------

The PHY gives its ready one cycle ahead of the word it takes (see *PHY
transmit* in *Interface specification*). The framer registers
``phy_tx_ready_i`` in ``phy_take_q``, and nothing else reads the pin.
``phy_take_q`` is low in reset and in the first cycle after it, where the PHY
may still take the reset value on the strength of a ready given in reset.
After that it is high in exactly the cycles in which the PHY takes the word on
the pins. The framer advances one word time in every cycle with
``phy_take_q`` high and loads the next word of every lane into the output
register, so a word taken from the encoder in cycle t is on the pins in cycle
t+1 and stays there until the PHY takes it. The first load after reset is a
marker, and the PHY takes the reset value of the register (zero on every
lane) before it.

The ready is taken a cycle early because, used in its own cycle, it would
enable the output register and the beat handshake, and through that the
encoder, the packer and the credit counters, hundreds of loads in the part of
the cycle left after the input delay. A skid stage behind the output register
would still leave the pin on the output selection of every lane, and it would
add a 512-bit register.

A beat is taken (``beat_ready_o``) in word times that are not marker slots, in
every one at x8 and in the first of each pair at x4, where the second word of
each lane is held in a 256-bit register. If ``beat_valid_i`` is low when beat
0 of a flit is due, the whole flit slot goes out as ``IdleWord`` and its
beats 1 to 3 are not asked for. The encoder must keep ``beat_valid_i`` high
from beat 0 to beat 3 of a flit.

The map changes only at a marker. The marker carries ``next_map_i`` as it is
at the marker load, and that map applies from the next word. A request that
is not a legal map keeps the current one. The 4-lane build ignores
``next_map_i`` and always sends ``0x0f``. The recovery fields come from
``recovery_req_i`` and ``recovery_map_i`` at the same load.

The viral bit is set at the output register. When ``viral_i`` is high in the
cycle that beat 0 of a flit is taken, every beat of that flit is XORed with
its quarter of ``fer_gf_pkg::viral_flip_mask()``, which sets the header bit
(flit bit 14) and corrects the CRC and the check bytes in beat 3.

.. list-table::
   :header-rows: 1

   * - output
     - meaning
   * - ``flit_due_o``
     - cycles until beat 0 of the next flit is taken, counting the PHY as
       ready and a marker slot in between, 0 meaning this cycle (at most 8)
   * - ``flit_pos_o``
     - position (0 to 63) in the marker period of the flit whose beat 0 was
       taken last
   * - ``marker_o``
     - high in the cycle a marker is loaded
   * - ``map_o``
     - map of the words being loaded

Lane lock
---------

Each lane passes ``phy_rx_block_lock_i`` and ``phy_rx_elec_idle_i`` through a
``fer_sync``. A received word is a good marker when its pattern and check byte
are right, its map is legal for the build, and, for a lane in that map, its
logical lane equals the lane's rank in the map.

.. list-table::
   :header-rows: 1

   * - state
     - leaves on
   * - ``LANE_SEARCH``
     - a good marker, to ``LANE_CONFIRM``
   * - ``LANE_CONFIRM``
     - a good marker exactly one period later, to ``LANE_LOCKED``, where the
       period is 256 or 512 valid words after the marker as its map is x8 or
       x4. A good marker elsewhere restarts the count, and any other word in
       the marker slot returns to ``LANE_SEARCH``.
   * - ``LANE_LOCKED``
     - the third bad or missing marker in a row

Every state returns to ``LANE_SEARCH`` when block lock is low, electrical idle
is high, the lane is disabled, the deskew logic drops the lane, or the lane
has been silent for ``SilenceLimit`` cycles (see *Loss of lock by silence*). A
locked lane writes every data word into its FIFO and skips the word in each
marker slot. The first word after a marker slot is flagged as a start word,
whether the marker was good or not. The recovery fields of the last good
marker are kept while the lane is locked.

A bad marker keeps the map and the spacing of the last good one. After a
single bad marker (the previous one was good) the lane is marked stale,
because a burst may have hidden a new map there. A stale lane agrees with any
candidate map but offers none of its own, and when the reader takes its start
word it takes the map that the reader uses for that period, its width
included, and is no longer stale. A burst on the marker that carries a new
map, or on any other marker, therefore costs neither a flit nor the lane. A
second bad marker in a row more likely means a lane out of step, so such a
lane is not stale. It keeps the map and spacing of its last good marker and
holds back any other map that names it until its next good marker.

Two bad markers in a row on a lane of a new map, the one before the switch
and the one that carries the map, therefore leave no agreed map at that
boundary, and the reader waits. When the width stays the same, the lane takes
the new map from the next marker. When it changes, the lane looks for that
marker at the old spacing, finds a data word there, which is its third bad
marker, and relocks on the two markers that follow. The new map is adopted at
the latest at the first marker after the one that carried it for x4 to x4,
the third for x4 to x8 and the second for x8 to x4. The worst case is two x4
periods (1,026 words), so the map is adopted within 1,110 cycles of the
arrival of the marker that first carried it on the last lane, with valid
words in 15 cycles of 16. The flits sent meanwhile are lost. A lane that
relocks counts as a lost lane of the announced map while it is out of lock
(see *Loss of lock by silence*), which starts containment. For x8 to x4 it is
out of lock for about 820 cycles, longer than the reset value of
``RECOVERY_DELAY``, so a recovery remap can follow the adoption.

Deskew and map adoption
-----------------------

The reader works in cycle 1. It reads the lanes of the read map together when
each holds one word (x8) or two words (x4), with start flags that agree with
its position, so a beat is loaded into the beat register in the cycle after
the last of its words was written. The read map is the active map within a
period, and the candidate map at a marker boundary. The candidate is the map
carried by a locked lane that is not stale and whose map names only locked
lanes that carry the same map or are stale, the lowest such lane winning, and
it is registered one cycle after the lane maps change. It can therefore differ from the active map only at a
boundary, and a switch takes effect for the words after the marker that
carries it. ``beat_idx_o`` counts 0 to 3 from each boundary, and a period
holds exactly 256 beats at either width.

Lanes outside the read map never gate it. They drain their words as they
arrive, two per cycle, and hold a start word until the reader passes that
boundary. A standby lane is inside the skew window when its start word
reaches the head no earlier than ``SkewWindowWords`` (8) words before the
reader's boundary and no later than 8 words after it, and its FIFO never fills
while it waits. Outside the window it raises ``skew_error_o`` and drops lock.

The reader leaves the adopted state and waits for the next boundary at which
the candidate's start words are all present when an active lane loses lock,
when the start flags of the active lanes disagree, when an active lane's FIFO
fills because another active lane has stopped (those that lack words are
dropped and ``skew_error_o`` is raised), or when a FIFO fills while the reader
waits at a boundary. While waiting, a lane whose FIFO fills discards its
oldest word. The beat stream can therefore stop inside a flit, and the next
beat delivered has index 0.

A lane can stay locked on good markers and still trail the others by more
than its FIFO holds, for example after a slip in the PHY. Its start word then
arrives after the other lanes have discarded theirs, so no map that names it
can ever be read, and nothing would drop its lock. Such a lane is marked late.
At a boundary with no read, when a lane of the compared set is full with its
start word at the head, every lane of that set that holds no start word at
its head is marked late, provided the lanes that hold a start word are at
least as many. Only the first such overrun in 8 cycles is judged, because the
early lanes overrun within a few cycles of each other and a lane that has just
discarded its start word is not late. The compared set is the agreed
candidate, or every locked lane while no candidate is agreed, so a late lane
is found before a recovery map can be chosen. The size rule matters because,
once the early lanes have discarded their start words, the late lane overruns
in turn. A late lane raises ``skew_error_o`` once, keeps its lock and its
markers, and counts as out of lock for the candidate, ``lane_locked_o``,
``missing_o`` and ``active_lost_o`` until it loses lock. Before the first
adoption it is therefore missing for the lock bound, after it a lost lane of
the active map, and a recovery map never names it. Once the link runs on a map
without it, it is a standby lane, and the skew window check drops its lock,
after which it relocks and can join a later map if it is back in step.

.. list-table::
   :header-rows: 1

   * - output
     - meaning
   * - ``beat_valid_o``, ``beat_data_o``, ``beat_idx_o``
     - one beat with logical lane ``k`` in bytes ``8k`` to ``8k + 7`` (x8), or
       in bytes ``8k`` and ``32 + 8k`` onwards (x4)
   * - ``beat_map_o``
     - map of the flit on the beat outputs
   * - ``map_o``
     - active map, zero until the first adoption
   * - ``map_locked_o``
     - the active map is adopted and all its lanes are locked
   * - ``active_lost_o``
     - a lane of the active map, or of a map announced by a locked lane of
       the active map, is not locked
   * - ``lane_locked_o``
     - per lane, ``LANE_LOCKED`` and not late
   * - ``missing_o``
     - per lane, a lane that the receive direction waits for is not locked
       (see *Lanes that never lock*)
   * - ``recovery_req_o``, ``recovery_map_o``
     - a recovery request in the last good marker of any locked lane, with
       the map of the lowest such lane, one cycle later
   * - ``skew_error_o``
     - one-cycle pulse per skew or stall fault

Loss of lock by silence
-----------------------

The lock states move only on valid words, so each lane also counts the cycles
in a row with ``phy_valid_i`` low while it is in ``LANE_CONFIRM`` or
``LANE_LOCKED``. A valid word or ``LANE_SEARCH`` clears the count. At the end
of the ``SilenceLimit``-th such cycle (5, the silence limit of *Interface
specification*) the lane returns to ``LANE_SEARCH`` as on any other loss of
lock: the marker count and miss count start again on the next marker, and the
recovery fields of its last marker are dropped. ``lane_locked_o`` falls in the
next cycle, and the FIFO pointers and fill count are cleared at the end of
that cycle, as after every loss of lock. The limit is one cycle more than the
longest gap that *Interface specification* allows. A lane inside those limits
therefore never reaches it, and a lane that lost words in a longer gap cannot
stay locked out of step with the others.

A lane out of lock takes no part in the candidate map, so no map that names it
can be adopted until it relocks. If it is a lane of the active map,
``active_lost_o`` rises with the fall of ``lane_locked_o`` and the reader
leaves the adopted state. ``map_o`` keeps the active map until another one is
adopted, so ``active_lost_o`` stays high, which is what starts containment and
the recovery delay outside the lane framing.

The same holds for a lane of the map that the active lanes announce in their
markers for the next period. When the transmitter switches to a map whose lane
has fallen silent, the reader waits at the boundary because that map can never
be agreed, and the active map no longer arrives. ``active_lost_o`` therefore
also rises when a locked lane of the active map carries a map that names a
lane out of lock, and it falls once the announced map names only locked lanes
again, for example after a recovery remap.

A standby lane that falls silent while no switch to it is announced gates
nothing, so the active lanes, their beats and the latency are not affected. No
fault is raised, except that a standby lane that stops within a few words of
its marker can fail the skew window check first, which drops it with a
``skew_error_o`` pulse. In every case the lane relocks as from reset, on two
good markers one period apart, once valid words return.

While the read waits on a silent active lane, the other active lanes keep
writing their FIFOs, and one of them can fill about when the limit is reached:

* Inside a period, the first active FIFO to fill triggers the stall rule of
  *Deskew and map adoption*. The silent lane, which lacks a word, is dropped
  at once with a ``skew_error_o`` pulse, and the reader leaves the adopted
  state. An active lane that stops inside a period can therefore lose its
  lock before the silence limit.
* At a boundary, or while no map is adopted, a full FIFO sends the reader
  (or keeps it) waiting for the next boundary, and no lane is dropped. Each
  full FIFO, on an active or a standby lane, then discards its oldest word,
  so it never holds more than 8, and its lane stays locked. A silent lane
  that lacks its start word when the first FIFO fills is marked late (see
  *Deskew and map adoption*), so ``lane_locked_o`` can fall a few cycles
  before the silence limit drops it.

No FIFO is written while it is full without a read or a discard in the same
cycle. A discarded word never reaches a beat, because after either event the
reader starts again only at a boundary where every lane of the candidate map
holds a start word at its head. Flits lost meanwhile never reach the flit
check.

Lanes that never lock
---------------------

Before the first adoption there is no active map, so ``active_lost_o`` stays
low, and a lane that is dead or silent from reset, or locked but late (see
*Deskew and map adoption*), keeps every map that names it from being agreed. ``missing_o`` therefore shows, per lane, the lanes that
the receive direction waits for and that are not locked:

* before the first adoption, a lane named by the map of the last good marker
  of any locked lane;
* after it, a lane of the active map or of a map announced by a locked lane of
  the active map, the same lanes that raise ``active_lost_o``.

``missing_o`` is registered, so it follows a change of ``lane_locked_o`` one
cycle later. The reader itself does not change: it keeps waiting at each
boundary until a map that names only locked lanes is carried by the markers,
and ``map_locked_o`` is high only with at least four locked lanes in the
adopted map (assertion ``rx_map_locked_four_a``). The lock bound, the recovery
request and the lane status built on ``missing_o`` are in *Reconfiguration and
lane health*, section *Lanes lost before the first adoption*.

Latency
-------

The last word of a beat that becomes valid on the pins of the last active lane
to deliver it in cycle 0 is written into that lane's FIFO at the end of cycle
0, and the beat is visible on ``beat_*_o`` in cycle 2. This holds at both
widths, through a switch, for any skew within the window, and when the most
skewed lane is on standby. Each lane FIFO covers 2 words (128 UI) of skew
plus the difference of the valid gaps of two lanes.

Verification
------------

``tb_lanes`` connects ``fer_lane_tx`` to ``fer_lane_rx`` through
``tb_lanes_channel``. The channel delays each lane by 3 cycles plus a skew of
0 to 2 words (the largest on one lane chosen at random), gives each lane its
own 15-in-16 valid phase with the transmit ready 15 in 16 (one cycle ahead of
the take), flips bursts of up to 57 bits in data and marker words, and models
a stuck lane, block lock low, electrical idle, dropouts that lose words,
silent lanes that lose words with block lock high, and larger skews. A
reference of the lane format, written from this chapter, predicts every word
on the transmit pins and the handshake outputs in every cycle, and checks
every received beat against the flit sent, with the bursts the channel logged,
the beat index, the map and a latency of exactly 2 cycles. A monitor fails the
test when a lane is locked after 5 cycles in a row without a valid word.
Random bursts pause while a test corrupts chosen markers or checks the
recovery fields, so that no other marker is bad. A relock is awaited for up to
three marker periods longer than two markers take, because a random burst on
one of those markers delays it.

.. list-table::
   :header-rows: 1

   * - test
     - content
   * - ``lanes_x8``
     - x8 with viral flits and bursts, two bad markers on one lane (kept),
       three on another (dropped, relocked)
   * - ``lanes_x4``
     - x8, then two x4 maps with the most skewed lane on standby, an x4 map
       with it active, and x8 again, with no beat lost across the switches
   * - ``lanes_faults``
     - at x4, recovery request, stuck, block lock, electrical idle, dropout,
       a 14-word skew and a disabled transmitter on a standby lane, then a
       stuck active lane recovered by a map without it and a return to x8
   * - ``lanes_reset``
     - reset in mid-traffic at x4, relock at x8
   * - ``lanes_late_source``
     - the encoder starts after the first flit slots
   * - ``lanes_narrow``
     - the 4-lane build, with bad markers, a dropout, and an active lane
       silent from its marker that relocks when its words return
   * - ``lanes_marker_switch``
     - 16 switches between random x8 and x4 maps, each with one bad marker on
       a random lane, on the marker that carries the new map or one period
       before it, with no beat and no lane lost
   * - ``lanes_marker_pair``
     - 12 switches (x8 to x4, x4 to x4, x4 to x8), each with bad markers on a
       lane of the new map at the marker before the switch and at the one
       that carries the map, and the map adopted within 1,110 cycles
   * - ``lanes_silence``
     - x8 with an active lane silent from its marker (dropped by the silence
       limit, recovered by an x4 map without it, relocked as a standby
       lane), a standby lane silent inside a period (dropped by the limit
       with no lost beat and no skew error), an active lane silent at a random
       point, and a lane silent from the marker that announces x8 (the lost
       lane is reported while the old x4 map stays active)
   * - ``lanes_dead``
     - a random lane dead (stuck data) or silent from reset: the other lanes
       lock, ``missing_o`` names the lane alone and no map is adopted, then an
       x4 map without it is adopted with no lane missing, and x8 once the lane
       relocks
   * - ``lanes_dead_narrow``
     - the same on the 4-lane build, where no map is adopted until the lane
       returns
   * - ``lanes_late``
     - a random lane 14 words behind the others from reset: after five
       markers no map is adopted, ``lane_locked_o`` has every lane but that
       one, ``missing_o`` names it alone and a skew error was raised, then an
       x4 map without it is adopted with no lane missing, and x8 once the
       lane is back in step
   * - ``lanes_late_narrow``
     - the same on the 4-lane build, where no map is adopted until the lane
       is back in step

The first six tests were run with the lane modules alone, on seeds 1 to 3, in
the simulator and in Verilator. Every run passed, with a latency of exactly 2
cycles on every beat (between 1,790 and 8,953 beats per run). ``make test``
runs all thirteen with the full RTL list in the simulator, ``lanes_silence`` on
seeds 1 to 6, ``lanes_dead`` on seeds 1 to 4, ``lanes_dead_narrow`` on
seeds 1 and 2, ``lanes_late`` on seeds 1 to 6 and ``lanes_late_narrow`` on
seeds 1 to 4, and every run passed with a latency of exactly 2 cycles. The two
``lanes_late`` tests also passed in Verilator once they ran 12 markers after
the last map change. With 6, ``lanes_late_narrow`` seed 2 received only 9 viral
flits in Verilator against the end check's floor of 10, because the 4-lane
build carries no beats until the late lane is back in step.
``lanes_marker_pair`` (``make test TESTS_ONLY=lanes_marker_pair``, seeds 1 to
3, in the simulator) measured the adoption at 551 or 552 cycles for x4 to x4,
825 or 826 for x4 to x8 and 1,098 or 1,099 for x8 to x4.
