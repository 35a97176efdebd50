Persistence-domain controller proofs and mutants
================================================

Proofs
------

The write buffer, the flush queue and the drain carry properties that are
proved with SymbiYosys by k-induction, so each proof that passes holds for
runs of any length at its size. The properties sit in checker modules in
``formal/`` (``fer_pdc_*_props.sv``) that are bound to the units, so no RTL is
changed. Each job's top (``fer_pdc_*_fv.sv``) drives the unit with free inputs
under the assumptions below and starts in reset. Every property is also
written as a concurrent assertion in a second checker
(``fer_pdc_*_sva.sv``), which the simulator binds in the test
``pdc_formal_props``. Helper assertions in the job tops, which only
strengthen the induction (the environment's own pointers, marks, links and
counts, and the flush queue's flush ages), are proved but not simulated.

The ages of entries and the order of pointers are computed in the checkers
from the pointers' index and wrap bit, by their own functions, so a property
does not rest on the distance functions of the unit it checks. Six entries
take the pointers through a wrap that is not a power of two.

Order and completion of flushes are checked on one flush that the solver
chooses as it is pushed. The checker keeps its tag and barrier, follows its
entry to the response and on until the entry is freed, and judges its
outcome by its own count of the entries before the barrier. Because the
choice is free, the proof covers every flush. In simulation a flush is
chosen at random, and another once the followed one's entry has been
freed.

.. list-table::
   :header-rows: 1

   * - job
     - unit and size
     - properties
   * - ``pdc_buffer``, ``pdc_buffer_d6``
     - ``fer_pdc_intake`` with ``fer_pdc_buffer``, ``DEPTH`` 8 and 6,
       ``READS`` 3, 2-bit addresses
     - At most one valid entry per address carries the youngest flag, and at
       most one the youngest-released flag. The youngest flag is on exactly
       the newest entry of its line that has passed lookup, unless that
       entry is lost, and it is off on every entry that was lost in an
       earlier cycle. The youngest-released flag is only on the newest
       released entry of its line, and always there unless that entry is
       lost. A newer link of a valid entry that is not lost names the next
       younger valid write to the same line, and a settled entry that is not
       lost has a link exactly when it is not youngest. The pointers stay in
       the order head, commit, tail, with at most ``DEPTH`` entries; an entry
       is valid exactly between head and tail and released exactly between
       head and commit. No entry is allocated while it is valid or a hit
       holds it, and the hold count of each entry equals the reads that
       matched it and have not been released, so a hit is never read from a
       reused entry.
   * - ``pdc_flush``
     - ``fer_pdc_flush``, ``DEPTH`` 4, ``FLUSHES`` 3
     - The entries in use number the flushes pushed less the entries freed,
       at most ``FLUSHES``, and every push is owed exactly one response. A
       response is offered only for a completed entry that has not been
       answered. An entry is freed only when the read unit reports its
       response taken, after the flush unit has handed that response over,
       and only once. The followed flush keeps its tag and barrier, its
       response carries its tag, and it keeps its entry from the hand-over
       until the entry is freed. It fails at once when a
       write of its barrier is dropped, or is lost by a loss decided by an
       acknowledge in or after the cycle in which the flush was taken, and
       it fails in no other case. It completes with ``STATUS_OK`` only when
       every write of its barrier has retired or, while protected, has been
       released, and it completes in the cycle after that rule holds with no
       loss or drop in progress. Once complete, its response is taken within
       ``FLUSHES`` cycles in which ``flush_rsp_ready_i`` is high.
   * - ``pdc_drain``, ``pdc_drain_d6``
     - ``fer_pdc_drain``, ``DEPTH`` 4 and 6, ``READS`` 2
     - The issue pointer stays between head and commit, and an entry is
       issued exactly when it lies between head and the issue pointer, except
       for entries never sent after a halt (see the cases below). Only
       released entries are issued. No unreleased entry is issued or sent,
       and none at or beyond the mark of the oldest waiting read miss.
       Entries go out to the media for the first time in entry order. Each
       line is at most once in the read, the skid buffer and the command
       register. A line there carries the retry flag exactly when its entry
       was sent before, and no new line stands ahead of a retry except one
       already in the command register. A command's address is that of the
       entry its id names. No write is sent while it is in flight, and an
       acknowledge is taken only for a write in flight. Every issued write
       that is neither durable, lost nor superseded is in exactly one place
       (pipeline, media or waiting for its retry), unless a halt dropped it,
       and a finished one is in none. Durable and lost exclude each other,
       and only sent entries have an outcome. An entry counts as offered
       exactly when it has been sent or sits in the command register. Nothing
       is read as a new line or loaded in the cycle that decides a failed
       acknowledge, and nothing is loaded from the drain while the halt is
       high. While a write waits for its retry or its retry is in the
       pipeline, the next younger write to its line has not been offered, so
       a retry never overtakes it. The successor of a superseded entry is an
       offered, younger entry that is not itself superseded, and its flag of
       a successor waiting for a retry is exact. A read miss is first offered
       only when ``miss_room_i`` is high, and only reads, and a write taken
       back at the start of a sequence, wait unoffered in the command
       register. Nothing is read or loaded before ``mc_idle_i`` is seen. A
       sequence sends at most ``PF_RETRIES`` retries, or one if a retry was
       already offered at its start, no retry is loaded once the retries sent
       and the one in the command register reach the reserve, and none waits
       after the reserve is spent. The held losses of a spent reserve are
       set in exactly the cycles that follow a spend. In a sequence a new line past the capacity
       is loaded only when every line offered before it has finished. While
       the drain holds a read miss taken from the read unit and not yet
       offered, its mark lies between the issue pointer and tail, and no new
       line at or beyond it is read, held in the pipeline or sent.

Each proof assumes only what the neighbouring units guarantee:

.. list-table::
   :header-rows: 1

   * - job
     - assumptions
   * - ``pdc_buffer``
     - The request port carries no reserved operation. The read unit keeps
       at most ``READS`` reads in flight and requests the data of its hits in
       order. The drain reads only released entries, finishes at least every
       lost entry, and loses only released entries, which stay lost until
       they retire. A power-fail drop comes only with the request and commit
       ports closed and no write in lookup.
   * - ``pdc_flush``
     - The buffer's pointers move as in ``pdc_buffer``: one allocation and
       one retirement a cycle at most, a commit up to the tail, a drop back
       to the commit pointer. Any cycle can carry a failing acknowledge,
       which raises ``loss_pending_i`` in its own cycle. If it decides a
       loss, the flag stays high for two more cycles and the loss is reported
       in the third, so losses can overlap. A loss names a released entry,
       which cannot retire before the cycle of its report. The read unit
       holds up to two flush responses, in its stage and response
       registers, and reports them taken in the order it took them, in any
       later cycle.
   * - ``pdc_drain``
     - The buffer's pointers move as above. A newer link is set once, at the
       allocation of a younger entry and only on an entry without one, and is
       cleared when either end leaves the buffer. Acknowledges name a write
       in flight or the record. A read miss waits from the third cycle after
       its accept, with the tail of its accept cycle as its mark and no write
       accepted beside it, at most two misses wait, and a drop pulls marks
       back to the new tail. The media's room for reads (``miss_room_i``) and
       the capacity are free. A power-fail sequence, once started, stays and
       keeps its ``PF_RETRIES``, and the halt comes only in a sequence and,
       once raised, stays.

``make formal`` runs these jobs with the link's. A job listed in the known
failures is excused only by a counterexample. The induction depth is 4, and
11 for ``pdc_flush``, whose base case must reach the ten-cycle case below.
The times were measured by ``make formal`` on two cores, and that of
``pdc_flush`` by its job run alone.

.. list-table::
   :header-rows: 1

   * - job
     - result
     - time
   * - ``pdc_buffer``
     - proved
     - 25 s
   * - ``pdc_buffer_d6``
     - proved
     - 10 s
   * - ``pdc_drain``
     - proved
     - 8 s
   * - ``pdc_drain_d6``
     - proved
     - 14 s
   * - ``pdc_flush``
     - counterexample in 10 cycles (known failing)
     - 11 s

The shipped depths of 64 to 256 entries are not proved. The pointer, flag and
link logic is the same at every size, and the sizes above include one that is
not a power of two. The read unit, the energy unit, the power-fail sequencer
and the registers carry no proof. The drain's proof leaves out the media's
read data and the shutdown record's contents, and the buffer's proof leaves
out the line data, which the unit and top-level tests check against their
models.

The test ``pdc_formal_props`` runs the concurrent copies in the whole
controller (``DEPTH`` 64, ``READS`` 8, ``FLUSHES`` 4) for about 26,000 cycles
on three seeds: random requests on 12 lines, commits and discards, a media
model that answers each command once after 2 to 24 cycles with a write error
one time in 12 and a read error one time in 16, random back-pressure on the
media and response ports, a capacity of eight lines, a reset in mid-traffic
and a power failure to the end of the record. It passes only when no
assertion failed and at least 50 followed flushes, 500 first sends and 200
writes over an older write of their line were seen.

Cases found by the proofs
-------------------------

.. list-table::
   :header-rows: 1

   * - property
     - trace
     - case
   * - ``flags_only_in_use`` (``pdc_flush``)
     - 6 cycles
     - A flush slot kept its done and sent flags after it left the queue. The
       flush unit clears them when the entry is freed.
   * - ``failed_at_once_when_write_dropped_or_lost`` (``pdc_flush``)
     - 9 cycles
     - The first failing acknowledge of a write opens a loss window that ends
       in a retry. A flush taken in the cycle after that window, or during
       it, is marked exempt, and the mark is cleared only by the next
       reported loss. The retry fails and the write is lost, decided by an
       acknowledge after the flush, but the flush is not failed and later
       completes with ``STATUS_OK``. The flush queue ages each flush and fails
       it for a loss reported three or more cycles after it was taken, which
       is a loss decided in or after its cycle, and the job does not find
       this case.
   * - ``failed_only_when_write_dropped_or_lost`` (``pdc_flush``)
     - 10 cycles
     - Head passes a waiting flush's barrier while failing acknowledges and
       drops keep its completion back for ``DEPTH`` retirements. The barrier
       then lies ``DEPTH`` entries behind head, the signed distance reads it
       as ahead, and the next drop fails the flush although every write of
       its barrier has retired. Without a drop the flush waits until head
       comes round again, which ``completes_when_due`` found with a
       10-cycle trace on the RTL that had the case above. A run of the job
       with an added assumption that keeps head less than ``DEPTH`` entries
       past the followed flush's barrier while it waits proved every flush
       property. That assumption is not part of the job. Open, listed in
       the known failures.
   * - ``issued_exactly_below_issue_pointer`` (``pdc_drain``)
     - 8 cycles
     - A failed acknowledge is decided as a retry in the cycle in which the
       halt rises. The rewind takes back the line in the skid buffer and
       moves the issue pointer back by one, but the line arriving from the
       data RAM, which the halt drops, stays issued. That entry then lies
       beyond the issue pointer, and the skid's entry lies before it without
       being issued. The drain reads nothing after a halt until reset, so no
       command is affected. The property allows the mismatch after a halt
       for entries that were never sent. The trace came from the
       induction step and was confirmed from reset by a bounded run of the
       job's properties. Open.

Mutants
-------

The controller has its own table of 30 one-line faults,
``dv/mutants/pdc_table.tsv``, drawn by ``dv/mutants/draw`` across the eight
units, half on control lines, each with the test that should catch it. Its
rows are 1 to 7, 9, 10, 12 and 14 to 33. ``make mutants`` runs them as
``pdc-<row>`` beside the link's rows, and ``make mutants MUTANTS_ONLY=pdc``
runs them alone. A row runs only when its unit is listed in
``dv/mutants/enabled_units.txt``. At most two rows of each table may be
waived as equivalent, each in its own list with a reason and an eqy job in
``dv/mutants/equivalent``.

.. list-table::
   :header-rows: 1

   * - rows
     - unit
     - result
   * - 2
     - buffer
     - proved equivalent at the ports by eqy (waived, see below)
   * - 3, 5, 6, 10, 12, 21, 22, 23, 25, 26
     - buffer
     - killed by ``pdc_buffer_128``
   * - 7, 19, 28, 32
     - drain
     - killed by ``pdc_drain``
   * - 31
     - drain
     - killed by ``pdc_random``
   * - 33
     - drain
     - proved equivalent at the ports by eqy (waived, see below)
   * - 30
     - read
     - killed by ``pdc_read``
   * - 4, 24
     - energy
     - killed by ``pdc_energy_ledger``
   * - 18
     - energy
     - killed by ``pdc_budget_exact``
   * - 9, 14
     - registers
     - killed by ``pdc_registers``
   * - 15
     - registers
     - killed by ``pdc_counter_clear``
   * - 20
     - registers
     - killed by ``pdc_irq_clear``
   * - 17
     - flush
     - killed by ``pdc_random``
   * - 27
     - intake
     - killed by ``pdc_random``
   * - 1
     - power fail
     - killed by ``pdc_pf_unreleased``
   * - 29
     - power fail
     - killed by ``pdc_pf_abort_stop``
   * - 16
     - power fail
     - killed by ``pdc_pf_holdup_timing``

The table was committed before the first run. All 30 rows of the first draw
were then run with every unit enabled for the run (``make mutants
MUTANTS_ONLY=pdc MUTANT_UNITS=<list of all eight>``). Rows 15, 16, 18, 20
and 29 survived the tests first named for them (``pdc_registers``,
``pdc_pf_holdup_low`` and ``pdc_p15_budget_short``). The tests
``pdc_counter_clear``, ``pdc_irq_clear``, ``pdc_budget_exact`` and
``pdc_pf_abort_stop`` were added for them, and all but row 16 were killed.
Row 16 then survived ``pdc_pf_abort_stop`` too. Rows 17 and 27 are killed by
``pdc_random``, whose four seeds pass without a fault. Rows 3, 23 and 26 fall
in the buffer's own assertion scan and are killed by those assertions.

Row 2 changes the wrap of ``scan_q``, which only picks the entry that the
buffer's assertions check in each cycle and drives no port. Its job
``dv/mutants/equivalent/pdc-2.eqy`` compiles the assertion macros out, keeps
the scan register, and proves the ports unchanged at ``DEPTH`` 8, in about
five minutes. The check it narrows is made over every entry by the proofs
``pdc_buffer`` and ``pdc_buffer_d6``.

Row 16 makes the filtered ``holdup_low_i`` rise one cycle late, so the
abort comes a cycle later. ``pdc_pf_holdup_timing`` checks the cycle in
which ``commit_ready_o`` falls at a hold-up low abort in the stop step, at
four filter lengths, and kills the row at each of them
(``make build/mutants/pdc-16/result`` with the power-fail unit listed).
Rows 1 and 29 were run again in the same way and are still killed.

Rows 8, 11 and 13 of the first draw left the table when the drain lines they
changed were gone, and rows 31 to 33 were drawn on the drain in their place.
On the present RTL ``make mutants MUTANTS_ONLY=pdc`` killed 28 rows, proved
row 2 equivalent, and row 33 survived ``pdc_random``. Row 33 sets the issued
flag of an entry at its retirement. The drain's decisions read the offered
flags, and the issued flags feed only its assertion that every offered
entry was issued, which a flag set at retirement cannot break. Its job
``dv/mutants/equivalent/pdc-33.eqy`` compiles the assertion macros out and
proves the drain's ports unchanged at ``DEPTH`` 8, and the row is waived as
the second of the two allowed.

``dv/mutants/enabled_units.txt`` lists all eight units of the controller, so
``make mutants`` runs every row of the table.
