Persistence-domain controller microarchitecture
===============================================

The controller is a circular write buffer with a three-stage intake in front
of it, a drain and a read unit that share the media command port behind it,
and a flush queue, an energy unit and a power-fail sequencer beside it. The
per-entry state that every request must see in one cycle (valid, address,
newest flags, links, outcome) lives in flops. Line data lives in RAMs behind
``fer_ram_1r1w``, and the power-fail inputs pass ``fer_sync``.

.. code-block:: text

   req ----> fer_pdc_intake ----> fer_pdc_buffer ----> fer_pdc_drain ----> mc
   commit -----------------------^   |      |  data ram      ^   <---- ma
                                     |      +--> fer_pdc_read (misses)
                                     |           fer_pdc_read <------- md
                                     |           fer_pdc_read -------> rsp
                                     +---------> fer_pdc_flush --> fer_pdc_read
             fer_pdc_energy (capacity, usage, protection)
             fer_pdc_pfail (pf_i, holdup_low_i, steps, record) --> fer_pdc_drain
             fer_pdc_csr (apb4, counters, error log, interrupt)

Enums, structs and widths live in ``fer_pdc_pkg``, and the top level is
``fer_pdc``.

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - job
   * - intake
     - ``fer_pdc_intake``
     - admission, decode, entry allocation, response slot and flush queue
       allocation, barrier capture, the lookup and index stages' registers
   * - buffer
     - ``fer_pdc_buffer``
     - entry flops, head, commit and tail pointers, address match, newest
       flags and links, commit and discard, hit holds, retirement, the
       data RAM and its read port
   * - drain
     - ``fer_pdc_drain``
     - issue pointer, in-order issue, retries, superseding and successors,
       entry outcomes, media command arbitration, media ids, the wait for
       ``mc_idle_i``
   * - read
     - ``fer_pdc_read``
     - response slots, hit queue, miss queue and marks, response RAM,
       completion queue, response port, release of flush queue entries
   * - flush
     - ``fer_pdc_flush``
     - flush queue entries, completion and failure rules, response offer
   * - energy
     - ``fer_pdc_energy``
     - energy settings in effect, capacity computation, protection, over
       capacity
   * - power fail
     - ``fer_pdc_pfail``
     - synchronizers, filters, steps, deadline, shutdown record and its CRC
   * - registers
     - ``fer_pdc_csr``
     - APB4 registers, shadow copies, counters, error log, interrupt

Intake pipeline
---------------

A request passes three stages. In the accept stage (cycle t) ``req_ready_o``
is the space flag of the offered operation, formed from registers and masked
by the power fail stop and an offered discard. A write takes the tail entry,
which is marked valid, unreleased and with its address at the edge, and its
line goes to the data RAM. A read takes a free response slot, and a flush
takes a flush queue entry with the tail as barrier. Every request carries the
tail of its accept cycle as its mark.

In the lookup stage (t + 1) the address is compared with every valid entry
whose youngest flag is set, so at most one entry matches. A write clears the
youngest flag of the match, sets its own and writes its own index into the
match's newer link, all at the end of the stage. A read registers the
one-hot match vector and sets the hit hold of the matched entry at the same
edge, so that a discard or retirement in that cycle cannot free the entry for
reuse before the data is read.

In the index stage (t + 2) a read converts the one-hot vector to an index. A
hit goes to the hit queue, and a miss goes to the miss queue with its mark.
The compare and the conversion are in separate stages to keep the DEPTH-wide
compare out of the encoder's path. A hit can read the data RAM in its index
stage. The line of a write accepted in t is written at the end of t + 1, and
a hit on it reads the RAM in t + 3 at the earliest.

A write updates the flags at the end of t + 1 and a read compares at t + 2
at the earliest, so a read sees a write of the cycle before with no bypass.

Newest flags and links
----------------------

Each entry holds two flags. Youngest marks the newest valid entry of its
line, and youngest-released the newest released entry of its line. A commit
copies, for every entry released after it, the youngest flag as it will be at
the end of the cycle, including the update of a write in lookup in the same
cycle. Copying the flag as it was at the start of the cycle would leave the
older entry of the line as youngest-released, and a later discard would make
it the newest again.

A discard clears valid on every entry from the commit pointer to the tail,
copies youngest-released back into youngest for every entry, clears every
newer link that points into the dropped range and moves the tail back to the
commit pointer. It runs only in a quiet intake cycle, so no write lookup
meets it. A loss clears the youngest flag of the lost entry and keeps it
clear until retirement, so that later reads go to the media. Its
youngest-released flag stays, because a discard must still clear its newer
link when that points into the dropped range. Retirement clears valid and
both flags.

The newer link of an entry names the next younger write to its line. The
drain uses it when the entry fails. It is set one cycle after the younger
write is accepted, and the younger write can be selected for issue two cycles
after its accept at the earliest, so the link is always in place when it
matters.

Pointers
--------

The buffer holds head (oldest allocated entry), commit (first unreleased
entry) and tail (next allocation), and the drain holds the issue pointer
(next released entry to select). Each pointer is an index that wraps from
``DEPTH - 1`` to zero and a wrap bit that toggles there, so ``DEPTH`` need not
be a power of two. They stay in the order head, issue, commit, tail. Head
advances by one entry per cycle over an entry that the drain reports as
finished.

Drain
-----

The drain selects the entry at the issue pointer while it is below the
commit pointer and below the oldest waiting miss's mark, reads its line from
the data RAM and loads the command register, with a two-line skid in
between. Entries waiting for a retry are read ahead of new selections,
lowest index first, and nothing new is selected while one waits.

Every acknowledge is decided in the cycle after it, so that an outcome
follows its acknowledge by a fixed two cycles, durable or lost, and a loss
event by three. In a cycle that decides a failed acknowledge no new line is
read and nothing is loaded. A failed entry whose newer link names an entry
already loaded for the port is superseded.
It stores that entry, or that entry's own successor if it is superseded, as
its successor. When an entry becomes durable or lost, or is superseded,
every entry whose successor it is takes the outcome or the new successor in
one parallel compare across the entries. Otherwise the entry is retried
while its count is below ``RETRY_LIMIT`` and, for a failure during a
power-fail sequence, the retries sent in the sequence plus those decided and
not yet sent are below ``PF_RETRIES``, and it is lost when not. A retry
empties the skid and moves the issue pointer back over the new lines in it,
so that it reaches the port ahead of any younger write to its line. The
retry event that ``CNT_RETRIES`` counts marks a retry taken on the command
port, so a retry that waits for the port is not yet counted and one that a
halt stops never is.

From the first cycle of a power-fail sequence every retry taken on the port
counts against ``PF_RETRIES``, and so does a retry in the command register.
Once these reach ``PF_RETRIES``, no retry is read from the data RAM or
loaded, and every write still waiting for a retry, in the wait flags, in the
skid or on its way from the data RAM, is lost at once. This falls in the
second cycle of the sequence at the earliest and never after a halt. The
skid is emptied as for a retry. The losses form one loss event with the
usual count, log and flush failures. A superseded write whose successor is
among them is lost too, and so is a failed write decided in the same cycle
whose newer write leads to one of them. A failed acknowledge decided in that
cycle is never retried. The cycle in which the reserve is found spent
decides these losses (*Persistence-domain controller interface*, section
*Power failure*), while a losing acknowledge decides its loss in its own
cycle and the drain acts on it a cycle later, which can be the cycle that
finds the reserve spent. The drain therefore holds the spent reserve's
losses for one more cycle in flags of their own, apart from the losses of
the acknowledge decided with them, and then adds them to the next cycle's
new losses. Their loss event comes three cycles after the deciding cycle, as
it does after a losing acknowledge. Each superseded entry keeps a flag that
says whether its successor waits for a retry, set and cleared by the same
parallel compares as the outcomes, so no search by index is needed. A retry
already offered when the sequence starts stays offered and counts when it
goes out, so with ``PF_RETRIES`` 0 it is the only retry of the sequence. A
retry loaded in the cycle before the sequence, which would first be offered
in its first cycle, is taken back to the waiting retries there when
``PF_RETRIES`` is 0, and is lost with them.

A loss clears the youngest flag of the failed entry at the end of the cycle
in which the drain decides it, so a read accepted after the deciding cycle
misses. The flush unit receives the loss event in the third cycle after the
deciding cycle and fails only the flushes with a loss age of at least two,
which are those accepted in or before the deciding cycle.

A read miss is never passed by a write accepted after it. The read unit
presents the mark of its oldest waiting miss, and the drain selects nothing
at or beyond it. A read accepted in cycle t enters the miss queue at the end
of t + 2, and the first write after it can be selected in t + 3, so the mark
must reach the drain's select in that cycle with no further register. The
read unit presents the mark of a miss already in t + 2, from the index
stage. A discard pulls every mark beyond the new tail back to it, in the miss
queue and in the lookup and index stages, because the entries after the
discard's commit pointer are reallocated to writes that are younger than the
waiting reads.

The command port takes, in order of priority, the record, then the drain or
a read miss. The drain and the misses alternate when both wait, and the drain
goes first while more than ``DRAIN_HIGH`` released entries wait, the usage is
above the capacity, or a power-fail sequence runs. Nothing is offered before
``mc_idle_i`` is seen after reset.

In a power-fail sequence a new line counts from its first offer in the
sequence, retries apart. The first ``CAPACITY`` lines go out without
waiting. A later line is not loaded into the command register until every
line offered before it, in the sequence or earlier, is durable or lost, and
the capacity in effect at its load applies. Lines read into the skid before
the sequence wait there like any other. A new line loaded in the cycle
before the sequence is taken back, with the issue pointer, before its first
offer when ``CAPACITY`` is 0.

A deadline or hold-up abort in cycle ``A`` raises the halt (``pf_halt_i``)
in ``A + 1``, and it stays high until reset. From its first cycle the drain
reads nothing from the data RAM and loads nothing into the command register,
the line arriving from the data RAM is dropped, and the skid is emptied at
the end of that cycle. A new line or retry loaded in ``A`` is therefore the
last one, and it is first offered in ``A + 1``. A command on the port stays
offered until the media takes it, and the record follows it. A failing
acknowledge in ``A - 1`` or ``A`` can still be decided as a retry, but that
retry is never read, so its write is left unwritten. Waiting read misses are
loaded as usual, and a parked miss gives the command register up only to the
record. The halt also rises in the record step after the drain has ended
normally, when no drain line is left.

The read unit loads a miss while at most ``READS`` reads are at the media or
waiting in the command register. It counts the reads the media has taken,
and a loaded miss is first offered only while that count is below
``READS`` or read data arrives in the same cycle. The check is made at the
offer because the load comes a cycle before the arrival that makes room,
and a check at the load would cost one read in every ``READS + 1`` cycles at
a media latency of ``READS``.

A loaded miss that has not yet been offered gives the command register up to
the record at once, so that the record goes first. It gives the register up
to a ready drain line, whatever the turn, only once it has gone a full cycle
without being offered. In either case it waits in a park register with its
address and slot, and in the cycle it gives way it is not offered, whatever
the room. A command that has been offered is never given up, because the
flag that marks an unoffered miss clears in its first cycle on the port. The
parked miss is loaded again, on its turn, once room has been seen. No other
read is sent while it waits, so the room lasts. A miss that the drain has
taken from the read unit and not yet offered keeps its mark in the drain,
which pulls it back with tail as the read unit does, and no line at or
beyond that mark is read until the miss is offered. The lines already in the
skid were read before the miss was taken and lie ahead of its mark. A write
released behind a waiting miss is therefore offered within the commit
budget, and during a power failure the drain lines go ahead of the parked
miss.

Data RAM and response buffer
----------------------------

The data RAM holds ``DEPTH`` lines of 577 bits (data, metadata, poison). Its
one read port is shared by the hit queue and the drain. Hits go first, except
while the drain has priority, when the two alternate.

The response RAM holds one line per response slot (``READS + 20`` slots of
577 bits). A slot is reserved at accept and is also the index of the read's
media id. At most ``READS`` reads are at the media at once, and a read whose
data arrives frees its place there in the same cycle. The 20 slots beyond
``READS`` cover a read's own path before and after the media, so that a media
latency of ``READS`` cycles still carries one read per cycle. Media read
data and hit data both write it. Media read data has no ready and goes first,
and a hit line waits in a skid register, holding the hit queue behind it. A
slot whose data is in is queued for the response port. Read completions and
flush completions alternate on the response port, whose outputs are
registered. A flush response carries its flush queue entry through the stage
and response registers. A response slot or a flush queue entry is freed at
the end of the cycle in which its response is taken (``rsp_valid_o`` and
``rsp_ready_i`` high), and it can be allocated again in the next cycle.

The slot index has codes past the last slot (52 to 63 in the default build).
No slot takes them, because every slot comes from the free list or from a
media id checked against the slot count, and the slot queues' pointers wrap
at the last slot. Assertions check this at every read by slot. Those reads
still give zero for such a code, so that synthesis chooses no value of its
own for it.

Flush queue
-----------

The flush queue is a pool of ``FLUSHES`` entries, each holding valid, done,
failed and sent flags, a loss age, the tag and the barrier. A flush takes the
lowest free entry, and ``req_ready_o`` for a flush needs any free entry.
Entries are freed in whatever order the responses are taken, so a flush that
waits for the media holds only its own entry.

Every waiting entry applies the completion rules in each cycle. Its barrier,
the commit pointer and a reported lost entry are compared as signed
distances from head. An entry completes with ``STATUS_OK`` when its barrier
is at or before the commit pointer while the controller is protected, or
when head has reached its barrier, but only in a cycle with no loss pending
or reported and no drop. It fails in a drop cycle when its barrier lies
beyond the commit pointer. At a reported loss it fails when the lost entry
lies before its barrier and its loss age, which counts the cycles since its
accept, shows that it was accepted in or before the deciding cycle. A flush
accepted in a drop cycle with unreleased writes in its barrier fails at once.

Completed entries are offered to the read unit one at a time, round robin
from the entry after the last one taken, and an offer that is not taken is
held. The entry is marked sent when the read unit takes the offer, and it
stays in use until the read unit reports its response taken on the port. A
completion is registered at the end of the cycle in which its rule holds and
offered in the next. With the response port idle it reaches ``rsp_valid_o``
two cycles after the offer. A protected flush therefore reaches it 4
cycles after the later of its accept and the commit that covers it
(``make test TESTS_ONLY=pdc_budget_flush_latency``).

Energy and power fail
---------------------

The energy unit holds the settings in effect and computes the capacity by an
iterative divider of ``BUDGET - COST_FIXED`` by ``COST_LINE``, with no divide
operator. The quotient has ten bits and saturates above them, which is more
than ``DEPTH + PF_RETRIES`` in every build, so at most 16 cycles are needed.
A fit flag, clear from reset, records that zero lines meet the inequality,
and protection needs it.

The usage, the released entries with no outcome yet, is the released count
from the buffer (``commit - head``) less the entries with an outcome that
have not yet retired. The energy unit takes the drain's outcome flags as they
are decided, so durable and lost writes are both counted as new outcomes in
the second cycle after their acknowledge, a cycle ahead of a loss event, and
leave the usage at the end of that cycle. The buffer retires a lost entry
only from the cycle of its loss event, because the flush unit compares the
lost entry with its barriers as distances from head.
New durable and lost outcomes of a cycle are counted by one population count
each, against one flag per entry that holds the outcomes already seen.

The sequencer synchronizes ``pf_i`` and ``holdup_low_i`` with ``fer_sync``,
filters each with a counter, and runs the steps and the deadline counter. A
third counter measures how long the synchronized ``pf_i`` has been low since
reset, and the start is armed from the cycle in which it reaches
``PF_FILTER``. The armed state is then held in a register that only reset
clears, because the counter is compared with the current ``PF_FILTER`` and a
higher value written later would otherwise disarm the start. The step wait
counter is zero in the first cycle of the stop and record steps. The stop step ends
at the end of the cycle in which a commit or discard is accepted or the
counter reaches ``COMMIT_WAIT - 1``, and the record step at the end of the
cycle of the record's acknowledge or of the counter reaching
``RECORD_WAIT - 1``, a zero acting as one in both. The compares, and the
deadline's, use the register values of the current cycle, so a value lowered
below the cycles already spent ends its step at the end of the first cycle in
which it is used.

The drain step ends in the cycle in which the usage equals the new outcomes
of that cycle, from its third cycle on. This end is taken ahead of an abort
in the same cycle. The record is not offered before the third cycle after
the drop at the start of the drain step, by which the drop's count is in the
record's registers, so the record step, which starts in the fourth cycle of
the drain step or later, offers the record at once. When the last outcome
comes from an acknowledge in cycle ``A`` after the first cycle ``d`` of the
drain step, durable or lost, the drain step ends in ``A + 2``, the record
step starts in ``A + 3``, and the command register presents the record in
``A + 4`` (``make test TESTS_ONLY=pdc_pf_record_after_loss``). After an
acknowledge in ``d`` or earlier the record is presented in ``d + 4``. An
abort in cycle ``X`` from the third cycle of the drain step on therefore
finds the drain ended if the last acknowledge came in ``X - 2`` or earlier.

Lines written and lines failed count the outcomes reported from the third
cycle of the sequence on, so both take the outcomes of acknowledges from its
first cycle. The losses of a spent retry reserve are reported a cycle after
the cycle that decides them, which is the second cycle at the earliest, so
lines failed counts them too. Drops are counted from a register a cycle
after the buffer reports them. All three counts stop in the cycle in which
the record is first offered, and the record is formed in that cycle from
them and from the usage, which gives lines left unwritten.
``CNT_PF_DRAINED`` and ``CNT_PF_DROPPED`` take the same increments one cycle
later.

The record's CRC is linear in its fields, so it is a constant for the fixed
bytes combined with an XOR network over the status and count bytes. It is
computed from the registered counts in the cycle the record is first offered
and held with the line from then on.

The record address is loaded from ``RECORD_ADDR`` into a register at the end
of the first cycle of the sequence, which is the first cycle of the stop
step. The register drives the record's address and the address of a failed
record's error report, so a later write of ``RECORD_ADDR`` moves neither,
even while the record waits at a stalled port. The record step starts in the
second cycle of the sequence at the earliest, so the register is loaded
before the record can be offered or fail.

Registers
---------

The register block decodes an APB access in its setup phase and registers
the read data and the error response there, so the access phase needs no
wait state. Counter events are registered once before they are added, and
``CNT_MEDIA_ERRORS`` adds the drain's failed write acknowledges, the read
unit's read data with ``md_error_i`` and the drain's flag for the record's
acknowledge with ``ma_error_i``.

The error log orders errors by the cycle that decided them. A write loss
reaches the register block 4 cycles after the cycle that decides it (its
acknowledge, or the cycle in which the retry reserve is found spent), through
the drain's decision, its loss event and the read of the issued address. A
read error arrives 1 cycle after its read data and a failed record in its
deciding cycle, so these two pass delay registers of 3 and 4 cycles. All
three then arrive 4 cycles after their decision, so the first to arrive is
the first decided. Of errors that arrive together, the write loss goes ahead
of the read error and the read error ahead of the record. The block keeps
the clears of the last 4 cycles and drops an arriving error decided in the
cycle of one of them or before it, so that an error decided at or before a
clear is never logged after it. The interrupt causes are set from the
reports as they arrive, without the delay.
