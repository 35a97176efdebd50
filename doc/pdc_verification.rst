Persistence-domain controller verification
==========================================

The controller is verified at its top level by one SystemVerilog testbench,
``tb_fer_pdc`` in ``dv/top/pdc``, built from modules and tasks. It
instantiates ``fer_pdc`` with the tested ``DEPTH`` and the default ``ADDR_W``,
``TAG_W``, ``READS`` and ``FLUSHES``, and surrounds it with bus-functional
models of the transaction layer, the media, the hold-up supply and the APB4
master, a transaction-level reference model and an invariant monitor. The
testbench and its tests were written from *Persistence-domain controller
interface* and *Persistence-domain controller registers* and the top level's
port list, without the RTL of the units. The same sources run in the simulator
and in Verilator. A test is chosen with ``+test=<name>`` and runs on a fixed
seed.

.. code-block:: text

   request model --- req, commit ---> +---------+ --- mc ---> media model
        ^                             |         | <-- ma, md, mc_idle ---
        +------------ rsp ----------- | fer_pdc |
   supply model --- pf, holdup_low -> |         | <-- APB4 --- APB model
                                      +---------+
        reference model and invariant monitor watch every port

Testbench
---------

Every model drives the controller's inputs at the rising edge with
nonblocking assignments, so the controller and the models sample values from
before the edge. The test thread steps at the falling edge. Only ``pf_i`` and
``holdup_low_i`` change part way into a cycle, at a random offset, because
they are asynchronous.

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``fer_pdc_req_bfm``
     - Drives the request and commit ports from two queues and takes
       responses with a programmable ``rsp_ready_i`` pattern. A commit or a
       discard is queued behind a count of requests and is offered as soon as
       that many are accepted, never later, which is the source's commit
       rule. With ``stall_commit`` set it also offers a commit for every
       accepted write once the request port has refused for that many
       cycles, as a link token covers the slots delivered before it. Tests
       use it for commits after every burst, coalesced commits over several
       bursts, and a discard after a cold start.
   * - ``fer_pdc_media_bfm``
     - Takes commands under a ready pattern (always, random, bursty or
       never), applies them to its line store in command order, and returns
       one acknowledge or read data per command after a random latency in a
       set range, in or out of order, or holds them all. A test can also set
       the cycle of a held command's completion. It injects write
       errors by rate, by count or on chosen lines, and transient read
       errors by rate. It enforces the media contract of *Persistence-domain
       controller interface*: a failed write leaves its line in error until a
       later write succeeds, a read returns the line as the commands taken
       before it left it, ids are unique in flight, and ``mc_idle_i`` is high
       only with nothing in flight and nothing presented. It ignores the
       controller's reset and keeps its commands across it.
   * - ``fer_pdc_supply``
     - Drives ``pf_i`` and ``holdup_low_i``, glitches included, and holds an
       energy store charged to ``BUDGET`` at the power failure. Each cycle
       after ``pf_i`` rises and each media write taken draws on it, and a
       ledger records its lowest level, the cycle it ran out and its level
       in every cycle.
   * - ``fer_apb_bfm``
     - The link's APB4 model, used unchanged with the offsets of the
       controller's register header.
   * - ``fer_pdc_ref_model``
     - The reference model described below.
   * - ``fer_pdc_invariant_monitor``
     - The invariants and port rules described below.

Reference model
---------------

The model sees only the ports, in transactions: requests, commits and
discards as they are accepted, media commands as they are taken, acknowledges,
responses, ``pf_active_o``, ``pf_done_o`` and the register writes on APB4. It
keeps every write in acceptance order with its line, its release, its
commands, its retries, its successor and its outcome, and from the register
writes it computes the capacity by the energy rule. From these it predicts:

* every read response: the data, metadata and poison of the latest write to
  the line accepted before the read and not dropped by an earlier discard,
  or the media's content where no such write exists, with ``STATUS_ERROR``
  where that write was lost before the read, as *Read forwarding* defines;
* every flush status: ``STATUS_OK`` only once the protected rule or the media
  rule held, and ``STATUS_FAILED`` only once a write in its barrier was
  dropped or lost while the flush waited;
* every media write, in acceptance order, each retry only for a failed write
  that is neither superseded nor past ``RETRY_LIMIT`` or the power-fail
  reserve, and every outcome, superseded writes taking that of their
  successor;
* the shutdown record, field by field, with a CRC-32 computed in the
  testbench, at the ``RECORD_ADDR`` in use in the first cycle of its
  sequence.

Where the interface leaves an outcome free, the model accepts each allowed
one and no other:

* a read accepted in the cycle of the acknowledge that decides a loss can
  return the write's data or an error;
* a flush that could have completed before a loss can report either status,
  because completion is not visible until the response;
* a read error is accepted where the media injected one;
* a failed write is superseded when a younger write to its line was offered
  in or before the cycle of the error acknowledge. A younger write first
  offered one or two cycles after it, or after a stall of the command port
  in any of the three cycles before its offer, may supersede it or follow its
  retry, and the order of the commands on the port shows which. Otherwise the
  write must be retried or lost, and a younger write offered ahead of its
  retry is an error;
* at an abort in cycle A, the record is checked when it is taken, against
  the counts with every acknowledge up to A, and against the same counts
  with the outcomes decided by the acknowledge of A - 1, of A, or of both
  moved to lines left unwritten. An acknowledge decides every write that
  waits on it, the writes that a successor superseded included. Every
  candidate keeps the drop and status of the abort, and an acknowledge after
  A never counts. A loss decided by an earlier acknowledge counts as failed
  even where the model has not yet settled it. Retries past the power-fail
  reserve count as failed only where the reserve was found spent by the
  abort, by a retry taken or offered, and as left unwritten otherwise. A
  superseded write whose loss was also allowed is counted either way in
  each candidate;
* around a change of ``CTRL.AUTO_COMMIT`` a write accepted within three
  cycles may be released either way, and a media write of it marks it
  released.

After a shadow commit the model allows the protected rule within the smaller
of the old and new capacity in the cycle after the access phase and within
the new capacity from then on, although the controller is not protected
during the computation (Limits of the testbench). After a reset of the
controller it takes the media's content as the expected content of every
line once ``mc_idle_i`` is high, because commands issued before the reset
may still have landed, and it drops every retry decided before the reset.

Checks
------

The invariant monitor keeps its own account of the writes from the ports and
checks these rules:

* no unreleased write reaches the media;
* writes to one line reach the media in acceptance order, retries included;
* a read that cannot hit (no write to its line since reset) reaches the media
  ahead of every write accepted after it;
* no flush completes with ``STATUS_OK`` while a write before it is
  unreleased, or is neither durable nor covered by protection;
* at a clean ``pf_done_o`` every released write is durable;
* ``mc_*`` and ``rsp_*`` hold their payload while stalled, no media command
  is issued after reset before ``mc_idle_i`` is seen, no request is accepted
  while ``pf_active_o`` is high, and at most one commit is accepted in a
  power failure;
* in a sequence whose drain ends by itself, the shutdown record is first
  offered at most 4 cycles after the acknowledge that decided the last
  write's outcome, an earlier one counting as one in the first cycle of the
  drain step, unless the record is held behind a command that the media has
  not taken;
* after a deadline or hold-up low abort in cycle A, no write but the record
  is first offered after cycle A + 1.

When ``CTRL.AUTO_COMMIT`` is set, the monitor releases every write still
unreleased in the cycle after the register write, as a commit would.

For the last two rules the monitor takes the first cycle of the drain step
from ``commit_ready_o`` falling, the deadline from ``PF_DEADLINE`` and
``RECORD_RESERVE`` as in effect in each cycle, and the hold-up abort from
``holdup_low_i`` through the two synchronizer flops and ``PF_FILTER``, which
is the earliest cycle the interface allows. The model supplies the cycle of
the last deciding acknowledge, counting a superseded write from the later of
its own failing acknowledge and its successor's outcome.

The testbench also checks that every output listed for reset is low in
reset, that control outputs are known from the end of reset, and, where a
test says so, register values against the specification. Every run prints
what its checkers compared in lines that begin with ``checks:``, and each
test names the checks it depends on (reads, flushes, media writes, a record,
a miss ordered against a later write, a failed flush, an injected error, a
measurement, a record checked against the last acknowledge, an abort watched
up to the record). A run in which one of them never ran fails. A cycle watchdog
(200,000 cycles unless ``+watchdog=`` says otherwise) ends a hung run with a
fatal error. ``TEST PASSED`` is printed only when the testbench, the model,
the monitor, the media model and the APB model found no error and the run
reached its end.

Budget figures are printed as ``MEASURE`` lines with the specification's
target and fail the run when the target is missed.

Tests
-----

The tests are listed in ``dv/top/pdc/unit.mk`` and run with ``make test``
like every other test, or all together with ``make pdc-test``. A name with
``_d64`` or ``_d256`` runs the same test with ``DEPTH`` 64 or 256, and the
others run the default build. Each test ends by waiting until every request
has its response, every released write is durable or lost and the media is
idle, unless it ends in a power failure.

.. list-table::
   :header-rows: 1

   * - test
     - what it does
   * - ``pdc_smoke``
     - Writes, a commit, reads from the buffer and from the media, and
       flushes, with the counters read back.
   * - ``pdc_registers``
     - Reset value and read-back of every register.
   * - ``pdc_counter_clear``, ``pdc_irq_clear``, ``pdc_budget_exact``,
       ``pdc_pf_abort_stop``
     - A counter cleared only in the bits written as 1, an interrupt cause
       cleared by a 1 and set again only by a new event, a budget that meets
       the energy rule with no line and one unit less, and hold-up low while
       the stop step waits for a commit, which ends in the record with
       ``RECORD_HOLDUP_LOW`` and the unreleased writes dropped.
   * - ``pdc_p1_unreleased_burst``
     - Unreleased bursts longer than the capacity, than ``DEPTH`` and than
       ``FLUSHES``, each ending in a commit, with the source committing what
       it passed on when the request port refuses.
   * - ``pdc_p2_miss_order``
     - A read miss and a later write to its line with the media port held, at
       eight release phases of the port, with and without drain priority.
   * - ``pdc_p3_supersede_ok``, ``pdc_p3_supersede_lost``
     - W1(X), F, W2(X), C in write-through operation with W1 failing after W2
       was issued, W2 succeeding or lost, and the same with the flush after
       both writes.
   * - ``pdc_p4_retry_reserve``
     - Write errors in the power-fail drain within the reserve, past it and
       repeated on one line, each with the hold-up ledger.
   * - ``pdc_p5_reset_inflight``
     - Reset with a read and writes in flight at the media, a write, two reads,
       a commit and a register read in the first cycle after reset, and the
       old acknowledges and read data presented after it.
   * - ``pdc_p6_flush_fail_all``
     - Several flushes across a lost write, across a discard in write-through
       and in protected operation, and a flush after the loss.
   * - ``pdc_p7_read_after_loss``
     - A read of a line whose write was lost, the error log and the
       interrupt, and a read after a later write.
   * - ``pdc_p8_discard_lookup``, ``pdc_p10_commit_lookup``
     - A discard or a commit in the cycle of a write's lookup, against an
       older released write to the line.
   * - ``pdc_p9_hit_reuse``
     - A hit whose entry a discard frees, and a full ring retiring entries
       while reads of them run.
   * - ``pdc_p11_miss_discard``
     - A waiting miss behind unreleased writes that a discard drops, then a
       write to its line in a reused entry.
   * - ``pdc_p12_read_lost_inflight``
     - Reads of a line lost while an older line is still in the drain.
   * - ``pdc_p13_retry_offered``
     - W1(X) fails while W2(X) is offered on a stalled media port.
   * - ``pdc_p14_pf_at_reset``
     - ``pf_i`` high when reset ends, then a real power failure.
   * - ``pdc_p15_budget_short``
     - A budget below the fixed cost, then one that meets the rule.
   * - ``pdc_same_line``
     - Write, read, commit, discard, flush and acknowledge on one line in the
       same and adjacent cycles.
   * - ``pdc_pf_compute``, ``pdc_pf_discard``, ``pdc_pf_retry``,
       ``pdc_pf_media_stall``, ``pdc_pf_rsp_stall``, ``pdc_pf_unreleased``
     - A power failure during a capacity computation, a discard, a pending
       retry, a media stall, a stalled response port, and with unreleased
       writes in the buffer.
   * - ``pdc_pf_deadline``, ``pdc_pf_holdup_low``, ``pdc_pf_abort_both``
     - The deadline and hold-up low aborts with the drain held at the media,
       alone and together.
   * - ``pdc_pf_holdup_timing``
     - Hold-up low in the stop step with ``PF_FILTER`` 0, 1, 4 and 9, after a
       pulse one cycle shorter than the filter. ``commit_ready_o`` must stay
       high through the pulse and fall exactly ``PF_FILTER + 3`` cycles
       (``PF_FILTER`` taken as at least 1) after the cycle in which
       ``holdup_low_i`` rose. That is two flops, the filter's whole cycles, and
       the stop step ending in the cycle the filtered level rises.
   * - ``pdc_pf_fall``, ``pdc_pf_software``
     - Glitches shorter than the filter, ``pf_i`` falling and rising again in
       the sequence, and a sequence started by ``COMMAND.PF_START``.
   * - ``pdc_pf_retry_waiting``
     - One to three writes of separate lines fail once or twice before a
       sequence started by ``COMMAND.PF_START``, with ``PF_RETRIES`` 0, 1 and
       2. A write of another line stuck on the stalled port keeps their
       retries waiting inside the block, and the port frees five cycles into
       the stop step. ``CTRL.PROTECT`` is clear, so a flush after the writes
       waits for them. The retries issued in the sequence, the record,
       ``CNT_WRITES_LOST``, the flush status, the error log and the
       ``WRITE_LOST`` cause are compared with the reserve spent in order of
       need, the waiting retries included.
   * - ``pdc_pf_record_after_loss``
     - One write released by the commit that ends the stop step, durable or
       lost with ``RETRY_LIMIT`` 0, at media latencies of 3, 8 and 20. The
       record must be offered at most 4 cycles after the last drain
       acknowledge.
   * - ``pdc_pf_record_ack_stop_end_durable``,
       ``pdc_pf_record_ack_stop_end_lost``,
       ``pdc_pf_record_ack_drain_first_durable``,
       ``pdc_pf_record_ack_drain_first_lost``,
       ``pdc_pf_record_ack_drain_second_durable``,
       ``pdc_pf_record_ack_drain_second_lost``
     - One write released by a commit is held on the stalled port when
       ``COMMAND.PF_START`` starts the sequence in cycle s with
       ``COMMIT_WAIT`` 12 and no commit, so the drain step starts in
       d = s + 12. The media takes the write in d - 8 and acknowledges it in
       d - 1, d or d + 1, without an error or with ``ma_error_i`` and
       ``RETRY_LIMIT`` 0. The record must be first offered by d + 4 after an
       acknowledge in d - 1 or d, and 4 cycles after one in d + 1, with the
       model's contents, and ``pf_done_o`` must rise in the cycle after the
       record's acknowledge.
   * - ``pdc_pf_abort_after_drain``
     - One write let go from a stalled port so that its acknowledge, durable
       or lost, lands 0 to 5 cycles before the deadline (``PF_DEADLINE`` 40,
       ``RECORD_RESERVE`` 0) or before the cycle in which the filtered
       ``holdup_low_i`` rises. From 2 cycles before, the record must be clean
       or media error with the write written or failed, and offered within 4
       cycles of the acknowledge. Closer to the abort either count is
       accepted, but the write is counted once.
   * - ``pdc_pf_counters_record``
     - ``CNT_PF_DRAINED`` and ``CNT_PF_DROPPED`` against the record taken on
       the port, read once the media has answered every command: a sequence
       from ``pf_i`` with unreleased writes, a discard in the stop step, a
       deadline with writes whose acknowledges come after the record, and the
       aborts of ``pdc_pf_abort_after_drain`` up to 3 cycles.
   * - ``pdc_pf_commit_wait``
     - Four unreleased writes and no commit, with ``COMMIT_WAIT`` 0, 1, 2, 5
       and 64, started by ``COMMAND.PF_START`` and by ``pf_i``.
       ``commit_ready_o`` must be high in exactly ``COMMIT_WAIT`` cycles of
       the stop step, one for 0. Then ``COMMIT_WAIT``, ``PF_DEADLINE`` and
       ``RECORD_WAIT`` are each lowered below the cycles their step has
       spent, and the step must end in the cycle after the access phase.
   * - ``pdc_pf_capacity_count``
     - ``CAPACITY`` 0, 1 and 3 with 30 released writes at a stalled port,
       which then frees with a media latency of 60, and ``COMMAND.PF_START``
       taking effect 3 cycles before, 2 after or 10 after. Exactly
       ``CAPACITY`` writes first offered in the sequence must be taken before
       the first acknowledge.
   * - ``pdc_pf_retry_offered``
     - A protected controller with ``RETRY_LIMIT`` 3 and ``PF_RETRIES`` 0, 1
       and 2. One to three writes of separate lines fail once each while the
       port stalls after their first issue, so that one retry is offered and
       up to two wait when ``COMMAND.PF_START`` starts the sequence. A commit
       ends the stop step and the port frees 24 cycles into it. The offered
       retry must be taken first, with ``PF_RETRIES`` retries in all but at
       least that one, and every other write must be lost, before the port
       frees when the offered retry alone reaches ``PF_RETRIES`` (0 or 1).
       The retries taken, ``CNT_WRITES_LOST`` during the stall and after,
       ``CNT_RETRIES``, the record, the error log and the ``WRITE_LOST``
       cause are compared with that rule and with the model.
   * - ``pdc_pf_abort_held_ready_before``, ``pdc_pf_abort_held_ready_at``,
       ``pdc_pf_abort_held_ready_after``, ``pdc_pf_abort_held_ready_late``
     - Twelve released writes of separate lines wait behind the first, held
       on the stalled port, when ``COMMAND.PF_START`` starts the sequence in
       cycle s with ``PF_DEADLINE`` 60, ``RECORD_RESERVE`` 0 and
       ``COMMIT_WAIT`` 1000, so the deadline fires in cycle A = s + 60.
       ``mc_ready_i`` rises in A - 1, A, A + 1 or A + 2 and stays high. No
       write may be first offered after A + 1, the writes taken must be the
       first lines of the drain, and the record must follow them with
       ``RECORD_DEADLINE`` and the model's counts, and ``pf_done_o`` the
       record. ``commit_ready_o`` must be high from s to A.
   * - ``pdc_pf_abort_waiting_retry``
     - One or two retries wait behind a write held on the stalled port, with
       ``RETRY_LIMIT`` 3 and ``PF_RETRIES`` 2, when a deadline with
       ``RECORD_RESERVE`` equal to ``PF_DEADLINE`` fires in the first cycle
       A of the stop step. ``mc_ready_i`` rises in A, A + 1 or A + 2. No
       retry may be first offered after A + 1, with the same checks of the
       record as above.
   * - ``pdc_pf_filter_raised``
     - ``pf_i`` is low from reset, so the reset ``PF_FILTER`` of 4 arms the
       start, and ``PF_FILTER`` is then raised to 100 or 255 while the
       synchronized low run is still shorter (access 24 and 40 cycles after
       reset), or once it is longer (150 and 300 cycles). ``pf_i`` then
       rises and stays high, with eight released writes held on the stalled
       port. The stop step must start no earlier than the cycle in which the
       filtered level rises by the new length, two flops and ``PF_FILTER``
       cycles after the cycle in which ``pf_i`` rose, and at most 2 cycles
       after it, and the sequence must run to the model's record. Two rounds
       hold ``pf_i`` high through reset with ``PF_FILTER`` 20 and 100. No
       sequence may start while it stays high or after a low pulse of half
       the filter, and one must start by the same rule after a low run of
       ``PF_FILTER`` + 10 cycles. A last round raises ``PF_FILTER`` from 20
       to 60 when ``holdup_low_i`` has been high for 6 synchronized cycles in
       the stop step, and ``commit_ready_o`` must fall in the cycle after the
       filtered level rises by 60, with the record ``RECORD_HOLDUP_LOW``.
   * - ``pdc_pf_record_addr_write``
     - ``RECORD_ADDR_LO`` or ``RECORD_ADDR_HI`` is written with its access
       phase in the cycle before the first cycle s of a sequence started by
       ``pf_i`` and in s, 2 cycles before and 2 cycles after
       ``COMMAND.PF_START``, in the drain step with sixteen writes held on
       the stalled port, and while the record is offered on the stalled
       port. The record must be offered and taken at the line in use in s,
       the new one only for the write in s - 1 and the one before
       ``COMMAND.PF_START``, and the model must compare it there. Two more
       rounds fail the record after such writes, by an error acknowledge and
       by no acknowledge within ``RECORD_WAIT`` 24, and ``ERR_LOG`` must
       then hold ``ERROR_RECORD_FAILED`` with that line in ``ERR_ADDR_LO``
       and ``ERR_ADDR_HI``. The test takes s for ``pf_i`` from the stop
       step's delay after the filtered rise in its first round, and checks
       every access cycle and s at the ports, so a controller whose delay
       varied would fail the rounds that place a write around s.
   * - ``pdc_budget_change``
     - The budget shrinks and grows under traffic with flushes.
   * - ``pdc_mode_live``
     - ``CTRL.PROTECT`` and ``CTRL.AUTO_COMMIT`` changed under traffic.
   * - ``pdc_retry_before_held_write``
     - W1(X) fails while W2(X) is released and held behind a miss stuck on the
       stalled port, where either outcome is allowed. Then W1(X) fails with
       W2(X) released only after the error acknowledge on a free port, where
       W1 must be retried ahead of W2.
   * - ``pdc_flush_outstanding_limit``
     - ``FLUSHES`` flushes behind an unreleased write with ``rsp_ready_i``
       low, completed by a commit while more flushes are offered. None may be
       accepted until a response is taken, and then exactly one for each
       response taken.
   * - ``pdc_flush_free_any_entry``
     - With ``CTRL.PROTECT`` clear and ``mc_ready_i`` low, a flush waits for
       the media while ``FLUSHES`` - 1 later flushes are failed by discards
       and their responses taken. One more flush, and the write behind it,
       must then be accepted at once.
   * - ``pdc_log_first_by_decision``
     - With ``RETRY_LIMIT`` 0, a write lost by its acknowledge in cycle L and
       read data with ``md_error_i`` in cycle L + d, for d from -5 to 6. The
       error log must hold the loss and its line for every d of 0 or more,
       and the read error before it.
   * - ``pdc_log_clear_by_decision``
     - With ``RETRY_LIMIT`` 0, a write lost by its acknowledge in cycle L,
       then read data with ``md_error_i`` in cycle L, each against a clear of
       ``ERR_LOG`` whose access phase is in cycle c, for L - c from -5 to 6.
       The log must be empty for every L up to c and hold the error's kind
       and line for every later L.
   * - ``pdc_media_errors_record``
     - A power failure whose only media error is the error acknowledge of
       the shutdown record, counted in ``CNT_MEDIA_ERRORS`` and logged as a
       failed record.
   * - ``pdc_retries_counted_at_issue``
     - ``CNT_RETRIES`` against the retries taken on the command port: a retry
       held behind ``mc_ready_i`` low from two cycles before its error
       acknowledge, then let go, and an error acknowledge from the cycle
       before a deadline abort to the cycle after it, where nothing may be
       retried from the abort on.
   * - ``pdc_drain_past_waiting_miss``
     - 24 unreleased writes, then ``READS`` + 1 misses at a media latency of
       400 cycles, so that the last miss waits for room at the media. The
       commit's writes, accepted before the misses, must reach ``mc_valid_o``
       within the commit budget and be taken before any read data, in
       normal operation and with the commit ending the stop step of a
       sequence started by ``COMMAND.PF_START``.
   * - ``pdc_retry_limit_write``
     - One write fails once while ``RETRY_LIMIT`` is written from 0 to 2 and
       from 2 to 0, with the error acknowledge in the cycle before the access
       phase W of the register write, in W or in W + 1, both cycles measured
       at the ports. An acknowledge in W - 1 must be held to the old value and
       one in W or W + 1 to the new value, so under 2 the write is retried and
       its retry is durable, and under 0 it is lost. The commands taken,
       ``CNT_RETRIES`` and ``CNT_WRITES_LOST`` (cleared before each case), the
       ``WRITE_LOST`` cause, the error log and a read of the line are compared
       with that rule and with the model.
   * - ``pdc_cex_*``
     - One test for each counterexample in *Persistence-domain controller
       models*, named there, repeating its trace. Where the trace needs the
       drain to hold a write back, a miss of another line waits ahead of it,
       and where it needs nothing issued before a power failure, a write of
       another line is stuck on the stalled command port ahead of that miss.
       In ``pdc_cex_pf_retry_cap`` the port is stalled when W1 fails, so W1
       may also be superseded. The test then repeats the case after a reset
       with W2 past the capacity and the port free, where the retry of W1 and
       the loss of W2 are both required.
   * - ``pdc_budget_*``, ``pdc_energy_ledger``
     - The budgets below.
   * - ``pdc_reset_known``
     - Every flop starts unknown and ``rst_ni`` falls at 1 ns and is held low
       for 16 cycles. The control outputs (``req_ready_o``,
       ``commit_ready_o``, ``rsp_valid_o``, ``mc_valid_o``, ``pf_active_o``,
       ``pf_done_o``, ``irq_o``, ``pready_o`` and ``pslverr_o``) and
       ``prdata_o`` must be low at every falling edge in reset. From the end
       of reset the control outputs must be known in every cycle. For a
       quiet window of about 30 cycles, in which only registers are accessed,
       both ready outputs must be high, nothing may be offered, ``irq_o``
       must be low, ``pready_o`` low in the first cycle and high from the second, and
       ``pslverr_o`` low in each access phase. The registers must read their
       reset values. Then every interrupt cause is enabled, and writes, a
       commit, reads from the buffer and from the media and two flushes run,
       checked by the model, with no interrupt raised.
   * - ``pdc_random``
     - Random mixed events on fixed seeds (below).
   * - ``pdc_random_abort``, ``pdc_random_abort_d64``,
       ``pdc_random_abort_d256``
     - The same with ``+abort_mix``, which adds deadline and hold-up low
       aborts to its power failures (below), on seeds 1 to 3 of the default
       build and 1 and 2 of the others.
   * - ``pdc_random_abort_seed4_d128``
     - Seed 4 of the default build with ``+abort_mix``, a hold-up low abort
       in the stop step with acknowledges in the abort cycle and the two
       cycles before it (Results).

Random mixed events
-------------------

``pdc_random`` runs six episodes. Each draws the registers (retry limit,
drain watermark, commit wait, a budget by the rule or a plain capacity,
``PROTECT`` and ``AUTO_COMMIT``), the media (latency, order, ready pattern,
write and read error rates) and the response port pattern, and offers 100 to
600 requests over 8 to ``2 x DEPTH`` lines, with commits after bursts of 1 to
24 writes, some coalesced, and an occasional discard. An episode that follows
another can start with a discard after a cold start. It ends in one of three
ways: the sources stop and everything settles, a reset in mid-traffic with
the media keeping its commands, or a power failure with writes unreleased or
released and errors on, then a reset. ``make pdc-regress`` runs the same
test over a range of seeds and lists every failing one, for example
``make pdc-regress PDC_REGRESS_FIRST=1 PDC_REGRESS_SEEDS=100
PDC_REGRESS_DEPTH=64``.

With ``+abort_mix`` four episodes in ten end in a power failure, two in a
reset and four settle, and the last episode ends in a power failure if no
abort has yet been watched up to the record. Each power failure is drawn as
one of three kinds with equal weight: no abort, a deadline abort or a
hold-up low abort. Before an aborted one, half of the draws raise the write
error rate to 10% to 40% and half hold the command port for 5 to 40 cycles
across the start of the sequence, so that retries wait when it starts, some
of them past ``PF_RETRIES``. The abort is aimed at the stop step, into the
drain or near the drain's end, from an estimate of the drain's length (the
lines waiting times the cycles per line of the media's pace, plus its
longest latency and the held cycles). A deadline sets ``PF_DEADLINE`` to the
aimed cycle plus a ``RECORD_RESERVE`` of 0 to 64, and a third of those aimed
at the stop step set ``RECORD_RESERVE`` at least ``PF_DEADLINE``, so that
the abort comes in the first cycle of the sequence. A hold-up low makes the
supply model raise ``holdup_low_i`` so that the filtered level rises in the
aimed cycle, or, near the end, 0 to 6 cycles after the model's usage falls
to 0 to 10 lines. The write errors and media back-pressure of the episode
stay as drawn. After an aborted sequence the test waits for every read and
for each flush that a loss or drop failed or whose writes are all durable or
lost. A flush behind a write left unwritten may never complete, and the
reset drops it. Every run prints one line per power failure with the aim,
the abort cycle, where it landed and the record, and a count of each kind.
The draws are made only with ``+abort_mix``, so ``pdc_random`` and its kept
seeds draw the same streams as without it. The sweep takes the plusarg
through the sweep test's arguments, for example ``make pdc-regress
PDC_REGRESS_SEEDS=30 'pdc_random_sweep_d128.args=+test=random +abort_mix'``,
with the depth in the variable's name matching ``PDC_REGRESS_DEPTH``.

Four seeds are kept as tests, each for a fault of the reference model that
a seed once showed (see Results). A seed makes its case only on the
testbench and RTL it was checked on, because a change to either can shift
the random streams. Each kept seed was therefore checked on the current
ones in the simulator. The model's fault was put back in a copy of the
model in the build folder, which a copy of ``tb.f`` named in place of the
real one (``pdc_random_seed105_d64.files=<copy>`` on the make command
line). The seed had to fail on the copy as below and pass on the real
model, and the model's trace (``+model_trace``) had to show the case. For
the first two the copies also traced resets, supersedes and accepted
flushes.

.. list-table::
   :header-rows: 1

   * - test
     - case
     - failure with the fault put back
   * - ``pdc_random_seed105_d64``
     - Writes 279 and 280 fail in cycles 873 and 875, and the block is reset
       in cycle 876 with both retries decided and not yet issued. The next
       write to the line of write 279 is offered in cycle 1815 on a free
       port.
     - The model keeps write 279 waiting for its retry across the reset and
       fails write 621 in cycle 1815 for passing it.
   * - ``pdc_random_seed794_d256``
     - Write 552 fails in cycle 2044 and is superseded by write 567, which is
       lost by its error acknowledge in cycle 2137. The model holds that loss
       open until cycle 2189 while the port stalls with a younger write to
       the line waiting, and flushes are accepted in cycles 2183 and 2189.
     - The model dates the loss of write 552 by cycle 2189 and rejects the
       ``STATUS_OK`` of both flushes, in cycles 2199 and 2200.
   * - ``pdc_random_seed19_d128``
     - Write 735 is lost by its error acknowledge in cycle 2337. Write 736,
       the next line, is first offered in cycle 2340 as line 26 of a power
       failure with ``CAPACITY`` 6 and taken in cycle 2349 after a stall.
     - The model fails write 736 in cycle 2349 for going out before write
       735 had its outcome.
   * - ``pdc_random_seed5_d256``
     - Write 408 is lost by its error acknowledge in cycle 1243. Write 409
       is offered and taken in cycle 1246 as line 7 of a power failure with
       ``CAPACITY`` 3.
     - The model fails write 409 in cycle 1246 for going out before write
       408 had its outcome.

Seeds 19 and 5 still made their cases. Seeds 13 and 10, kept earlier for
the first two faults, no longer did. With the fault put back both passed,
because seed 13 reset the block with no retry waiting and seed 10 lost no
write through its successor. They were replaced by the first seeds found
that make the case. Seeds 1 to 500 of the build with ``DEPTH`` 64 were
swept on the copy without the reset fix (``make pdc-regress
PDC_REGRESS_DEPTH=64`` with ``PDC_REGRESS_FIRST`` and ``PDC_REGRESS_SEEDS``,
and the sweep's ``.files`` set as above). Seeds 105, 195 and 251 failed on
it as described, and seeds 244 and 395 reset the block with a retry waiting
but offered no later write to its line on a free port. Seeds 1 to 900 of
the build with ``DEPTH`` 256 were swept on the copy without the dating fix,
and only seed 794 failed as described. In both sweeps the other failures
were the invariant monitor's, which took a write as released only by a
commit or by ``CTRL.AUTO_COMMIT`` set at its accept, and missed that setting
the bit releases every write still unreleased. The monitor was mended
afterwards. In Verilator the kept seeds draw other
streams, so there they run as further random seeds only, and whether they
make their cases there was not checked.

Unit testbenches
----------------

The buffer, drain and read units also have testbenches of their own in
``dv/unit``, which drive the unit's ports directly: ``pdc_buffer_64`` to
``pdc_buffer_192``, ``pdc_drain`` to ``pdc_drain_256`` and ``pdc_read`` to
``pdc_read_64``. The drain's testbench runs phases of streaming,
arbitration, marks, discards, priority, errors, a power failure and a halt
on three seeds. It also runs the directed cases below, each from a reset of
its own, in the default build and, with the suffix ``_64``, at ``DEPTH`` 64
and ``READS`` 8.

.. list-table::
   :header-rows: 1

   * - test
     - what it does
   * - ``pdc_drain_reserve``
     - One to three writes fail once or twice, their retries decided behind a
       stalled port, and a sequence starts with ``PF_RETRIES`` 0, 1 or 2,
       the port freeing five cycles into it. A retry already offered goes out
       and counts against the reserve. The retries sent in the sequence must
       not pass the reserve, every other waiting write must be lost in one
       loss event, and the retry event must match the retries sent.
   * - ``pdc_drain_lines``
     - Thirty released lines behind a stalled port with a write latency of
       60, ``CAPACITY`` 0, 1 and 3, and the sequence starting 5 cycles before
       the port opens, with it, or 3 or 7 cycles after. Exactly ``CAPACITY``
       lines first offered in the sequence must go out before an
       acknowledge.
   * - ``pdc_drain_retry_count``
     - A retry held 60 cycles behind a stalled port must not raise the retry
       event until it is sent, and a halt 0, 1 or 2 cycles after the failing
       acknowledge must leave the retry unsent and uncounted.
   * - ``pdc_drain_miss_room``
     - A read miss with no room at the media, between four earlier and two
       later writes, in normal operation and in a sequence. The earlier
       writes must be offered within 4 cycles of their release while the
       miss waits, and once room returns the miss must go ahead of the later
       writes.

Gate-level runs
---------------

``make gls SYNTH_BLOCK=pdc`` runs ``pdc_pf_unreleased`` and both seeds of
``pdc_reset_known`` on the netlist that ``make synth SYNTH_BLOCK=pdc`` wrote
for the default build, outside CI. The netlist is simulated with the
platform's standard-cell models and the register-file models of
``rtl/macros``, every register starting unknown, with delays and timing
checks off. ``pdc_pf_unreleased`` was chosen because it carries writes, a
commit, read misses and a flush through a power failure that arrives on
``pf_i`` through the synchronizer, drops unreleased writes, fails the flush
and ends in a shutdown record, all compared with the reference model and
the invariant monitor. The testbench is compiled with ``FER_GATE_LEVEL``,
which only leaves the parameters off the controller's instance. It never
refers into the controller's hierarchy, so no check of the testbench is left
out, but it takes its port types from ``fer_pdc_pkg``, which the gate-level
build reads beside the netlist. A missing or stale netlist, or a test of
another build, fails the target.

The runs leave out the controller's own assertions, which synthesis does
not keep, and every timing effect, because the cell models are of the
typical corner and carry no delays. The netlist is the synthesized one, not
the routed one.

On the shipped RTL, synthesized under the layout's constraints
(*Synthesis and layout*), the three runs pass. As a wider probe outside the
target, every top-level test of the default build was also run on the same
netlist, 108 runs in all (``make gls SYNTH_BLOCK=pdc`` with ``GLS_TESTS``
naming each test of ``dv/top/pdc/unit.mk`` with ``DEPTH`` 128 and the
default widths, and ``GLS_DIR`` set apart), and all 108 passed. That leaves
out only ``pdc_pf_record_before_waiting_miss``, whose build has ``READS`` 8.

Budgets
-------

Each budget test drives the condition of its figure in *Persistence-domain
controller interface* and prints a ``MEASURE`` line with the measured value
and the specification's target. Latencies count from the rising edge that
performs the transfer or samples the event to the first rising edge that
samples the output high. A rate is the number of transfers over the cycles
from the first to the last, and a stall is a cycle with the request offered
and ``req_ready_o`` low. The filtered power fail is taken two flops and
``PF_FILTER`` cycles after the first edge that samples ``pf_i`` high.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
     - make target
   * - writes only, commits after every 32-write burst
     - one per cycle, no stall
     - 1.000 per cycle, 0 stalls
     - ``make test TESTS_ONLY=pdc_budget_write_rate``
   * - reads only, hits
     - one per cycle, no stall
     - 1.000 per cycle, 0 stalls
     - ``make test TESTS_ONLY=pdc_budget_read_rate``
   * - reads only, misses at a media latency of ``READS``
     - one per cycle, no stall
     - 1.000 per cycle, 0 stalls
     - ``make test TESTS_ONLY=pdc_budget_read_rate``
   * - reads only, misses at a media latency of ``READS`` - 8
     - one per cycle, no stall
     - 1.000 per cycle, 0 stalls
     - ``make test TESTS_ONLY=pdc_budget_read_rate``
   * - read hit latency
     - at most 6 cycles
     - 6 cycles
     - ``make test TESTS_ONLY=pdc_budget_hit_latency``
   * - read miss to ``mc_valid_o``
     - at most 4 cycles
     - 4 cycles
     - ``make test TESTS_ONLY=pdc_budget_miss_latency``
   * - commit to ``mc_valid_o``
     - at most 4 cycles
     - 3 cycles
     - ``make test TESTS_ONLY=pdc_budget_commit_latency``
   * - protected flush
     - at most 4 cycles
     - 4 cycles
     - ``make test TESTS_ONLY=pdc_budget_flush_latency``
   * - filtered power fail to ``req_ready_o`` low
     - at most 2 cycles
     - 2 cycles
     - ``make test TESTS_ONLY=pdc_budget_pf_stop``
   * - power-fail drain rate over the first ``CAPACITY`` lines
     - one line per cycle
     - 1.000 per cycle
     - ``make test TESTS_ONLY=pdc_budget_pf_drain_rate``
   * - last drain acknowledge to the record
     - at most 4 cycles
     - 4 cycles
     - ``make test TESTS_ONLY=pdc_budget_record_latency``
   * - energy ledger, store left at the record's acknowledge
     - at least 0
     - 279 of 681 (273 in Verilator)
     - ``make test TESTS_ONLY=pdc_energy_ledger``

The figures are those of the default build in the simulator, and Verilator
gave the same values except where the table says otherwise. Verilator stops
a run at its first failed check, so its run of ``pdc_budget_read_rate``
printed the figures up to the missed one only.

The energy tests set the costs by the rule. The hold-up model draws 4 units
for each media write and 1 for each cycle from ``pf_i``. ``COST_LINE`` is the
write plus the cycles per line of the slowest media pace the test uses, and
``COST_FIXED`` counts the synchronizer, ``PF_FILTER``, two cycles to close
the port, ``COMMIT_WAIT``, ``READS`` reads with their media writes' worth of
energy, the longest acknowledge latency, ``RECORD_WAIT``, the record and 8
cycles of power-down. ``pdc_energy_ledger`` fills the buffer to its capacity
of 64 lines with the media taking a line every other cycle, and it also
reads ``STATUS`` 40 times under traffic and requires that the block never
reports itself protected with a usage above the capacity.

Results
-------

On the controller's RTL before the repairs recorded below, every controller
test and unit test then in the suite was run on the default build and the
builds with ``DEPTH`` 64 and 256, in the simulator with ``make pdc-test``
and in Verilator with ``make pdc-test SIM=verilator``. All 111 runs passed
in each simulator. The random test was swept with ``make pdc-regress`` in
the simulator: seeds 1 to 50 of the default build and 1 to 20 of the build
with ``DEPTH`` 256 passed, and of seeds 1 to 20 of the build with ``DEPTH``
64 seed 13 failed on a fault of the model. Write 186 to line 10013 had an
error acknowledge in cycle 618, and the controller was reset a few cycles
later with its retry decided and not yet issued. The model dropped the retry
at the reset but kept the write marked as waiting for it, so it failed the
first later write to the line, in cycle 1728, for passing that retry. A
reset loses every write the controller holds, and the model was changed to
clear the mark at a reset. The seed was kept as a test of a reset with a
retry pending, which now runs seed 105 (see Random mixed events). With the
fixed model seed 13 passed in both simulators, as did ``pdc_random``,
``pdc_random_d64`` and ``pdc_random_d256``, and seeds 1 to 20 of the build
with ``DEPTH`` 64 passed
(``make pdc-regress PDC_REGRESS_DEPTH=64 PDC_REGRESS_SEEDS=20``). The sweep
was not run in Verilator.

On the RTL with the drain's retry reserve repaired, the random test was
swept in the simulator with ``make pdc-regress PDC_REGRESS_SEEDS=20`` and
``PDC_REGRESS_DEPTH`` 64, 128 and 256. Seed 2 of the build with ``DEPTH`` 64
failed on the register block's assertion ``loss_latency_a``, which took
every loss to follow an acknowledge, at a loss by the spent reserve. Seed 10
of the build with ``DEPTH`` 256 failed on a fault of the model. Write 153
failed in cycle 535 and was superseded by write 154 to the same line,
already issued, which was lost by its error acknowledge in cycle 542. The
model settled that loss in cycle 545 and gave write 153 the same cycle, so
it rejected the ``STATUS_OK`` of a flush accepted in cycle 545. By *Drain
and write outcomes* in *Persistence-domain controller interface* both losses
are decided in cycle 542, and a flush accepted after a loss is not failed by
it. The model was changed to give a superseded write the later of its own
failing acknowledge and its successor's outcome, and the seed was kept as a
test, which now runs seed 794 (see Random mixed events). With the fixed
model the three sweeps were run
again, and only seed 2 of the build with ``DEPTH`` 64 failed, on the same
assertion. The sweeps were not run in Verilator.

``pdc_log_clear_by_decision`` was also run once on the RTL from before the
repair of the clear, with that version's register block in a copy of
``rtl/`` (``make test TESTS_ONLY=pdc_log_clear_by_decision RTL_DIR=<copy>``).
It failed 8 of its 24 rounds. For L - c of -3, -2, -1 and 0 the log held
the error after the clear, kind 0 with the write's line for a write loss
(error in cycle 189 and clear in cycle 192 for -3) and kind 1 with the read's
line for a read error. For -5, -4 and every L after c the log was right. On
the repaired RTL every round passes, in the simulator and in Verilator. The
run on the earlier RTL was made in the simulator only.

The twelve tests from ``pdc_pf_retry_waiting`` to ``pdc_pf_capacity_count``
and from ``pdc_flush_outstanding_limit`` to ``pdc_drain_past_waiting_miss``
in the list above were written for faults seen at the ports. Each was run in
the simulator on that RTL and failed as below. The six port tests, from
``pdc_flush_outstanding_limit`` on, also failed there in Verilator.

.. list-table::
   :header-rows: 1

   * - test
     - expected
     - seen
   * - ``pdc_pf_retry_waiting``
     - with ``PF_RETRIES`` 0, a retry waiting at the start of the sequence
       is lost and counted in the record's lines failed
     - the retry issued, and the record's counts did not match
   * - ``pdc_pf_record_after_loss``
     - the record offered at most 4 cycles after the last drain acknowledge
     - 5 cycles after a losing acknowledge
   * - ``pdc_pf_abort_after_drain``
     - a durable acknowledge 2 cycles before a deadline abort gives
       ``RECORD_CLEAN`` with the write counted written
     - ``RECORD_DEADLINE``
   * - ``pdc_pf_counters_record``
     - ``CNT_PF_DRAINED`` equal to the record's lines written
     - 1 against 0 lines written, for an acknowledge 1 cycle before the abort
   * - ``pdc_pf_commit_wait``
     - ``commit_ready_o`` high for ``COMMIT_WAIT`` cycles of the stop step
     - 2 cycles for ``COMMIT_WAIT`` 1, and one cycle too many for the other
       values
   * - ``pdc_pf_capacity_count``
     - with ``CAPACITY`` 0, no write first offered in the sequence taken
       before the first acknowledge
     - 2 taken
   * - ``pdc_flush_outstanding_limit``
     - at most ``FLUSHES`` (16) flushes accepted with no response taken, then
       one for each response taken
     - 18 accepted, and 19 and 20 after one and two responses
   * - ``pdc_flush_free_any_entry``
     - a flush offered with 1 of 16 entries in use accepted at once
     - not accepted within 100 cycles, the request port stalled
   * - ``pdc_log_first_by_decision``
     - for d of 0, the log holds kind 0 (write lost) and the lost write's line
     - kind 1 (read error) and the read's line, and likewise for d of 1 and 2
   * - ``pdc_media_errors_record``
     - ``CNT_MEDIA_ERRORS`` 1 after the record's error acknowledge
     - 0
   * - ``pdc_retries_counted_at_issue``
     - ``CNT_RETRIES`` 0 for a retry waiting behind ``mc_ready_i`` low, and 0
       for a retry stopped by an abort
     - 1 in each, with no retry taken on the port
   * - ``pdc_drain_past_waiting_miss``
     - commit to ``mc_valid_o`` within the specification's limit of 4 cycles,
       and all 24 released writes taken before read data frees room at the
       media
     - 358 cycles, and 0 of 24 taken, also with ``COMMAND.PF_START``

The controller was then repaired. The flush queue is a pool, the error log
is ordered by the deciding cycle and drops an error decided at or before a
clear, ``CNT_MEDIA_ERRORS`` counts the record's error acknowledge and
``CNT_RETRIES`` a retry taken on the port, and the stop step lasts
``COMMIT_WAIT`` cycles. The drain counts the retries waiting or offered at
the start of a sequence against ``PF_RETRIES`` and a line from its first
offer in the sequence, and parks a read miss that has no room at the media.
A loss leaves the usage and enters the record's counts in the cycle a
durable outcome would, so the drain step ends in the cycle its last outcome
shows, and the record's counts and the power-fail counters come from one
registered set. On the repaired RTL every controller test passes: the 100
runs of ``make pdc-test`` in the simulator and in Verilator (``make pdc-test
SIM=verilator``), and the 38 runs of the buffer, drain and read unit
testbenches, the drain's directed cases among them, in each simulator. Seeds
1 to 20 of the random test passed at ``DEPTH`` 64, 128 and 256 in the
simulator (``make pdc-regress PDC_REGRESS_SEEDS=20`` with each
``PDC_REGRESS_DEPTH``), and at ``DEPTH`` 128 in Verilator. In ``.ci/run``
on this RTL every controller run passed in both simulators, the
controller's 30 mutant rows gave 28 killed and 2 proved equivalent, and its
RTL files reached 97.7% of lines and 93.5% of branches.

The tests from ``pdc_pf_record_ack_stop_end_durable`` to
``pdc_pf_abort_waiting_retry`` and the two record tests after them were
written next, for faults of the record's latency and of the drain after an
abort. Each was run on the RTL of that time, in the simulator and in
Verilator, and failed as below. Cycle d is the first cycle of the drain step
and A the abort cycle. The cases of ``pdc_pf_record_ack_*`` with the
acknowledge in d + 1, of ``pdc_pf_abort_held_ready_before`` and
``pdc_pf_abort_held_ready_late``, and the rounds of the other tests not named
below passed on that RTL too.

.. list-table::
   :header-rows: 1

   * - test
     - expected
     - seen
   * - ``pdc_pf_record_ack_stop_end_*``, ``pdc_pf_record_ack_drain_first_*``,
       durable and lost
     - the record first offered by d + 4 after an acknowledge in d - 1 or d
     - d + 5
   * - ``pdc_pf_abort_held_ready_at``, ``pdc_pf_abort_held_ready_after``
     - no write first offered after A + 1
     - a write first offered in A + 2
   * - ``pdc_pf_abort_waiting_retry``, three of six rounds
     - no retry first offered after A + 1
     - a retry first offered in A + 2
   * - ``pdc_pf_record_before_waiting_miss``, ``mc_ready_i`` from d + 2
     - the record first offered by d + 4, ahead of a read miss loaded in
       d + 2 without room at the media
     - d + 5
   * - ``pdc_pf_record_after_spent_reserve``, failing acknowledges from
       s - 1 to d and to d + 1
     - the record first offered at most 4 cycles after the last drain
       acknowledge
     - 5 cycles after it

With the invariant monitor's record and abort checks added, 9 runs of
``make pdc-test`` on that RTL failed the record's limit after an
acknowledge at or before d, among them ``pdc_pf_software``,
``pdc_pf_retry`` and ``pdc_random`` seed 2.

The controller was then repaired again. The drain step ends from its third
cycle, the drain loads nothing while the halt is high, the record takes the
command register at once from a read miss that has not been offered, and a
spent retry reserve is decided also in a cycle that decides a failed
acknowledge. The record and abort tests above pass in both simulators on the
repaired RTL. Seed 19 of the default build and seed 5 of the build with
``DEPTH`` 256 then failed on a fault of the model, which held a lost write
open while the port stalled, or until the end of the third cycle after its
acknowledge, and so took a line first offered past ``CAPACITY`` just after
the loss for one offered before the earlier write had its outcome. The model
now judges the wait at a line's first offer and settles there a loss whose
only possible successor is that line or one behind it, and both seeds are
kept as tests.

On the RTL of the record and abort repairs every controller test passed: the 115 runs of ``make
pdc-test`` in the simulator and in Verilator, the buffer, drain and read
unit testbenches with the drain's directed cases in each simulator, and
seeds 1 to 20 of the random test at ``DEPTH`` 64, 128 and 256 in the
simulator. The sweeps were not run in Verilator. In ``.ci/run`` on this RTL
every controller run passed in both simulators, the controller's 30 mutant
rows gave 28 killed and 2 proved equivalent, and its RTL files reached 97.6%
of lines and 92.1% of branches, against 93.5% before, with 1,330 more
branch points counted. Which changes added them was not broken down.

With ``pdc_reset_known`` added and ``pslverr_o`` joined to the check of
known outputs after reset, the 117 runs of ``make pdc-test`` passed in the
simulator, and ``pdc_reset_known`` passed on both seeds in Verilator (``make
test TESTS_ONLY=pdc_reset_known SIM=verilator``), where the flops start from
random values instead of unknown ones. The other tests were not rerun in
Verilator.

``pdc_pf_filter_raised`` and ``pdc_pf_record_addr_write`` were written
for the rules on a ``PF_FILTER`` raised after the start has armed and on the
record's line, and both failed on the RTL before the power-fail unit kept its
armed state and captured the record's line, as below. Both pass on the
mended RTL in the simulator and in Verilator (``make test``). The rounds not
named below passed before the mends too, the hold-up round and the rounds
with a write in s - 1, before ``COMMAND.PF_START`` or while the record waits
on the stalled port among them.

.. list-table::
   :header-rows: 1

   * - test
     - expected
     - seen before the mends
   * - ``pdc_pf_filter_raised``, ``PF_FILTER`` 100 and 255 written before
       the low run reached them
     - the stop step from 2 to 4 cycles plus ``PF_FILTER`` after the cycle
       in which ``pf_i`` rose (cycle 291 to 293 for a rise in cycle 189 and
       100)
     - no sequence, also when waited for 3,000 cycles more
   * - ``pdc_pf_record_addr_write``, ``RECORD_ADDR_LO`` or ``_HI`` written
       in s, or 2 cycles after ``COMMAND.PF_START``, or in the drain step
     - the record at the line in use in s (``0x3FFF00`` after a write of
       ``0x3FFE00`` in s)
     - the record at the line written last (``0x3FFE00``)
   * - ``pdc_pf_record_addr_write``, failed record after writes in the drain
       step or the record step
     - ``ERR_ADDR_LO`` and ``ERR_ADDR_HI`` the line in use in s
     - the line written last

The random test with ``+abort_mix`` was then swept in the simulator on
seeds 1 to 30 at each depth, with ``make pdc-regress PDC_REGRESS_SEEDS=30
PDC_REGRESS_DEPTH=<depth> 'pdc_random_sweep_d<depth>.args=+test=random
+abort_mix'``. The first sweeps found three faults of the testbench and one
of the controller. The model formed the record of an abort without the
losses it had not yet settled, which had been decided by earlier
acknowledges (seed 16 at ``DEPTH`` 64, writes lost in cycles 4369 and 4379
before a hold-up low abort in cycle 4385), and without the second candidate
where the drain's last acknowledge came in the abort cycle and another in
the cycle before (seed 22 at ``DEPTH`` 128, acknowledges in cycles 2412 and
2413, both left unwritten by the controller). The invariant monitor did not
release the waiting writes when ``CTRL.AUTO_COMMIT`` was set, as *Commit and
discard* requires, and so failed a protected flush behind one of them (seed
24 at ``DEPTH`` 64 and 256, flush completed in cycle 2698). The test waited
after an abort for a flush that the protected rule had allowed for three
cycles only and whose writes the abort left unwritten (seed 16 at ``DEPTH``
256). Each was fixed in the testbench. The model had also accepted a record
one cycle after the abort, which the interface does not allow, and that
allowance was removed, which showed the controller's fault below. On that
testbench the sweep gave:

.. list-table::
   :header-rows: 1

   * - ``DEPTH``
     - seeds
     - passed
     - failed
   * - 64
     - 1 to 30
     - 25
     - 5 (5, 15, 18, 25, 26)
   * - 128
     - 1 to 30
     - 25
     - 5 (4, 17, 18, 25, 30)
   * - 256
     - 1 to 30
     - 25
     - 5 (5, 15, 18, 22, 25)

The 90 runs made 282 power failures: 73 with no abort, 117 with a deadline
(63 landing in the stop step, 19 in the drain step and 35 after the drain
had ended) and 92 with hold-up low (38, 25 and 29). The monitor watched 159
aborts up to the record. In 5 sequences an abort came before the retries
past ``PF_RETRIES`` were lost, and the controller left them unwritten, as
the model predicts. Every one of the 15 failures is the same case, an abort
in the stop step with an acknowledge in the next cycle:

.. list-table::
   :header-rows: 1

   * - case
     - example
     - expected
     - seen
   * - After a deadline or hold-up low abort in the stop step in cycle A,
       the record counts an acknowledge of cycle A + 1 as written or
       failed. *Persistence-domain controller interface*, Power failure and
       Shutdown record, ends the step at once, lets only acknowledges of A - 1
       and A go either way, and counts a write not acknowledged when the
       record is formed as left unwritten. After an abort in the drain step
       the controller leaves such acknowledges unwritten (19 cases seen).
     - ``pdc_random_abort_seed4_d128``: sequence from cycle 1325, filtered
       ``holdup_low_i`` in cycle 1341, ``commit_ready_o`` low from cycle 1342,
       a durable acknowledge in cycle 1342, the record taken in cycle 1346
     - ``RECORD_HOLDUP_LOW``, 13 written, 0 failed, 0 dropped, 19 unwritten
     - 14 written and 18 unwritten

The controller was then mended so that no acknowledge after the abort
cycle reaches the written or failed lines, also after an abort in the stop
step. It now leaves the acknowledges of A - 1 and A unwritten, which the
interface allows, but the model rejected it on
``pdc_random_abort_seed4_d128``: sequence from cycle 1325, hold-up low abort
in cycle 1341 in the stop step, durable acknowledges in cycles 1339, 1340,
1341 and later, and a record of 11 written and 21 unwritten. The model had
taken its candidates for A - 1 from its predictions of earlier cycles, which
left out the abort's own drop and any other acknowledge of those cycles, so
none of them was 11 written and 21 unwritten. The model now forms every
candidate from the counts at the record as described under Reference
model, and the record is one of its four.

On the mended controller and model, ``make test`` ran the four abort tests
in the simulator and in Verilator (``SIM=verilator BUILD=build/vtest``), and
all eight runs pass in both. ``make pdc-regress PDC_REGRESS_SEEDS=30
PDC_REGRESS_DEPTH=<depth> 'pdc_random_sweep_d<depth>.args=+test=random
+abort_mix'`` gave:

.. list-table::
   :header-rows: 1

   * - run in
     - ``DEPTH``
     - seeds
     - passed
     - failed
   * - simulator
     - 64
     - 1 to 30
     - 30
     - 0
   * - simulator
     - 128
     - 1 to 30
     - 30
     - 0
   * - simulator
     - 256
     - 1 to 30
     - 30
     - 0
   * - Verilator
     - 128
     - 1 to 10
     - 10
     - 0

The runs in the simulator took 282 shutdown records, 149 of them with a
deadline or hold-up low status, and those in Verilator 26, 15 with such a
status. The sweeps at
``DEPTH`` 64 and 256 were not run in Verilator.

On the final RTL and testbench the kept seeds were checked again, as
*Random mixed events* describes, in the simulator only. Seeds 1 to 500 of
the random test at ``DEPTH`` 64 were also swept on the real model (``make
pdc-regress PDC_REGRESS_SEEDS=500 PDC_REGRESS_DEPTH=64``), and all passed
but seeds 283 and 382, which failed the invariant monitor's missed release
of waiting writes when ``CTRL.AUTO_COMMIT`` is set. At ``DEPTH`` 256 only seeds 283, 382, 561, 646, 715, 794 and 841
were run on the real model: seed 794 passed and the others failed the
monitor. Once the monitor was mended, those seven seeds and seeds 283 and 382
at ``DEPTH`` 64 passed (``make pdc-regress`` with ``PDC_REGRESS_FIRST`` set to
each seed and ``PDC_REGRESS_SEEDS=1``). The four kept tests pass on the real model in the simulator and in
Verilator (``make test SIM=verilator`` with the four in ``TESTS_ONLY``).
``pdc_retry_limit_write`` was added after that and run with ``make test
TESTS_ONLY=pdc_retry_limit_write``, with and without ``SIM=verilator``. For
it the model was changed to check a retry against the ``RETRY_LIMIT`` that
its failing acknowledge was held to, where it had used the value in effect
when the media took the retry, and so failed a retry decided just before a
write lowered the limit. The test passes in the simulator, with all six
acknowledges in their intended cycles and the outcomes of the rule. In
Verilator the controller's assertion ``counter_never_falls_a`` fails for
``CNT_WRITES_LOST`` in cycle 68, after the access phase in cycle 67 of the
second case's clear of the counter from 1, and the run stops there with the
first case passed, and the test was listed as known failing. Variants of the test
that were run in Verilator and not kept showed the same assertion failing
for ``CNT_RETRIES`` cleared from 1 and none for ``CNT_MEDIA_ERRORS`` cleared
from 2, and one that read both counters before each case and compared the
differences passed all six cases with the cycles and outcomes of the
simulator's run. ``pdc_counter_clear`` passes in Verilator. The assertion
took the counter's clear by ``$past`` of a signal that follows the APB
inputs, which in Verilator missed the clear of the cycle before. It now keeps
the clear in a register of its own, and ``pdc_retry_limit_write``,
``pdc_counter_clear`` and ``pdc_registers`` pass in both simulators.

The cases below were found by the random test and a budget test on earlier
RTL. Each was fixed in the controller, and the test that showed it passed
after the fix.

.. list-table::
   :header-rows: 1

   * - case
     - example
     - expected
     - seen on the earlier RTL
   * - A write fails with no stall of the command port, and a younger write
       to its line first offered three cycles after the error acknowledge
       supersedes it.
     - ``pdc_random_d64`` seed 3, acknowledge in cycle 3319, younger write
       first offered in cycle 3322, no stall in cycles 3319 to 3321
     - a retry of the failed write before the younger write
     - the younger write, and no retry
   * - A flush accepted after the cycle of a loss is failed by it.
     - ``pdc_random_d256`` seed 2, loss decided in cycle 943, flush accepted
       in cycle 947
     - ``STATUS_OK``
     - ``STATUS_FAILED``
   * - A commit and a loss in the same cycle: a flush waiting on the commit
       completes OK on the protected rule after it.
     - ``pdc_random`` seed 34 of the sweep, loss in cycle 2959, flush
       accepted in cycle 2951
     - ``STATUS_FAILED``
     - ``STATUS_OK`` in cycle 2970
   * - A read accepted after the acknowledge that decides a loss hits the
       lost write.
     - ``pdc_random`` seed 4, loss in cycle 1368, read accepted in cycle 1369
     - ``STATUS_ERROR``
     - ``STATUS_OK`` with the lost write's data
   * - A write lost before the stop step is counted as failed in the record.
     - ``pdc_random`` seed 2, loss in cycle 1139, stop step from cycle 1144
     - status clean, 0 lines failed
     - status media error, 1 line failed
   * - Misses at a media latency of ``READS``.
     - ``pdc_budget_read_rate``
     - one read per cycle, no stall
     - 0.994 per cycle, 3 stalls

On the shipped RTL, ``.ci/run`` from a fresh clone with an empty home folder
passed in 13 minutes 7 seconds: every controller run in both simulators
passed, the three failing runs of the suite being the link's known ones and
the flush proof giving its known counterexample, the controller's 30 mutant rows gave 28 killed and 2 proved
equivalent, and its RTL files reached 97.7% of lines (1,362 of 1,394) and
92.3% of branches (10,274 of 11,126).

Synthesis and layout
--------------------

``make synth SYNTH_BLOCK=pdc`` synthesizes the default build at the slow
corner under ``syn/fer_pdc_synth.sdc``. That file reads the layout's
constraints, ``syn/fer_pdc.sdc``, and adds one false path, from ``rst_ni`` to
the flops' asynchronous pins, because the reset net is not buffered before
placement. The paths from ``rst_ni`` through logic stay timed.

``make pnr SYNTH_BLOCK=pdc`` places and routes that netlist with the settings
of ``syn/fer_pdc_config.mk`` at 3.0 ns, times it at WC and BC on the extracted
parasitics and proves the routed netlist equal to the RTL, outside CI. The
utilization, density, repair margins and clock tree buffers are the link's.
The 21 register-file macros are placed in seven columns of three on the west
side of the core, centred on its height, with their pins toward the logic
and a channel of cells after each column. Sorted by instance name, the data
RAM takes the first columns, the drain's address RAM follows and the read
response RAM takes the last.

Every port but the clock is timed against a virtual clock whose source
latency of 120 ps is a lower bound of the earliest flop arrival in the routed
tree, because the chip's registers at the other end hang on the same tree.
The latency was set before the first layout, below the link's 145 ps, and the
routed trees below put their earliest flop at 168.9 to 190.9 ps. Unlike the
link's, the outputs are captured on the virtual clock too. The read-miss
path from ``md_valid_i`` and ``md_id_i`` to ``mc_valid_o`` runs from port to
port, and with an ideal capture it would lose the latency from its budget.

``rst_ni`` carries the same input delays as the other inputs (900 ps and
100 ps), since its release is synchronous to ``clk_i``. After the tree is
built, the recovery and removal checks at the flops' asynchronous pins are
therefore timed at both corners. The sign-off hook
``syn/fer_pdc_signoff.tcl`` adds their worst slack at each corner to the
link's figures, and a negative one fails the target like any other.

The equivalence job of the controller is the link's, in which every value
must match an x of the reference. On RTL whose read unit and register block
still read past the end of some arrays (seven reads of arrays of
``READS + 20`` entries in ``fer_pdc_read``, one of the counters in
``fer_pdc_csr``), which the reference writes as x, the check of the first
layout ended with no answer after 23 minutes, and the second layout's job
let an x take any value. Those reads are now bounded, and the check of the
shipped layout proved the routed netlist equal with every x to be matched.

Each column is one ``make pnr SYNTH_BLOCK=pdc`` run of the default build,
with the same settings. The first ran on the RTL before the power-fail unit
kept its start armed and captured the record address, the second on the RTL
with those changes and before the abort count, counter assertion and slot
bound changes, and the last on the shipped RTL.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - first
     - second
     - shipped RTL
   * - routed nets, router DRC violations
     - all routed, none
     - 142,816 of 142,816, 0
     - 140,729 of 140,729, 0
     - 145,690 of 145,690, 0
   * - worst setup and hold slack, WC
     - at least 0
     - +653.6 ps, +55.5 ps
     - +591.9 ps, +32.6 ps
     - +658.7 ps, +64.1 ps
   * - worst setup and hold slack, BC
     - at least 0
     - +904.5 ps, +2.1 ps
     - +907.7 ps, -1.0 ps (TNS -1.9 ps)
     - +917.0 ps, -5.6 ps (TNS -5.6 ps)
   * - worst recovery and removal slack of ``rst_ni``, WC
     - at least 0
     - +1200.8 ps, +84.5 ps
     - +1280.6 ps, +99.0 ps
     - +1368.5 ps, +86.7 ps
   * - worst recovery and removal slack of ``rst_ni``, BC
     - at least 0
     - +1602.8 ps, +99.1 ps
     - +1646.8 ps, +102.5 ps
     - +1708.1 ps, +86.2 ps
   * - cells (macros apart), hold buffers
     -
     - 138,671, 31,645
     - 136,586, 28,950
     - 141,533, 33,957
   * - hold buffers behind inputs, toward outputs, between registers
     -
     - 16,767, 10, 14,868
     - 15,279, 8, 13,663
     - 17,380, 70, 16,507
   * - area with the 21 macros
     -
     - 22,972 um2
     - 22,695 um2
     - 23,173 um2
   * - clock at the flops, WC and BC
     -
     - 314.5 to 349.0 ps, 181.4 to 210.8 ps
     - 284.9 to 325.7 ps, 168.9 to 193.7 ps
     - 314.1 to 355.7 ps, 190.9 to 224.0 ps
   * - clock at the macros, WC and BC
     -
     - 226.0 to 344.2 ps, 133.2 to 206.0 ps
     - 206.5 to 313.3 ps, 123.7 to 186.8 ps
     - 259.0 to 350.1 ps, 163.1 to 215.2 ps
   * - routed netlist against the RTL, macros as boxes
     - proved
     - no answer
     - proved, an x free to take any value
     - proved
   * - time of the whole target
     -
     - 28 minutes, 23 of them in the equivalence check
     - 3 minutes
     - 4 minutes

The synthesized netlist of the shipped RTL has 96,478 cells and +231.1 ps
(``make synth SYNTH_BLOCK=pdc``). Under the earlier constraints, with every
port on the ideal clock, the RTL of the first layout gave 96,233 cells and
+164.6 ps, and under the present ones 95,684 cells and +188.8 ps. The virtual
clock moves no path before the tree, since the ideal clock carries the same
latency, but synthesis chose other structures under it.

Every layout left its worst hold slack at BC on paths from the buffer's RAM
write line register, through one inverter, into the write data of a data
RAM macro. The shipped layout misses hold by 5.6 ps on one of them, from
``u_buffer/ram_write_line_q[483]`` to ``wdata_in[35]`` of data RAM column 7,
and the second missed by 1.0 ps on three (bits 548, 573 and 371, into
columns 8 and 5). Such a flop is clocked about 9 to 21 ps before the macro,
which has a hold time of 50 ps, and the uncertainty is 50 ps. The repair
after global routing reported every hold check within its aim of 15 ps, and
the extracted wires of the detailed route took these paths further. No
larger hold margin was tried. The shipped layout also has one hold buffer
whose output slew of 423 ps passes the library's limit of 320 ps, which the
layout report does not check.

More than half of the hold buffers sit behind inputs. An input launches at
no earlier than 220 ps (the latency and the minimum input delay), while the
latest flop at WC is clocked at 326 to 356 ps. In the first two runs the hold repair
after clock tree synthesis stopped at its buffer limit with violations
left, and the repair after global routing took up the rest.

Limits of the testbench
-----------------------

The testbench falls short of the interface in the places below, mostly
where the ports do not show which of two outcomes the controller chose:

* While a capacity computation may run, the model applies the new capacity
  from the cycle after the shadow commit, so a flush completed on the
  protected rule during the computation is not caught.
* A flush that reaches the ports before the model has settled a loss (two
  cycles after its acknowledge) is not checked against that loss.
* In a power failure the model lets two lines more than ``CAPACITY`` go out
  before a line must wait for the outcomes ahead of it. The margin covers
  lines read before the sequence behind a stalled port, but by the
  specification a line counts from its first offer in the sequence, so the
  model would pass a controller that sent up to two lines too many. ``pdc_pf_capacity_count``
  and ``pdc_cex_pf_over_capacity_waits`` check the count exactly.
* A pending retry that the power-fail reserve leaves unissued is taken as
  lost. Which retries the reserve covers is the controller's choice, so the
  model marks the others lost only once the covered ones have been taken on
  the port. It dates their loss to the second cycle of the stop step but does
  not check that the controller decided it then, which
  ``pdc_pf_retry_offered`` checks through ``CNT_WRITES_LOST``.
* A failed write that cannot be retried and whose younger write is first
  offered behind a stalled port may be lost or superseded. The model takes it
  as superseded, and then accepts the failed flushes and read errors that the
  loss would give, but its counters and record follow the supersede. A loss
  still open in this way when the record is formed is counted as failed.
* The model settles such a loss once the port has gone three cycles without
  a stall. A younger write first offered after a later stall could still
  supersede it by the letter of the rule, though the drain could not have
  selected it by the acknowledge. In a power failure the first offer of a
  line past the capacity also settles a loss decided before that cycle when
  the next younger write to the lost write's line is that line or one behind
  it, because such a successor could only be issued after the outcome it
  would decide.
* ``pdc_budget_pf_stop`` takes the filtered ``pf_i`` to rise one cycle
  before the specification's filter rule makes it rise, in the cycle after
  the synchronized input has been high for ``PF_FILTER`` cycles.
  ``pdc_pf_holdup_timing`` follows the rule for ``holdup_low_i``, which
  passes the same synchronizer and filter. The budget test's figure is
  therefore one cycle above the latency by the rule (1 cycle for the 2
  measured), and it would fail a controller that took the two cycles
  allowed.
* The invariant monitor checks read ordering only for reads of lines with
  no write since reset, which cannot hit.
* The record's limit after the last acknowledge is not checked in a
  sequence with no write decided since reset, or with a loss to the retry
  reserve, which is decided without an acknowledge and for which the
  interface gives the end of the drain step but no limit for the record.
  Nor is it checked where the record waits behind a command not taken in the
  cycle before the limit. Each run prints how many records it left out, and
  why.
* ``pdc_random`` without ``+abort_mix`` never aborts a sequence. With it
  the aborts are aimed by an estimate of the drain, so their place varies
  from seed to seed, and a deadline lowered during a sequence is left to
  ``pdc_pf_commit_wait``.
* At an abort the model settles open losses when the record is taken. A
  loss that a younger write offered after the abort turns into a supersede
  is then counted either as failed or as left unwritten. No run has shown
  such a case, so this part of the check has not been seen to work.
* Where the drain's last acknowledge comes in the cycle of a deadline or
  hold-up low or the cycle before, the model does not take it as an abort.
  It accepts the clean or media error record with every acknowledge
  counted, or the trigger's status with the last acknowledges left
  unwritten, taken from its predictions of earlier cycles. It would reject
  the trigger's status with every acknowledge counted, which the interface
  allows.

Line and branch coverage of the controller was taken only from its tests'
runs in Verilator on earlier RTL. The tests were not run from a random
initial state, and only the gate-level runs above use a netlist.
