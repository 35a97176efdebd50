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
  testbench.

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
* at an abort, the record may count an acknowledge of the trigger cycle or
  the one before it either way;
* around a change of ``CTRL.AUTO_COMMIT`` a write accepted within three
  cycles may be released either way, and a media write of it marks it
  released.

While a capacity computation may be running (16 cycles after a shadow
commit) the model allows the protected rule only within the smaller of the
old and new capacity. After a reset of the controller it takes the media's
content as the expected content of every line once ``mc_idle_i`` is high,
because commands issued before the reset may still have landed, and it
drops every retry decided before the reset.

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
  power failure.

The testbench also checks that every output listed for reset is low in
reset, that control outputs are known from the end of reset, and, where a
test says so, register values against the specification. Every run prints
what its checkers compared in lines that begin with ``checks:``, and each
test names the checks it depends on (reads, flushes, media writes, a record,
a miss ordered against a later write, a failed flush, an injected error, a
measurement). A run in which one of them never ran fails. A cycle watchdog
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
       least that one, and every other write must be lost before the port
       frees. The retries taken, ``CNT_WRITES_LOST`` during the stall and
       after, ``CNT_RETRIES``, the record, the error log and the
       ``WRITE_LOST`` cause are compared with that rule and with the model.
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
   * - ``pdc_random``
     - Random mixed events on fixed seeds (below).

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
released and errors on, then a reset. ``pdc_random_seed13_d64`` runs
seed 13 of the build with ``DEPTH`` 64, which resets the controller with a
retry decided and not yet issued, and ``pdc_random_seed10_d256`` runs seed
10 of the build with ``DEPTH`` 256, in which a write is lost through its
superseding successor and a flush is accepted three cycles after the loss.
``make pdc-regress`` runs the same test
over a range of seeds and lists every failing one, for example
``make pdc-regress PDC_REGRESS_FIRST=1 PDC_REGRESS_SEEDS=100
PDC_REGRESS_DEPTH=64``.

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

On the final RTL every controller test and unit test was run on the default
build and the builds with ``DEPTH`` 64 and 256, in the simulator with
``make pdc-test`` and in Verilator with ``make pdc-test SIM=verilator``.
All 111 runs passed in each simulator. The random test was swept with
``make pdc-regress`` in the simulator: seeds 1 to 50 of the default build
and 1 to 20 of the build with ``DEPTH`` 256 passed, and of seeds 1 to 20 of
the build with ``DEPTH`` 64 seed 13 failed on a fault of the model. Write 186
to line 10013 had an error acknowledge in cycle 618, and the controller was
reset a few cycles later with its retry decided and not yet issued. The
model dropped the retry at the reset but kept the write marked as waiting
for it, so it failed the first later write to the line, in cycle 1728, for
passing that retry. A reset loses every write the controller holds, and
the model now clears the mark at a reset. The seed is kept as
``pdc_random_seed13_d64``, now a test of a reset with a retry pending, and
passes in both simulators, as do ``pdc_random``, ``pdc_random_d64`` and
``pdc_random_d256``. With the fixed model seeds 1 to 20 of the build with
``DEPTH`` 64 passed (``make pdc-regress PDC_REGRESS_DEPTH=64
PDC_REGRESS_SEEDS=20``). The sweep was not run in Verilator.

On the RTL with the error log's clear repaired, ``make pdc-test`` ran 100 runs
in the simulator, and 94 passed. ``pdc_pf_retry_waiting``,
``pdc_pf_record_after_loss``, ``pdc_pf_abort_after_drain``,
``pdc_pf_counters_record`` and seed 2 of ``pdc_random_d64`` fail on a fault of
the controller that is being repaired, the first and the last on the register
block's assertion ``loss_latency_a``. ``pdc_pf_retry_offered`` fails as given
below and is listed as known failing. In Verilator (``make pdc-test
SIM=verilator``) 95 of the 100 runs passed, the same ones but seed 2 of
``pdc_random_d64``, which passes there because its random stream differs. The
random test was swept in the simulator with ``make pdc-regress
PDC_REGRESS_SEEDS=20`` and ``PDC_REGRESS_DEPTH`` 64, 128 and 256, and two
seeds failed. Seed 2 of the build with ``DEPTH`` 64 is ``pdc_random_d64`` seed
2. There write 687 fails in cycle 1875, the sequence starts in cycle 1878 with
its retry waiting and a reserve of 0, so the retry is lost, and the assertion
fires in cycle 1882. Seed 10 of the build with ``DEPTH`` 256 failed on a fault
of the model. Write 153 failed in cycle 535 and was superseded by write 154 to
the same line, already issued, which was lost by its error acknowledge in
cycle 542. The model settled that loss in cycle 545 and gave write 153 the
same cycle, so it rejected the ``STATUS_OK`` of a flush accepted in cycle 545.
By *Drain and write outcomes* in *Persistence-domain controller interface*
both losses are decided in cycle 542, and a flush accepted after a loss is not
failed by it. The model now gives a superseded write the later of its own
failing acknowledge and its successor's outcome, and the seed is kept as
``pdc_random_seed10_d256``. With the fixed model the three sweeps were run
again, and only seed 2 of the build with ``DEPTH`` 64 failed. The sweeps were
not run in Verilator.

``pdc_log_clear_by_decision`` was also run once on the RTL from before the
repair of the clear, with that version's register block in a copy of
``rtl/`` (``make test TESTS_ONLY=pdc_log_clear_by_decision RTL_DIR=<copy>``).
It failed 8 of its 24 rounds. For L - c of -3, -2, -1 and 0 the log held
the error after the clear, kind 0 with the write's line for a write loss
(error in cycle 189 and clear in cycle 192 for -3) and kind 1 with the read's
line for a read error. For -5, -4 and every L after c the log was right. On
the repaired RTL every round passes, in the simulator and in Verilator. The
run on the earlier RTL was made in the simulator only.

``pdc_pf_retry_offered`` fails on the RTL of this version in the cases
below.

.. list-table::
   :header-rows: 1

   * - case
     - expected
     - seen
   * - a waiting retry lost to the reserve, in the rounds with ``PF_RETRIES``
       0 or 1 and one or two retries waiting, and with ``PF_RETRIES`` 2 and
       two waiting
     - no assertion fails
     - ``loss_latency_a`` of the register block fails at each such loss, as
       in ``pdc_pf_retry_waiting``
   * - ``PF_RETRIES`` 2, one retry offered and two waiting, the port freed 24
       cycles into the stop step
     - ``CNT_WRITES_LOST`` 1 while the offered retry still waits, because one
       waiting retry is beyond the reserve from the start
     - 0, and the loss follows the second retry taken on the port

In the simulator, in every round the retries taken, their order and the
record agree with the rule and with the model. Verilator stops the run at
the first failed assertion.

The tests from ``pdc_flush_outstanding_limit`` to
``pdc_drain_past_waiting_miss`` in the list above were written for faults
seen at the ports, and each fails on the RTL of this version as below, in
the simulator and in Verilator. Cycles are those of the simulator's run.

.. list-table::
   :header-rows: 1

   * - test
     - case
     - expected
     - seen
   * - ``pdc_flush_outstanding_limit``
     - 16 flushes behind one write completed by the commit, cycle 123
     - at most 16 flushes accepted, then one for each response taken
     - 18 accepted, and 19 and 20 after one and two responses
   * - ``pdc_flush_free_any_entry``
     - one flush waiting, 15 entries free, a flush offered in cycle 164
     - accepted
     - refused until cycle 264 and later, the request port stalled
   * - ``pdc_log_first_by_decision``
     - loss in cycle 314, read error in 314 (d 0), likewise d 1 and 2
     - write lost, line 0x1025D
     - read error, line 0x101F4
   * - ``pdc_media_errors_record``
     - the record's error acknowledge, ``CNT_MEDIA_ERRORS`` checked in cycle
       123
     - 1
     - 0
   * - ``pdc_retries_counted_at_issue``
     - retry held behind ``mc_ready_i`` low since cycle 61, checked in cycle
       102, and error acknowledges in cycle 230 and in the abort cycle 355 of
       two sequences
     - 0 retries counted in each
     - 1 in each, with no retry taken on the port
   * - ``pdc_drain_past_waiting_miss``
     - commit in cycle 115, 32 misses at the media and one waiting
     - first write offered by cycle 119
     - no write offered before the first read data in cycle 472, and the
       same with ``COMMAND.PF_START``

The cases below were found by these tests on earlier RTL, and each was
fixed in the controller. Every test that showed one passes now.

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

Limits of the testbench
-----------------------

The model accepts some behaviour that the interface does not allow, where
the ports do not show which of two outcomes the controller chose:

* While a capacity computation may run, the model applies the new capacity
  from the cycle after the shadow commit, so a flush completed on the
  protected rule during the computation is not caught.
* A flush that reaches the ports before the model has settled a loss (two
  cycles after its acknowledge) is not checked against that loss.
* In a power failure the drain may select up to two lines before the
  sequence behind a stalled port, so the model's check of the one-at-a-time
  drain past the capacity allows two lines more than the capacity. The
  counterexample test of that rule checks it exactly, because nothing is
  selected before its failure.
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
  selected it by the acknowledge.
* ``pdc_budget_pf_stop`` takes the filtered ``pf_i`` one cycle earlier than
  ``pdc_pf_holdup_timing`` takes the filtered ``holdup_low_i``, although both
  pass the same synchronizer and filter. By the reading of the filter that
  ``pdc_pf_holdup_timing`` checks, the measured stop latency is one cycle, and
  the budget test would fail a controller that took the two cycles allowed.
* The invariant monitor checks read ordering only for reads of lines with
  no write since reset, which cannot hit.

The tests were not run with coverage, from a random initial state, or on a
netlist.
