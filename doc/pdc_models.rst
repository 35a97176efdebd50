Persistence-domain controller models
====================================

The ordering rules of the persistence-domain controller (``fer_pdc``) are checked by two Murphi models in ``model/``, run by ``make model`` with the link's models and outside CI. The message model (``pdc_message.m``) holds the controller as a set of atomic steps that exchange messages with a request source, a commit source and a media model. The pipeline model (``pdc_pipeline.m``) holds the intake, the buffer tables, the drain's issue and retirement cycle by cycle. Each run must report no error within five minutes on two verifier threads.

A message that a state does not expect is an error in both models. The media model, for example, stops on a write whose id is still in flight, and the controller stops on an acknowledge for an entry that it has not issued or has already freed. A field that a state does not use is left undefined, so that states differing only in such a field count once, and the verifier stops on any read of an undefined field. Addresses are a symmetric type, so a state and its copy with the two addresses swapped count once.

Message model
-------------

The message model holds the request port (writes, reads and flushes, accepted in order), the commit port (commits and discards), the write buffer with its pointers (head, issue, commit and tail), the youngest, youngest-released and newer-link flags, the drain with its acknowledge, retry, supersede and loss rules, the read path with hits, hit holds and read misses with their marks, the flush queue with its completion and failure rules, and the power-fail sequence with its stop, drain and record steps. The media model applies each write to its line when it is issued, so that writes to one address take effect in command order, picks an OK or error acknowledge for it, and answers a read with the line as it stands when the read is issued. A line whose last write failed reads back as an error. Acknowledges and read data return in any order.

The request source sends a write, read or flush whenever the controller can accept it and presents a commit whenever a write is not yet released, without waiting for any request to be accepted. Energy is counted in lines. At the start of the power-fail sequence the hold-up supply holds ``capacity + PF_RETRIES`` lines, and every write command after that point takes one line. Once they are spent the supply raises hold-up low, the controller stops the drain and the record is written with a dirty status.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Model
     - Meaning
   * - ``DEPTH``
     - 3
     - buffer entries
   * - addresses
     - 2
     - line addresses
   * - writes
     - 3
     - writes in one run
   * - reads
     - 1
     - reads in one run
   * - flushes
     - 2
     - flushes in one run
   * - media errors
     - 2
     - error acknowledges in one run
   * - discards
     - 1
     - discards in one run
   * - ``RETRY_LIMIT``
     - 1
     - retries of one write
   * - ``PF_RETRIES``
     - 1
     - retry reserve during a power failure
   * - capacity
     - 2
     - lines covered by the hold-up energy
   * - ``PROTECT``
     - 0 and 1
     - one start state each
   * - power failure
     - at most 1
     - at any point of a run

The model checks the following properties:

* No unreleased write reaches the media.
* Writes to one address reach the media in acceptance order, a retry counting as its own write again.
* Each read returns the latest write to its address accepted before it and not dropped before it, and returns an error only when that write is lost.
* A flush completes OK only if every write before it that was neither dropped nor lost before the flush was accepted is durable, or is released while the controller is protected. A flush fails only if a write before it was dropped or lost while the flush was waiting.
* When the hold-up energy runs out, every write that a flush has completed OK is durable, lost or in flight at the media.
* At a clean end of the power-fail sequence (record acknowledged, no hold-up low, no line lost in the sequence) every released write is durable or was lost before the sequence, and each line holds its latest write, or an error if that write was lost.
* At most one valid entry per address has its youngest flag set, and head, issue, commit and tail stay in order.
* Nothing deadlocks. The model runs twice, because a power failure can end any run and would hide a hang of normal operation from the check. ``pdc_message`` allows the power failure, and ``pdc_message_normal`` is the same model with ``POWER_FAIL`` false.

Pipeline model
--------------

The pipeline model runs one clock cycle per step. In a cycle the request port can accept one write or read, the commit port a commit or a discard, and the shared data RAM and media command port serve either a hit and a read miss or one drain issue, or stall. Media acknowledges arrive between cycles and mark an issued entry finished. The tables are those of the buffer: valid, address, youngest, youngest-released, newer link and hit hold per entry, the four pointers with their wrap bit, the registers of the lookup and index stages, a hit queue and a miss queue of two entries each, and a mark per waiting miss.

A write is allocated at tail in its accept cycle. In the next cycle (lookup) it clears the youngest flag of the older entry for its address, records itself as that entry's newer link and sets its own flag. A read in the lookup stage compares its address with every valid entry whose youngest flag is set and registers the one-hot result, and the matching entry takes a hit hold at the same edge. In the index stage a hit enters the hit queue, and a miss enters the miss queue with the tail of its accept cycle as its mark. The drain issues the entry at the issue pointer while it is released and before the mark of the oldest waiting miss. Head advances over one finished entry per cycle and clears its flags, and an entry with a hold is not allocated. A commit sets the commit pointer to the tail of its cycle and copies into youngest-released the youngest flags as the lookup stage leaves them at the end of that cycle. A discard is taken only in a cycle with no request and no write in the lookup stage. It clears the entries from commit to tail, restores youngest from youngest-released, clears newer links into the dropped entries, moves every mark beyond commit back to commit and sets tail to commit.

The model has 3 entries, 2 addresses and at most 2 reads between acceptance and their hit data or media command. It has no bound on the number of requests. It checks the following properties:

* At most one valid entry per address has its youngest flag set, and the same holds for youngest-released.
* The lookup of a read matches exactly the entry of the latest write to its address accepted in an earlier cycle, if that entry is still allocated, and otherwise matches nothing.
* No write accepted after a read reaches the media while that read is waiting to be sent as a miss.
* A hit reads its entry before the entry is allocated again.
* Head, issue, commit and tail stay in order, entries are valid exactly from head to tail, and a newer link names a younger valid entry of the same address.

Results
-------

The results below were measured by ``make model`` with two verifier threads on a machine shared with other builds, with a load average of about 28 on 8 cores when the run started and about 11 when it ended. Times are the verifier's own and depend on the load. The whole of ``make model``, with the link's models and the builds, took 8 minutes 8 seconds.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time
     - Result
   * - ``pdc_message.m``
     - 5,334,294
     - 93 s
     - no error
   * - ``pdc_message.m`` without power failure
     - 530,861
     - 9 s
     - no error
   * - ``pdc_pipeline.m``
     - 408,336
     - 40 s
     - no error

The same verifier of ``pdc_message.m``, run alone at a load average of about 40, took 196 s. With four writes and two reads, and with a flush completing at any later step, the message model ran past the limit, so it was cut down to three writes, one read and a flush status taken in the cycle its condition holds.

What the models leave out
-------------------------

The message model leaves out the following: ``AUTO_COMMIT`` (a commit after every write, which the source can present), the capacity computation and shadow commit (the capacity is fixed), ``DRAIN_HIGH`` and the arbitration priorities (commands go in any order that the rules allow), the deadline, ``COMMIT_WAIT`` as a count (the stop step ends at a commit, a discard or an expiry at any time), ``RECORD_WAIT`` and a failed record, reset and ``mc_idle_i``, data beyond the identity of each write, metadata and poison, response back-pressure (a flush takes its status in the cycle its condition holds, and only its response would wait), and the registers, counters, error log and interrupt. It has one read per run, so two hits on one entry and two waiting misses are checked only in the pipeline model. It has three writes in three entries, so an entry is reused only after a discard.

The pipeline model leaves out flushes, media errors, retries, superseding and the power failure, which the message model holds. It collapses the drain's RAM read and command register into the issue cycle and the hit's RAM read and response into one cycle. The response RAM, its skid register and the read tracker are left out, and a read miss leaves the model when it is sent to the media.

Rule choices
------------

Each rule choice is a boolean constant in its model. ``make model-variants`` sets each to false in a copy and requires a counterexample, so every rule is shown to matter. The table gives the first error of each variant, and the directed top-level test that is to repeat the case against the controller. In the run of ``make model-variants`` on the same machine every variant gave a counterexample, the controller's fifteen and the link's ten, and the whole run took 5 minutes 54 seconds at a load average of about 9 to 22.

.. list-table::
   :header-rows: 1

   * - Variant
     - Error
     - Test
   * - ``pdc_message.m``, ``RELEASED_ONLY``
     - unreleased write reached the media
     - ``pdc_cex_released_only``
   * - ``pdc_message.m``, ``SUPERSEDE_WHEN_YOUNGER_ISSUED``
     - writes to one address reached the media out of order
     - ``pdc_cex_supersede_when_younger_issued``
   * - ``pdc_message.m``, ``SUPERSEDE_ONLY_IF_ISSUED``
     - deadlock
     - ``pdc_cex_supersede_only_if_issued``
   * - ``pdc_message.m``, ``FAIL_ALL_WAITING``
     - flush completed OK after a write before it was lost
     - ``pdc_cex_fail_all_waiting``
   * - ``pdc_message.m``, ``DISCARD_FAILS_FLUSHES``
     - flush completed OK after a write before it was lost
     - ``pdc_cex_discard_fails_flushes``
   * - ``pdc_message.m``, ``DISCARD_CLAMPS_MARKS``
     - read did not return the latest earlier write
     - ``pdc_cex_discard_clamps_marks``
   * - ``pdc_message.m``, ``PROTECT_WITHIN_CAPACITY``
     - flush completed OK while a write before it can be lost
     - ``pdc_cex_protect_within_capacity``
   * - ``pdc_message.m``, ``PF_RETRY_CAP``
     - promised write left unwritten when the hold-up energy ran out
     - ``pdc_cex_pf_retry_cap``
   * - ``pdc_message.m``, ``UNPROTECTED_IN_POWER_FAIL``
     - flush completed OK while a write before it can be lost
     - ``pdc_cex_unprotected_in_power_fail``
   * - ``pdc_message.m``, ``PF_OVER_CAPACITY_WAITS``
     - promised write left unwritten when the hold-up energy ran out
     - ``pdc_cex_pf_over_capacity_waits``
   * - ``pdc_pipeline.m``, ``MISS_MARK``
     - write reached the media ahead of an earlier read miss
     - ``pdc_cex_miss_mark``
   * - ``pdc_pipeline.m``, ``DISCARD_QUIET``
     - read lookup missed its latest earlier write
     - ``pdc_cex_discard_quiet``
   * - ``pdc_pipeline.m``, ``COMMIT_COPIES_UPDATED``
     - read lookup missed its latest earlier write
     - ``pdc_cex_commit_copies_updated``
   * - ``pdc_pipeline.m``, ``HIT_HOLD``
     - hit read an entry reused by a later write
     - ``pdc_cex_hit_hold``
   * - ``pdc_pipeline.m``, ``CLAMP_INTAKE_MARKS``
     - write reached the media ahead of an earlier read miss
     - ``pdc_cex_clamp_intake_marks``

Counterexamples
---------------

Each case below is a trace that the variant gave, written as a directed test. With two verifier threads a run can report another trace with the same cause. Writes are W1, W2 and W3 in acceptance order, X and Y are two line addresses, and F1 and F2 are flushes. In the message model's cases the order of events is what matters. In the pipeline model's cases each event is given its cycle, counted from the first accept, and the test needs the same spacing. Where a case needs the buffer or the media to hold back, the test stalls the media command port or withholds an acknowledge.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Rule that fixes it
   * - ``pdc_cex_released_only``
     - W1 to X is accepted and no commit follows. The drain sends W1 to the media. A later discard could no longer drop it.
     - The drain issues only entries before the commit pointer.
   * - ``pdc_cex_supersede_when_younger_issued``
     - W1 and W2 to X are committed and both issued. W1 is acknowledged with an error after W2 was issued, and W1 is retried, so the old data reaches the media after W2.
     - A failed write with an issued younger write to its address is superseded and never retried.
   * - ``pdc_cex_supersede_only_if_issued``
     - W1 to X is committed, W2 to X is accepted and not committed. W1 is issued and fails, and it is superseded by W2, which has not been issued. The power fails and a discard in the stop step drops W2. W1 waits for a successor that no longer exists, the drain never ends and no record is written. Without a power failure a discard leaves head stuck at W1 in the same way, which a separate run with ``POWER_FAIL`` false confirmed.
     - Only a younger write that has been issued can take over a failed write, otherwise the failed write is retried.
   * - ``pdc_cex_fail_all_waiting``
     - Write-through. W1 to X, then F1 and F2, then a commit. W1 fails, its retry fails too and it is lost. F1 fails, F2 is not failed, and when head passes W1 F2 completes OK.
     - A loss fails every waiting flush whose barrier lies beyond the lost entry.
   * - ``pdc_cex_discard_fails_flushes``
     - Write-through. W1 to X, then F1, then a discard. Tail moves back before F1's barrier, and F1 completes OK although W1 was dropped.
     - A discard fails every waiting flush whose barrier lies beyond the commit pointer.
   * - ``pdc_cex_discard_clamps_marks``
     - W1 to Y is accepted, then a read of X misses with its mark behind W1. A discard drops W1 and tail moves back. W2 to X takes W1's entry and is committed. Its entry lies before the stale mark, so the drain sends W2 ahead of the waiting miss, and the read returns W2.
     - A discard moves the mark of every waiting miss that lies beyond the commit pointer back to it.
   * - ``pdc_cex_protect_within_capacity``
     - Protected, capacity 2. W1, W2 and W3 to X, then F1, then a commit. Usage is 3, and F1 completes OK on the protected rule.
     - The controller is protected only while usage is within the capacity.
   * - ``pdc_cex_pf_retry_cap``
     - Protected, capacity 2, ``PF_RETRIES`` 1. W1 and W2 to X, then F1, then a commit, and F1 completes OK. The power fails. W1 fails and is retried, then W2 is issued and fails. W2 waits for a retry although the reserve is spent, and the energy of three lines runs out with W2 neither written nor counted as lost. With the cap W2 is lost at its failure and counted as failed in the record. W2 is not durable in either case, because two failures exceed a reserve of one. The case checks the cap and its accounting, not the durability of W2.
     - During a power failure at most ``PF_RETRIES`` retries are issued in all, and a later failure is lost at once.
   * - ``pdc_cex_unprotected_in_power_fail``
     - Protected, capacity 2. W1 to X, then F1. The power fails, and the commit that ends the stop step releases W1. Usage is 1, and F1 completes OK on the protected rule during the sequence.
     - No flush completes on the protected rule once the power-fail sequence has started. It completes when head passes its barrier.
   * - ``pdc_cex_pf_over_capacity_waits``
     - Protected, capacity 2. W1 and W2 to X, then F1, then a commit, and F1 completes OK. W3 to Y and a commit bring usage to 3. The power fails. W1, W2 and W3 are issued, and only W2 is acknowledged with an error. The energy of three lines is spent, so W2, which F1 promised, is not retried.
     - During a power failure, once ``capacity`` lines have been issued in the sequence, the drain issues no further new line until every earlier line is durable or lost.
   * - ``pdc_cex_miss_mark``
     - Cycle 0 W1 to Y. Cycle 1 a read of X and a commit. Cycle 2 W2 to X. Cycle 3 a commit, the read enters the miss queue and the drain issues W1. Cycle 4 the drain issues W2 while the read still waits for the media port.
     - The drain issues no entry at or beyond the mark of the oldest waiting miss.
   * - ``pdc_cex_discard_quiet``
     - Cycle 0 W1 to X. Cycle 1 W2 to X and a commit, which releases W1. Cycle 2 a discard, with W2 in the lookup stage. The discard restores W1's youngest flag, and W2's lookup clears it in the same cycle. Cycle 3 a read of X, whose lookup in cycle 4 finds no youngest entry although W1 is still in the buffer, so the read would go to the media.
     - A discard is taken only in a cycle with no request and no write in the lookup stage.
   * - ``pdc_cex_commit_copies_updated``
     - Cycle 0 W1 to X. Cycle 1 W2 to X and a commit. W1's lookup sets its youngest flag in that cycle, and the commit copies the flag as it was before, so W1's youngest-released stays clear. Cycle 2 W2's lookup clears W1's youngest flag. Cycle 3 a discard drops W2 and leaves X with no youngest entry. Cycle 4 a read of X misses in cycle 5 although W1 is in the buffer.
     - A commit copies the youngest flags as the lookup stage leaves them at the end of its cycle.
   * - ``pdc_cex_hit_hold``
     - Cycle 0 W1 to X. Cycle 1 a read of X. Cycle 2 a discard, and the read's lookup matches W1, which the discard drops. Cycle 3 W2 to X is allocated W1's entry while the drain has the data RAM. Cycle 4 the hit reads W2's data instead of W1's.
     - An entry with a hit hold is not allocated, and the hold is taken at the edge that registers the match. A hold taken one cycle later, in the index stage, gives the same trace, which a separate run of the model confirmed.
   * - ``pdc_cex_clamp_intake_marks``
     - Cycle 0 W1 to Y. Cycle 1 a read of X, with its mark behind W1. Cycle 2 a discard drops W1, with the read in the lookup stage. Cycle 3 W2 to X takes W1's entry and the read enters the miss queue with its stale mark. Cycle 4 a commit. Cycle 5 the drain issues W2 ahead of the miss.
     - The mark of a read in the lookup or index stage is moved back at a discard too.

Decisions
---------

The models needed the following rules, which the architecture of the controller did not settle. They belong in its specification.

* A discard moves the mark of every read miss that lies beyond the commit pointer back to the commit pointer. This covers reads waiting in the miss queue and reads in the lookup and index stages.
* A retry decided before a power failure and issued after its start counts against ``PF_RETRIES``. Once the reserve is spent, every write waiting for a retry is lost at once.
* No flush completes on the protected rule once the power-fail sequence has started, because part of the hold-up energy has been spent and usage within the capacity no longer shows that the rest is covered.
* During a power failure the drain issues at most ``capacity`` new lines without waiting. A further line is issued only once every earlier line is durable or lost, so a retry of a promised line never finds its energy spent on a line that was not promised. The drain issue rate of one line per cycle during a power failure holds for the first ``capacity`` lines only.
* A flush takes its status in the cycle its condition holds, and a flush that has its status is not failed by a later loss or discard while its response waits. A flush barrier and a mark are compared with the pointers back from tail, because head can pass a barrier while the flush's response waits.
* A younger write counts as issued for the supersede rule once it has been sent at least once, including while it waits for its own retry.
* A hit hold is taken at the edge that registers the lookup's match, so that an entry freed by retirement or by a discard in the lookup cycle is never allocated before the hit has its data.
* The hit hold counts the hits on its entry. A single flag cleared by the first hit's data lets the entry be allocated while a second hit on it still waits. A separate run of the pipeline model with a flag gave that case: two reads of X hit W1, a discard drops W1, the first hit reads its data, W2 to Y takes the entry and the second hit reads W2's data.
* The drain's mark check needs to look at the miss queue only. This is enough because a write accepted after a read is released by a commit no earlier than the cycle in which the read enters the miss queue, and the drain issues it no earlier than the next cycle. A longer intake, or a commit that releases a write in its accept cycle, would need the check to cover the reads in the intake too.
