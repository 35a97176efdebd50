Design review
=============

The plan was reviewed against the requirements before any design work, by
working concrete cases through it: operations meeting on the same state, full
queues, and errors and resets in mid-operation. A second reading added the
cases S1 to S6. The cases T1 to T16 come from later work: the transmit ready
taken a cycle ahead, loss of lock by silence and the switch window were
reviewed in the same way, and the others were found by directed tests, the
random mixed-event test and the layout. Each row gives the failing case, its severity, the fix or the
reason for none, and the test or run that covers it. Tests are named as the
make flow names them, and ``make model`` and ``make formal`` are the protocol
models and the proofs.

The cases B1 to B5 come from a review of the bring-up with a lane that never
locks, worked from the requirements and the specification alone: *Link
protocol* (Bring-up and Lane switch), *Lane framing and deskew*,
*Reconfiguration and lane health*, and the lane status, event status and
interrupt causes in *Registers*. Both ends were taken to run the same rules.
The cases worked were a lane dead from reset toward the block, toward the host
and in both directions, a lane that locks just before and just after the lock
bound, a lane that locks and then loses lock before the first adoption, two
dead lanes, exactly four and fewer than four usable lanes, a dead lane in the
recovery map, recovery requests that cross, a reset of either side during the
lock-bound wait and during the recovery switch, a lane that comes back from
electrical idle or silence, and the bring-up, switch and marker-pair budgets.
Every other case reaches the active state by the rules, or a defined wait that
ends when enough lanes relock. The RTL, the testbench and the protocol models
were not part of this review. It was worked with a lock bound of 2,048
cycles, and the fixes in the table came after it and were not reviewed again.
The case B6 was found by reasoning in the same review and fixed after the
release, with the lock bound at 1,536 cycles. The case B7 was found by
reasoning after that fix and fixed in the same way. Its unit tests ran on the
fix, and the top-level test ``top_flap_active`` had not yet run when its row
was written.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - In resync, a side that sees the partner's acknowledge first leaves
       without having sent its own. Only NOP flits follow, so the partner
       waits until its time-out. In the mirror case the partner's first
       payload flit is dropped as traffic after the trigger, losing slots and
       credits.
     - high
     - A side leaves when it holds the partner's acknowledge and has sent one
       control flit with its own acknowledge, or on a clean viral-clear NOP or
       payload flit at the announced sequence, which is then processed as the
       first flit after resync.
     - ``top_resync_order`` (8 and 4 lanes), ``contain``, ``make model``
   * - R2
     - Control flits still carrying viral reach a side that has already left
       sync. Viral in a clean flit is a trigger, so containment restarts on
       both sides without end.
     - high
     - Viral and credit returns of control flits are ignored, control flits
       after leaving only advance the expected sequence, and a bad flit in
       sync is dropped without a new fence.
     - ``top_contain_crc``, ``top_contain_sequence``, ``top_contain_protocol`` and ``top_uncorrectable`` (one episode per trigger), ``make model``
   * - R3
     - A lane stuck in both directions makes every flit uncorrectable both
       ways, so a recovery request in the link-control field is never decoded
       and the link stays in containment with six good lanes.
     - high
     - The recovery request and its map travel in the alignment markers,
       which are checked and read lane by lane.
     - ``top_recovery``, ``top_recovery_x4``
   * - R4
     - After a reset in mid-traffic a stale response from before the reset is
       matched to a reused tag, and writes that were never committed are
       committed by the first token after bring-up.
     - high
     - Bring-up drains the media side first. Responses are discarded and a
       cold fence drops every uncommitted write before the cold-start
       handshake.
     - ``top_reset``
   * - R5
     - A commit covering a flit only once all its slots were taken deadlocks
       a media controller that holds later slots behind a flush until the
       write before it is committed.
     - medium
     - Commit tokens follow deliveries and never gate them. The media side
       never needs a token to take a slot.
     - ``top_flush_stall``
   * - R6
     - A trigger that is not a verdict, in the cycles after a clean verdict,
       lets the fence out before that flit's slots reach the buffer.
     - medium
     - The fence waits until the buffer is empty and no slot up to ``L`` is
       on its way into it.
     - ``top_soft_contain``, ``rx_unpack_64`` to ``rx_unpack_256``, ``make formal`` (``rx_unpack``)
   * - R7
     - At x4 a standby lane lagging by 128 UI gated the shared deskew read,
       giving a receive latency of 12 to 13 cycles and viral at 18 to 19.
     - high
     - Only lanes of the active map gate the read. Standby lanes keep their
       own pointers and are only checked against the skew window.
     - ``top_standby_skew``, ``lanes_x4``
   * - R8
     - Markers placed by flit count carried the old map just before a switch,
       or landed at spacings that matched neither width, so lanes lost lock.
     - medium
     - A map changes only at a marker, the marker before the switch carries
       the new map, and each switch sequence is the first flit after such a
       marker.
     - ``top_degrade``, ``top_remap``, ``top_sw_switch``, ``reconfig``, ``make model`` (``switch.m``)
   * - R9
     - A 64-entry buffer cannot cover a 120-cycle credit loop, which needs
       about 84 credits, so saturated occupancy is bounded near 76%.
     - low
     - The throughput target applies to the default build, and the 64-entry
       run reports its figure against the specification's expectation.
     - ``top_throughput``, ``top_throughput_d64``
   * - R10
     - The viral budget at x4 has no spare cycle: a marker and a PHY gap in
       the window bring it to exactly 16.
     - low
     - Kept, with viral inserted at the last transmit register.
     - ``top_viral_sweep_x4``, ``top_standby_skew``
   * - S1
     - A write waits in the buffer while the 12-bit sequence wraps. A fence
       comparing sequences then takes it for a write after ``L`` and drops
       it, although the host counts it persistent.
     - high
     - A token covers every slot delivered before its acceptance, with no
       sequence comparison.
     - ``top_fence_wrap``
   * - S2
     - The partner's control flit with its acknowledge is lost at the end of
       resync, and it then sends only NOP flits at a later sequence than
       announced. One side stays in sync while the other is active.
     - high
     - In sync, once the partner's message is held, a clean viral-clear NOP or
       payload flit at another sequence than announced restarts containment.
     - ``top_ack_lost`` (8 and 4 lanes), ``contain``, ``make model``
   * - S3
     - A fence accepted quickly puts the module in sync before any header
       with viral has left. The host ignores viral in control flits and never
       enters containment, so the link hangs.
     - high
     - Control flits carry an episode number, and a control flit of a new
       episode is a trigger.
     - ``top_quick_fence``, ``contain``, ``make model``
   * - S4
     - The commit port could not tell the cold fence from an ordinary fence
       with ``L`` equal to zero, and the two need opposite actions.
     - medium
     - ``commit_cold_o`` marks the cold fence, and ``commit_seq_o`` is then
       ignored.
     - ``top_reset``
   * - S5
     - Limits committed during resync change the grant in later control
       flits, which the partner may never read, so the two sides disagree on
       credits.
     - medium
     - The grant is frozen on entry to sync, and limits committed meanwhile
       apply after resync as a repartition.
     - ``top_repartition_contain``, ``contain``, ``make model``
   * - S6
     - All flits carrying a short run of grants are lost while the lane stays
       locked. The granter switches, the requester never announces, and later
       requests are rejected.
     - medium
     - The grant repeats until the requester's announcement, or a marker of
       the requester with the new map, is received, and the requester takes a
       grant whose switch sequence has passed.
     - ``top_grant_lost``, ``top_announce_lost``, ``make model`` (``switch.m``)
   * - T1
     - ``phy_tx_ready_i`` used in its own cycle enables the output register,
       the beat handshake and through them the encoder, packer and credit
       counters, about 300 loads after 30% of the cycle has gone.
     - medium
     - The PHY gives its ready one cycle ahead, and the pin lands on one
       register.
     - ``make synth`` (both builds), ``lanes_x8``, ``top_latency``,
       ``top_latency_x4``, ``top_viral_sweep``, ``top_viral_sweep_x4``
   * - T2
     - The valid of an active receive lane stops while its block lock stays
       high. The lane keeps its lock, the shared read waits on it, and no
       lane is reported lost, so the link hangs in containment.
     - high
     - A lane with no valid word for 5 cycles loses its lock.
     - ``lanes_silence``, ``top_valid_stuck_active`` (8 and 4 lanes),
       ``top_valid_stuck_standby``
   * - T3
     - A lane of a map announced in the markers falls silent before the map
       is adopted. The map can never be adopted and nothing triggers.
     - high
     - A lost lane of a map that the active lanes announce counts as an
       active lane.
     - ``lanes_silence``, ``top_valid_stuck_adopt``
   * - T4
     - A lane returns after more than 4 silent cycles with words lost. It
       stays locked out of step for about three marker periods, with no flit
       and no trigger.
     - medium
     - The silence limit is 5 cycles, one more than the longest accepted
       gap.
     - ``lanes_silence`` (no directed top-level test)
   * - T5
     - A lane of a chosen recovery map fails before the map is adopted. The
       request's map is fixed until met, so containment lasts while the lane
       is out, although healthy lanes remain.
     - high
     - The recovery map is chosen again when a lane of it loses lock.
     - ``reconfig``
   * - T6
     - Host to module lane silent or dead from reset. It never locks, no map
       is adopted, and with no active map nothing is reported lost, so the
       link stays in bring-up.
     - high
     - Before the first adoption a lane named in the markers of the locked
       lanes that stays unlocked for the lock bound counts as lost, and the
       recovery request goes out in the markers as after an adoption. The
       partner's request is answered in every link state. Fewer than four
       usable lanes keep the link in bring-up with a status bit and an
       interrupt.
     - ``lanes_dead``, ``lanes_dead_narrow``, ``reconfig``,
       ``top_bring_dead_rx0``, ``top_bring_dead_rx3``, ``top_bring_dead_rx7``,
       ``top_bring_silent_rx3``, ``top_bring_dead_tx5``,
       ``top_bring_dead_both``, ``top_bring_die_drain``,
       ``top_bring_die_adopt``, ``top_bring_short``, ``top_bring_short_tx``,
       ``top_bring_short_x4``, and ``random_mix`` (a lane dead from every
       other reset)
   * - T7
     - The protocol let the granter go idle once its transmitter had
       switched, while the RTL stayed busy until its receive map followed.
     - medium
     - A side stays in the switch until both of its directions use the new
       map. A request for another map in that window is rejected, one for
       the new map is ignored, and a software request is dropped.
     - ``top_switch_window``, ``reconfig``, ``make model`` (``switch.m``)
   * - T8
     - The partner is reset inside the switch window and comes back on its
       reset map. The receive map never follows, so the side is busy for
       good.
     - high
     - A clean control flit with the cold-start flag ends any switch in
       progress without a switch done.
     - ``reconfig``
   * - T9
     - A stray request for the map already used in both directions is
       granted. The partner is not requesting and ignores the grant, so the
       granter waits for good.
     - medium
     - Such a request is rejected with its number.
     - ``reconfig``
   * - T10
     - The block's own recovery request is met during a granted switch that
       can no longer land, and the switch flag stays set.
     - high
     - A met recovery request ends a granted switch.
     - ``reconfig``, ``top_valid_stuck_adopt``
   * - T11
     - A recovery request still shown in the markers after it was met is
       answered a second time and undoes a switch agreed meanwhile.
     - high
     - Each recovery request of the partner is answered once, and again
       only after a marker without it or with another map.
     - ``reconfig``, ``top_random_switch_stuck``, ``top_random_switch_busy``
   * - T12
     - A correctable burst on the alignment marker that carries a new map
       costs a marker period of flits and a containment episode.
     - medium
     - A lane after one bad marker agrees with any candidate map and takes
       the reader's map and width.
     - ``lanes_marker_switch``, ``top_random_marker_burst``
   * - T13
     - The unpacker's order assertion compared sequences and failed after a
       stall of more than 2,048 flits on legal traffic.
     - medium
     - Order is checked by an arrival number kept beside each entry.
     - ``rx_unpack_128``, ``top_order_long_stall``
   * - T14
     - The reference model matched a fence to the latest host flit of its
       sequence, which is wrong once a fence is held past a wrap.
     - low
     - The model searches only flits sent before the episode.
     - ``top_fence_long_wait``
   * - T15
     - The layout placed the register-file macros mirrored and scattered,
       and vias dropped onto their narrow M4 pins broke the end-of-line
       spacing, leaving 592 router violations.
     - high
     - A placement script puts the macros in columns with their pins toward
       the logic and blocks M5 and V4 over the pin columns.
     - ``make pnr``
   * - T16
     - The global route's slack estimate was 36 ps above the extracted one,
       and the slow corner missed by 25.6 ps.
     - medium
     - A setup repair margin of 60 ps in the layout settings. The clock is
       unchanged.
     - ``make pnr``
   * - B1
     - A reset of the block alone while the host sends on an x4 map, with a
       lane of that map dead toward the block. The lanes lock only after two
       x4 marker periods (up to 1,094 cycles), the lock bound adds 2,048, the
       request waits up to 274 cycles for the block's next marker and the
       answer up to 547 for the host's next x4 marker. The link is active
       after up to about 3,880 cycles, against the 3,600 that *Interface
       specification* (Performance) gives for a host out of reset no later
       than the block.
     - medium
     - The lock bound is 1,536 cycles instead of 2,048. A good lane whose
       first markers were hit by a burst still locks inside it at x4 (two
       periods, 1,096 cycles), and the case above falls by 512 cycles to at
       most about 3,370.
     - ``top_bring_block_reset_0`` to ``top_bring_block_reset_448`` (nine
       host marker phases, 2,311 to 3,334 cycles)
   * - B2
     - A lane toward the block locks on its markers but lags the other lanes
       by more than its 8-word FIFO (14 words, for example) from reset. Before
       the first adoption every lane is in the candidate map, so no skew window
       check applies, and at a boundary a full FIFO drops no lane. No map is
       adopted, and no lane is missing, so the lock bound never counts and
       locking has no time-out. The block stays in locking with nothing in
       ``LANE_STATUS`` or the interrupt causes. A recovery map that names such
       a lane hangs in the same way.
     - medium
     - The reader marks such a lane late at the boundary where another lane
       overruns, and a late lane counts as unlocked until it loses lock, so
       the lock bound, the recovery delay and the recovery map leave it out.
       It keeps its lock, so it cannot relock and restart the count. A lane
       of the active map that slips under traffic is handled the same way.
     - ``lanes_late``, ``lanes_late_narrow``, ``top_bring_slip_rx4``,
       ``top_bring_slip_dead``, ``top_slip_active``
   * - B3
     - Five receive lanes fail while the link is active. The link goes through
       containment to sync and waits there, and after the lock bound
       ``LANE_STATUS.SHORT`` is set. *Registers* says that the link stays in
       bring-up while ``SHORT`` is set, and *Interface specification* that it
       stays in locking.
     - low
     - Specification. ``SHORT`` can be set in every link state but active,
       and while it is set the link does not reach active (locking after
       reset, sync after an episode). The block was already doing this.
     - ``top_sync_short``
   * - B4
     - A standby lane falls silent just before the marker that announces x8
       on an x4 link. After the recovery delay its ``LANE_STATUS.LOST`` bit is
       set while the active receive map is still the x4 map, although
       *Registers* says that after the first adoption a ``LOST`` bit names a
       lane of the active receive map.
     - low
     - Specification. ``LOST`` can name a lane of the map that the active
       lanes announce. The block was already doing this.
     - ``top_lost_announced``
   * - B5
     - With ``RECOVERY_DELAY`` at zero, a lane dead from reset toward the block
       is counted lost but no recovery request follows, so the link stays in
       locking until that lane locks. *Interface specification* (Bring-up
       after reset) says that such a lane does not hold the link in bring-up,
       and *Registers* gives the delay only for active lanes.
     - low
     - Specification. A delay of zero turns off every recovery request, the
       one after the lock bound included, so the wait is by configuration.
       ``LOST`` and ``LANE_LOST`` report the lane, and a nonzero write makes
       the block ask at once.
     - ``top_bring_no_recovery``
   * - B6
     - A lane toward the block locks on its second marker and loses its lock
       again a few cycles later, before the boundary at which the map would
       be adopted, and does so at every marker. Each lock leaves no lane
       missing for a cycle, which cleared the count of the lock bound, so the
       count never reached 1,536 cycles. No map is adopted, no lane counts as
       lost and nothing is reported, so the block stays in locking for as
       long as the fault lasts.
     - medium
     - The count runs from the first cycle with a missing lane and is cleared
       only by the adoption and by a cycle with no receive lane locked, as at
       a reset of the partner. A lane that relocks no longer restarts it, and
       once the bound has passed the lane counts as lost at its next loss of
       lock. No register is added.
     - ``reconfig_flap``, ``reconfig_flap_x4``, ``reconfig``,
       ``top_bring_flap_rx0``, ``top_bring_flap_rx5``, ``top_bring_flap_x4``,
       ``top_bring_flap_dead``, ``top_bring_flap_settle``
   * - B7
     - After the first adoption a lane of the active receive map loses its
       lock while the link is in sync or contain, relocks on its second marker
       (about 275 to 548 cycles later at x8) and loses its lock again before
       the boundary at which the map would be read, and does so at every
       marker. Each relock cleared the count of the recovery delay (512 cycles
       by default), so the count never reached it. No lane counts as lost and
       no recovery request is made, so the link stays in sync or contain for
       as long as the fault lasts, and only the resync time-out reports it.
     - medium
     - The count runs from the first loss of lock of an active lane and is
       cleared only by a flit received with no active lane lost, which shows
       that the map is read again. A lane that relocks no longer restarts it,
       and once the delay has passed the lane counts as lost at its next loss
       of lock, at most the delay plus one marker period after the first. No
       register is added.
     - ``reconfig_flap_active``, ``reconfig_flap_active_x4``, ``reconfig``,
       ``top_flap_active``

Persistence-domain controller
-----------------------------

The controller's plan was reviewed against the requirements before any
design work, by working concrete cases through ordinary operation, limits,
errors and mode changes, and by recomputing its budgets. That review gave
the cases P1 to P7. The cases P8 to P16 were found while the controller's
specification was written, by working cases on one line and one resource
through the plan's rules cycle by cycle, and their fixes are given in
*Persistence-domain controller interface* and *Persistence-domain controller
microarchitecture*. They were not reviewed again. The cases P17 to P20 were
found by the Murphi models of *Persistence-domain controller models* and
fixed in the specification and the RTL. The cases P21 to P24 were found
later, P21, P22 and P24 by a reading of each register setting's timing
against the RTL, shown in simulations outside the suite, and P23 by the
random test with aborts. The controller's RTL,
testbench and models had not run when the rows up to P16 were written. The last
column names the model of *Persistence-domain controller models* and the
top-level and unit tests of ``make test`` that are to cover each case.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - Capacity 16 and no auto-commit. Sixteen unreleased writes fill the
       capacity, the seventeenth is refused, and the commit that would release
       them waits behind it in the source's order. Nothing drains, and the
       controller and the link behind it hang. A full buffer or a full flush
       queue hangs in the same way.
     - high
     - Admission depends on buffer space, flush queue space and response slots
       only, never on energy. Protection is judged from the released lines
       neither durable nor lost, which the in-order drain puts ahead of later
       ones. The commit port is separate, and the source must present a
       commit for the writes it has passed on without waiting for a later
       request.
     - message model (*Persistence-domain controller models*),
       ``pdc_p1_unreleased_burst`` (unreleased bursts longer than the capacity,
       than ``DEPTH`` and than ``FLUSHES``, each ending in a commit),
       ``pdc_flush_outstanding_limit`` (a full flush queue behind an
       unreleased write, completed by a commit)
   * - P2
     - A read of X misses and waits for the media port. A later write to X is
       released, the drain wins the port, and the write reaches the media
       first, so the read returns the newer data.
     - high
     - Each waiting miss carries the tail of its accept cycle as a mark, and
       the drain selects nothing at or beyond the oldest mark until that miss
       is issued.
     - pipeline model, ``pdc_p2_miss_order`` (a miss, a write to its line and
       media back-pressure, at every arbitration phase), invariant monitor,
       ``pdc_drain_miss_room`` (later writes held behind a miss without room
       at the media)
   * - P3
     - Write-through. W1(X), a flush, W2(X) and a commit. Both writes are
       issued and W1 fails. Retired as superseded, W1 either leaves the flush
       waiting for good, or lets it complete with ``STATUS_OK`` while W2 later
       fails and X keeps its old data.
     - high
     - A failed write is retried unless a younger write to its line has been
       issued. Otherwise it takes its outcome from that successor, durable or
       lost, and a superseded successor passes its own on.
     - message model, ``pdc_p3_supersede_ok``, ``pdc_p3_supersede_lost``
   * - P4
     - Capacity 80 at a budget of 1,000, a fixed cost of 200 and a line cost of
       10. Power fails and five lines need one retry each, which takes 1,050
       units, so promised lines are left unwritten. The fixed cost also left
       out the filter and synchronizer delay and the reads in flight.
     - high
     - The retry reserve ``PF_RETRIES`` enters the capacity, the retries of a
       power failure are capped by it, and the fixed cost covers the
       synchronizer and filter delay and the reads in flight.
     - ``pdc_p4_retry_reserve`` (write errors during the drain up to and past
       the reserve), ``pdc_energy_ledger``
   * - P5
     - Reset with a read and a write in flight at the media. Their ids are
       reused after reset, the old read data goes back as a new read's
       response, and an old acknowledge marks a new write durable.
     - medium
     - The media keeps its commands across a reset of the controller. After
       reset the controller issues nothing and ignores every acknowledge and
       read data until it has seen ``mc_idle_i`` high.
     - ``pdc_p5_reset_inflight`` (commands in flight at the media, and an
       access on each port in the first cycle after reset)
   * - P6
     - Write-through. W1, a flush F1, a flush F2, and W1 is lost. F1 fails but
       F2 completes with ``STATUS_OK``, although W1 is before it too.
     - medium
     - Every flush waiting when a write before it is lost or dropped fails. A
       loss after a flush completed is reported through the error log, a
       counter and the interrupt.
     - ``pdc_p6_flush_fail_all`` (several flushes waiting across a lost write
       and across a discard)
   * - P7
     - A write lost to a media error frees its entry, and a later read of its
       line misses and returns the old data with no error.
     - medium
     - The media contract makes a line whose last write failed read back with
       an error until a later write succeeds, and the media model enforces it.
     - ``pdc_p7_read_after_loss``
   * - P8
     - A discard accepted while a write to X accepted in the cycle before runs
       its lookup. The discard copies the released flags back while the lookup
       clears the flag of the older released write O(X) at the same edge.
       Either O ends up not marked as newest and a read of X misses and returns
       media data older than O, or the dropped write stays marked on an invalid
       entry. A write accepted in the discard's own cycle has no defined side
       of it.
     - high
     - A discard is accepted only in a quiet intake cycle, with no request
       accepted and no write in lookup, and ``req_ready_o`` is low while a
       discard is offered.
     - pipeline model, ``pdc_p8_discard_lookup``
   * - P9
     - R(X) in cycle d - 1 matches the newest write to X at entry e, and a
       discard in cycle d drops that write and moves the tail back to e. A
       write to Y in d + 1 takes e and writes its line, and the hit, which
       reads the RAM at d + 2 or later, returns Y's data for X. A retirement of
       e in the cycle of the lookup, in a full ring, does the same.
     - high
     - A matched entry is held from the end of the lookup until the hit has
       read its data, and the tail does not allocate a held entry.
     - ``pdc_p9_hit_reuse`` (discard and retirement cases), pipeline model
   * - P10
     - O(X) is released and newest. W(X) is accepted in cycle t and a commit in
       t + 1, the cycle of W's lookup. Copying the flags as they were at the
       start of that cycle leaves O as the newest released write and W without
       the flag. A discard of a later unreleased write then makes O the newest
       again, and a read of X returns O's data although W is released and
       newer.
     - high
     - A commit copies the newest flags as they will be at the end of its
       cycle, with the lookup of that cycle applied.
     - pipeline model, ``pdc_p10_commit_lookup``
   * - P11
     - R(X) misses and waits (the media port is busy, or ``mc_idle_i`` has not
       been seen) with mark 6, while entry 5 holds an unreleased write. A
       discard drops entry 5 and moves the tail to 5. W(X) is accepted into
       entry 5 and released, the drain selects entry 5 as below the mark, and W
       reaches the media before R, which returns W's data although W was
       accepted after it.
     - high
     - A discard pulls every mark beyond its new tail back to that tail, in the
       miss queue, in the lookup and index stages and in the drain for a miss
       it holds unoffered.
     - ``pdc_p11_miss_discard``, pipeline model
   * - P12
     - W(X) reaches its retry limit and is lost while an older line is still in
       the drain, so its entry is not retired. A read of X hits and returns W's
       data with ``STATUS_OK``, and the same read a few cycles later, after the
       retirement, returns ``STATUS_ERROR``. The result depends on the progress
       of unrelated lines.
     - medium
     - A loss clears the youngest flag of the lost entry, so reads accepted
       after the cycle that decides the loss miss and get the media's error.
     - ``pdc_p12_read_lost_inflight``
   * - P13
     - W1(X) fails in a cycle in which W2(X) is offered on the media port but
       not yet taken. If W2 counts as not issued, W1 is retried, but W2's offer
       cannot be withdrawn, so W2 reaches the media first and the retry
       overwrites it with older data.
     - high
     - A younger write counts as issued from the cycle before its command is
       first offered, and a retry is always offered before any younger write
       to its line.
     - ``pdc_p13_retry_offered``, message model
   * - P14
     - At power-up ``pf_i`` is still high when reset ends. A sequence starts
       with an empty buffer and writes a record with zero counts to line 0,
       the reset value of ``RECORD_ADDR``, over whatever that line holds.
     - medium
     - A sequence starts only when the filtered ``pf_i`` rises after it has
       been low since reset, or by ``COMMAND.PF_START``.
     - ``pdc_p14_pf_at_reset``
   * - P15
     - A budget of 100 and a fixed cost of 200 give a capacity of zero. With no
       released line outstanding the usage is zero, so the controller counts as
       protected although the energy rule is false and the record itself is not
       covered.
     - low
     - A fit flag, clear from reset, records that zero lines meet the
       inequality, and protection needs it.
     - ``pdc_p15_budget_short``, ``pdc_energy_ledger``
   * - P16
     - The read-rate budget asks for one read per cycle with a media read
       latency of up to ``READS`` cycles. A read keeps its slot for the media
       latency plus the controller's own path of about 8 cycles, so ``READS``
       slots carry fewer than one read per cycle at that latency (32 slots held
       for about 40 cycles give about 0.8 reads per cycle).
     - low
     - The read unit has ``READS + 20`` response slots and keeps at most
       ``READS`` reads at the media, and a read whose data arrives frees its
       place at the media in the same cycle.
     - ``pdc_budget_read_rate`` (at the latency of the target and at a
       shorter one)
   * - P17
     - Three lines are released when power fails and the capacity is two.
       The first acknowledge brings the usage to two, so the controller
       counts as protected and a waiting flush completes OK. The hold-up
       energy then runs out before the last promised line's retry, and that
       line is lost after its flush reported it safe.
     - high
     - The controller is not protected from the first cycle of a power-fail
       sequence, so flushes then complete only when the media has the writes.
     - message model (``UNPROTECTED_IN_POWER_FAIL``),
       ``pdc_cex_unprotected_in_power_fail``
   * - P18
     - A power failure with two promised lines and one over the capacity. The
       drain issues all three at once, the line over the capacity takes the
       last energy, and the promised line whose write fails is never retried.
     - high
     - In a power failure a line counts from its first offer in the
       sequence, and only the first ``CAPACITY`` lines so counted go out at
       once. Each later line waits until every line offered before it is
       durable or lost, so the retry reserve serves the promised lines first.
     - message model (``PF_OVER_CAPACITY_WAITS``),
       ``pdc_cex_pf_over_capacity_waits``, ``pdc_pf_capacity_count``,
       ``pdc_drain_lines``
   * - P19
     - Two reads hit one entry, a discard drops it, the first hit's data
       clears a one-bit hold, the entry is reused and the second hit reads the
       new write's data.
     - medium
     - The hit hold is a count of the hits on the entry.
     - pipeline model (two hits on one entry), ``pdc_buffer_128``
   * - P20
     - A retry decided just before a power failure is issued after it and
       does not count against ``PF_RETRIES``, so the reserve covers one retry
       fewer than the energy rule assumes.
     - medium
     - From the first cycle of the stop step every retry taken on the port or
       waiting to be offered counts against the reserve, one decided before
       the sequence or already offered at its start included. Once the
       retries taken and the one offered reach the reserve, every write still
       waiting for a retry is lost at once, with its loss event, count, log
       entry and flush failures.
     - message model (``PF_RETRY_CAP``), ``pdc_p4_retry_reserve``,
       ``pdc_cex_pf_retry_cap``, ``pdc_pf_retry_waiting``,
       ``pdc_pf_retry_offered``, ``pdc_drain_reserve``
   * - P21
     - After reset ``pf_i`` has been low long enough to arm the start with a
       ``PF_FILTER`` of 4, software raises ``PF_FILTER`` to 100, and
       ``pf_i`` rises 20 cycles later and stays high. The start reads as not
       armed again, the rise clears the low run, and no sequence ever starts.
     - high
     - The armed state is kept until reset once the input has been low for
       the filter length.
     - ``pdc_pf_filter_raised``
   * - P22
     - Software writes ``RECORD_ADDR_LO`` while the record waits at a stalled
       command port. The record stays at the old line, its error log takes
       the new one, and the record's hold assertion fires.
     - medium
     - The record's line is captured in the first cycle of the sequence and
       serves both the command and the error log.
     - ``pdc_pf_record_addr_write``
   * - P23
     - A hold-up low abort in the stop step in cycle A, with a durable
       acknowledge in A + 1. The record waits for the drop count and counts
       that acknowledge as written, where the interface leaves it unwritten.
     - medium
     - Outcomes shown after the abort are counted among the lines left
       unwritten.
     - ``pdc_random_abort_seed4_d128``, ``pdc_random_abort*`` and the
       ``+abort_mix`` sweeps
   * - P24
     - A shadow commit lowering ``PF_RETRIES`` from 2 to 0 is written in the
       cycle before a sequence starts. The drain judges the retries of the
       sequence's first cycle by the old reserve, so a retry loaded then or in
       the cycle before goes out beyond the new one.
     - low
     - None. The behaviour is stated in *Persistence-domain controller
       registers* (Shadow commit) and listed as a known issue.
     - none, shown in a simulation outside the suite
