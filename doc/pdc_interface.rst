Persistence-domain controller interface
=======================================

The persistence-domain controller (``fer_pdc``) is the write buffer of a
persistent-memory module and the engine that empties it when power fails. It
takes writes, reads and persistence barriers (flushes) in order on one request
port, holds each write in an energy-backed buffer until the media has it,
serves reads from the buffer where it holds newer data than the media, and
completes each flush once every earlier write is safe. A write is safe when
the media has acknowledged it, or when it is released and held in the buffer
while the hold-up energy is known to be enough to write it. When the power
supervisor warns of a power failure, the controller closes its request port,
takes a last commit, writes every released line to the media, writes a
shutdown record and reports that it is done.

Writes are released for the media by a separate commit port, which carries
the link's commit tokens as translated by the module's transaction layer. A
write that is not released never reaches the media, because a discard on the
same port can still drop it. The controller is usable without the link. It
shares only the RAM and synchronizer wrappers with it.

The controller's internal structure is given in *Persistence-domain controller
microarchitecture*, its registers in *Persistence-domain controller
registers*, and the protocol models of its ordering rules in
*Persistence-domain controller models*.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - values
     - default
     - meaning
   * - ``DEPTH``
     - 64, 128, 192, 256
     - 128
     - write buffer entries, one 64-byte line each
   * - ``ADDR_W``
     - 28 to 40
     - 34
     - line address width (34 bits address 1 TiB)
   * - ``TAG_W``
     - 6 to 12
     - 10
     - request tag width
   * - ``READS``
     - 8 to 64
     - 32
     - media reads in flight; the read unit has ``READS + 20`` response
       slots
   * - ``FLUSHES``
     - 4 to 32
     - 16
     - flushes outstanding until their responses are taken

``DEPTH`` need not be a power of two. Buffer pointers wrap at ``DEPTH`` and
carry a separate wrap bit. The media id is ``ID_W = 2 + IndexW`` bits wide,
where ``IndexW`` is the larger of ``clog2(DEPTH)`` and ``clog2(READS + 20)``
(9 bits in the default build). The default build and the builds with ``DEPTH``
64 and 256 are tested.

Clock and reset
---------------

The controller has one clock, ``clk_i``, at 333 MHz (3.0 ns). Every port but
``pf_i`` and ``holdup_low_i`` is sampled and driven on its rising edge.
``rst_ni`` is an asynchronous active-low reset whose release must be
synchronous to ``clk_i``. There is a single reset domain, and the APB4 port
has no reset of its own. ``pf_i`` and ``holdup_low_i`` are asynchronous and
pass a two-flop synchronizer inside the controller.

While ``rst_ni`` is low no port accepts or offers a transfer:
``req_ready_o``, ``commit_ready_o``, ``rsp_valid_o``, ``mc_valid_o``,
``pready_o``, ``pslverr_o``, ``prdata_o``, ``irq_o``, ``pf_active_o`` and
``pf_done_o`` are low, and every other input is ignored. The buffer is
volatile. A reset loses every write it holds, released or not, every waiting
flush and every read in flight, and none of them gets a response. The
integrator must not reset the controller during a power failure.

The media keeps its commands across a reset of the controller, so
acknowledges and read data of commands issued before the reset can arrive
after it, with ids that the controller would reuse. After reset the
controller therefore issues no media command and ignores every acknowledge
and read data until it has sampled ``mc_idle_i`` high at a rising edge with
``rst_ni`` high. From the next cycle it issues commands and takes
acknowledges and read data as usual, and ``STATUS.MEDIA_IDLE_SEEN`` reads 1
until the next reset. A media that presents an acknowledge or read data in a
cycle with ``mc_idle_i`` high breaks the media contract below.

The first cycle after reset is an ordinary cycle. The request port accepts
writes, reads and flushes in it, subject to the admission rules under
*Requests*, and the commit port accepts commits and discards. Until
``mc_idle_i`` has been seen, a read that hits is answered, a read that misses
waits for the media port, and a flush completes by the usual rules, which
after reset means once every write before it is durable. The capacity is zero
and the controller is not protected until software commits an energy budget
(see *Energy and protection*). An APB access whose setup phase is in the
first cycle after reset completes normally and sees the reset values.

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
   * - ``req_valid_i``
     - in
     - 1
     - a request is offered
   * - ``req_ready_o``
     - out
     - 1
     - the controller takes the request
   * - ``req_op_i``
     - in
     - 2
     - ``op_e``: write ``OP_WRITE`` (0), read ``OP_READ`` (1), flush
       ``OP_FLUSH`` (2), 3 must never be offered
   * - ``req_tag_i``
     - in
     - ``TAG_W``
     - tag, returned with the response of a read or flush
   * - ``req_addr_i``
     - in
     - ``ADDR_W``
     - line address of a write or read, ignored for a flush
   * - ``req_data_i``
     - in
     - 512
     - write data, byte ``k`` in bits ``8k+7`` to ``8k``
   * - ``req_meta_i``
     - in
     - 64
     - write metadata
   * - ``req_poison_i``
     - in
     - 1
     - the write data is poisoned
   * - ``commit_valid_i``
     - in
     - 1
     - a commit or discard is offered
   * - ``commit_ready_o``
     - out
     - 1
     - the controller takes it
   * - ``commit_discard_i``
     - in
     - 1
     - the offer is a discard
   * - ``rsp_valid_o``
     - out
     - 1
     - a response is offered
   * - ``rsp_ready_i``
     - in
     - 1
     - the source takes the response
   * - ``rsp_op_o``
     - out
     - 1
     - ``rsp_op_e``: read ``RSP_READ`` (0), flush ``RSP_FLUSH`` (1)
   * - ``rsp_tag_o``
     - out
     - ``TAG_W``
     - tag of the request
   * - ``rsp_data_o``, ``rsp_meta_o``, ``rsp_poison_o``
     - out
     - 512, 64, 1
     - read data, metadata and poison, zero for a flush
   * - ``rsp_status_o``
     - out
     - 2
     - ``status_e``: ``STATUS_OK`` (0), ``STATUS_FAILED`` (1, flush only),
       ``STATUS_ERROR`` (2, read only)
   * - ``mc_valid_o``
     - out
     - 1
     - a media command is offered
   * - ``mc_ready_i``
     - in
     - 1
     - the media takes the command
   * - ``mc_write_o``
     - out
     - 1
     - 1 for a write, 0 for a read
   * - ``mc_id_o``
     - out
     - ``ID_W``
     - command id, see *Media ids*
   * - ``mc_addr_o``
     - out
     - ``ADDR_W``
     - line address
   * - ``mc_data_o``, ``mc_meta_o``, ``mc_poison_o``
     - out
     - 512, 64, 1
     - write data, metadata and poison, zero for a read
   * - ``ma_valid_i``
     - in
     - 1
     - a write acknowledge, taken in every cycle (no ready)
   * - ``ma_id_i``
     - in
     - ``ID_W``
     - id of the acknowledged write
   * - ``ma_error_i``
     - in
     - 1
     - the write failed, without it the write is durable
   * - ``md_valid_i``
     - in
     - 1
     - read data, taken in every cycle (no ready)
   * - ``md_id_i``
     - in
     - ``ID_W``
     - id of the read
   * - ``md_data_i``, ``md_meta_i``, ``md_poison_i``
     - in
     - 512, 64, 1
     - the line as stored
   * - ``md_error_i``
     - in
     - 1
     - the media cannot return the line
   * - ``mc_idle_i``
     - in
     - 1
     - the media has no command in flight
   * - ``pf_i``
     - in
     - 1
     - power-fail warning from the supervisor, asynchronous
   * - ``holdup_low_i``
     - in
     - 1
     - the hold-up store is nearly empty, asynchronous
   * - ``pf_active_o``
     - out
     - 1
     - a power-fail sequence is running or has ended
   * - ``pf_done_o``
     - out
     - 1
     - the sequence has ended and power can be removed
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
     - interrupt, level, high while an enabled cause is pending

A transfer on a valid/ready pair happens in a cycle with both high. An offer,
once made, holds its payload stable until it is taken, and it is never
withdrawn except by reset. The controller follows this rule on ``rsp_*`` and
``mc_*``, and the source must follow it on ``req_*`` and ``commit_*``.
``req_ready_o`` depends in the same cycle on ``req_op_i`` and on
``commit_valid_i`` and ``commit_discard_i``, and ``commit_ready_o`` on
``commit_discard_i``, so the source must not make its valid or payload depend
on either ready. In this chapter "cycle t" is the cycle whose closing rising
edge performs the transfer or samples the input.

Media ids
---------

``mc_id_o`` is ``{kind, index}``, with the kind (``id_kind_e``) in the two
most significant bits. Unused high index bits are zero.

.. list-table::
   :header-rows: 1

   * - kind
     - value
     - index
     - used by
   * - ``ID_WRITE``
     - 0
     - buffer entry, 0 to ``DEPTH`` - 1
     - a drain write and each of its retries
   * - ``ID_READ``
     - 1
     - response slot, 0 to ``READS + 19``
     - a read miss
   * - ``ID_RECORD``
     - 2
     - 0
     - the shutdown record

A retry reuses the id of the failed write, whose command has been
acknowledged by then. An entry or a slot has at most one command in flight,
so ids are unique among commands in flight. Once ``mc_idle_i`` has been seen
after reset, an acknowledge or read data whose id is not in flight breaks the
media contract. The data of read data with such an id is ignored, but the
cycle counts as one that frees room at the media, so a read miss may be
offered in it with ``READS`` reads at the media. An acknowledge of kind
``ID_READ`` or 3, or of kind ``ID_WRITE`` with an index of ``DEPTH`` or
more, is ignored. The effect of any other acknowledge whose id is not in
flight is undefined, and an assertion reports one that names a buffer
entry.

Requests
--------

The request port takes at most one request per cycle, in order. A request is
accepted when ``req_valid_i`` and ``req_ready_o`` are high. ``req_ready_o``
is high when every condition below holds:

* ``rst_ni`` is high and no power-fail sequence has started (``STATUS.STEP``
  is ``STEP_IDLE``);
* no discard is offered (``commit_valid_i`` and ``commit_discard_i`` are not
  both high);
* for a write, the entry at the tail of the buffer is free, which means not
  allocated and not held by a read hit that still has to read its data;
* for a read, a response slot is free;
* for a flush, a flush queue entry is free.

Admission never depends on the energy budget, the capacity or the usage. A
write that has been accepted therefore never waits for a commit that could
itself be held behind a refused request.

A write accepted in cycle t is allocated the entry at the tail of the buffer
in that cycle. Its data, metadata and poison are stored with it. Writes get
no response. A write is unreleased until a commit covers it, then released.
A released write is drained to the media in acceptance order and becomes
durable or lost (see *Drain and write outcomes*), and its entry is then
retired in order and becomes free.

A read accepted in cycle t takes a response slot, which it keeps until its
response is taken on the response port. Its result is defined under *Read
forwarding*.

A flush accepted in cycle t takes a flush queue entry, which it keeps until
its response is taken. Its barrier is every write accepted before cycle t.
It completes as given under *Flushes*. Only writes are ordered by a flush. A
read accepted before a flush can be answered after it, and the other way
round.

The source must present a commit for the writes it has passed on as soon as
its own commit source covers them, without waiting for a later request to be
accepted. A source that holds a commit behind a refused write deadlocks
against a buffer full of unreleased writes. The link's transaction layer
meets this rule, because a link token covers every slot delivered before it.

Commit and discard
------------------

A commit or a discard is accepted when ``commit_valid_i`` and
``commit_ready_o`` are high. At most one is accepted per cycle, and one can
be accepted in the same cycle as a request. The commit port is separate from
the request port so that a commit can pass a refused request.

A commit accepted in cycle t releases every write accepted before cycle t
that is not yet released. A write accepted in cycle t itself is not
released by it. A commit that finds nothing to release is accepted and has
no other effect, but it still ends the stop step of a power failure.
``commit_ready_o`` is high for a commit whenever ``rst_ni`` is high and the
power-fail sequence has not reached its drain step.

A discard drops every write accepted before it that is not released. A
dropped write is never sent to the media, its entry becomes free at once, and
the reads accepted after the discard do not see it. A discard is accepted
only in a quiet intake cycle, one in which no request is accepted and no
write accepted in the previous cycle is still in its lookup. ``req_ready_o``
is low while a discard is offered, so a discard offered in cycle d is
accepted in cycle d, or in cycle d + 1 if a write was accepted in cycle
d - 1. The request offered with it waits until the cycle after. This rule
removes any question of whether a write in the discard's cycle is before or
after it, and it keeps a discard from meeting the lookup of a write to the
same line, which would leave the wrong entry marked as the newest for that
line.

The ``CTRL.AUTO_COMMIT`` bit releases writes without a commit source. While
it is set, every cycle acts as a commit: a write accepted in cycle t is
released in cycle t + 1, together with any write still unreleased from
before the bit was set. The commit port still works. A commit then finds
nothing to release, and a discard drops nothing, because a discard can only
follow a cycle with no write accepted.

Read forwarding
---------------

A read returns the data of the latest write to its line that was accepted
before it and not dropped by a discard accepted before it, released or not.
The buffer supplies that write's data, metadata and poison with ``STATUS_OK``
(a hit) while the write's entry is still allocated. Otherwise the read misses
and the line is read from the media, which returns the data of the latest
write to the line that it has taken (see *Media contract*). A read misses only
when the media already holds the outcome of the latest earlier write to its
line, so the two give the same result. A read sees a write accepted in the
cycle before it. Poison travels with the data in both directions.

Two cases differ from a plain hit:

* A read that matched a write in its lookup returns that write's data even
  if the write is dropped by a discard accepted in the cycle of the lookup,
  and even if its entry is retired before the data is read. The entry is not
  allocated again until the read has its data.
* A lost write (see *Drain and write outcomes*) stops answering reads. Let
  L be the cycle that decides the loss. A read accepted before cycle L
  returns the write's data with ``STATUS_OK``, a read accepted after cycle L
  misses unless a younger write to the line is in the buffer, and a read
  accepted in cycle L may do either. A miss then returns ``STATUS_ERROR`` by
  the media contract.

Whether a read of a durable write that is still in the buffer hits or misses
is not visible at the ports except in the ``CNT_READ_HITS`` counter, because
the data are the same.

A read that misses reaches the media command port ahead of every write
accepted after it, whatever the arbitration, retries and discards in
between. Each waiting miss holds back the drain of every entry allocated
after the read was accepted, so a miss that waits for the media port delays
the writes behind it but none ahead of it, also while it waits for room at
the media with ``READS`` reads there. While the drain has priority, a miss
waits at most until every released write accepted before it and every
pending retry has been issued. Otherwise it alternates with the drain.

The response to a read carries ``RSP_READ``, the read's tag, and the data,
metadata and poison of the hit or of the media read data. Its status is
``STATUS_OK``, or ``STATUS_ERROR`` when the read data came with
``md_error_i``, in which case data, metadata and poison are passed on as the
media returned them.

Flushes
-------

A flush completes once every write in its barrier is safe. It completes
with ``STATUS_OK`` once either rule holds:

* protected rule: the controller is protected (see *Energy and protection*)
  and every write in the barrier is released. The usage against which
  protection is judged includes the writes released by the commit that
  covers the flush;
* media rule: every write in the barrier is durable or lost.

While the capacity is being computed, and while ``CTRL.PROTECT`` is clear,
only the media rule applies. The media rule is judged at retirement, which
follows the acknowledges in acceptance order at one entry per cycle, so a
flush can complete some cycles after its last write is acknowledged. Only
the protected rule has a latency budget (see *Budgets*). A flush with an
empty barrier completes at once.

A flush completes with ``STATUS_FAILED`` as soon as a write in its barrier is
dropped or lost while the flush is waiting. It does not wait for the media.
Every flush waiting at such an event fails, not only the oldest. The events
are:

* a discard that drops a write in the barrier, which is a discard accepted
  while the flush waits for a commit covering its barrier;
* the drop of unreleased writes in a power-fail sequence;
* the loss of a write in the barrier, decided in cycle L, for every flush
  accepted in cycle L or earlier that has not completed before cycle L.

A flush that has completed keeps its status. Completion is not visible at the
ports until the response is offered, so a model that cannot tell whether a
flush completed before cycle L must accept either status for it. A write lost
after its flush completed with ``STATUS_OK`` is reported only through the
error log, the ``CNT_WRITES_LOST`` counter and the ``WRITE_LOST`` interrupt
cause. A flush accepted after a loss is not failed by it. The response to a
flush carries ``RSP_FLUSH``, the flush's tag, the status, and zero data,
metadata and poison.

Responses
---------

Responses to reads and flushes are offered one at a time on ``rsp_*`` in any
order and are matched by tag. The controller never checks tags. A source that
needs to tell two outstanding requests apart must give them different tags.
The source can hold ``rsp_ready_i`` low for any time. A stalled response port
stops no write, commit or drain, and it delays reads and flushes only by
keeping their slots and queue entries until their responses are taken.

Media contract
--------------

The media model of the testbench enforces these rules, and a media attached
to the controller must keep them.

* The media takes a command in any cycle with ``mc_valid_o`` and
  ``mc_ready_i`` high, and it can hold ``mc_ready_i`` low for any time.
* Commands to one line take effect in the order the media takes them. The
  state of a line is that of the last write to it: its data, metadata and
  poison if it succeeded, or an error if it failed. A failed write therefore
  leaves its line reading back with an error until a later write to it
  succeeds, and a later write that succeeds clears the error even if its
  acknowledge arrives before that of the failed write.
* A read returns the state of its line as left by the writes taken before it,
  with ``md_error_i`` high for a line in error. A line never written returns
  data of the media's choice without an error.
* Every write gets exactly one acknowledge on ``ma_*`` and every read exactly
  one read data on ``md_*``, in any order and with any latency. There is at
  most one of each per cycle, and the controller takes them in every cycle.
* An acknowledge without ``ma_error_i`` means the line is durable.
* ``mc_idle_i`` is high only in a cycle in which every command taken has had
  its acknowledge or read data, and no acknowledge or read data is presented.
* The media keeps its commands across a reset of the controller.

Drain and write outcomes
------------------------

Released writes are issued to the media in acceptance order, at up to one
per cycle, each as a write with kind ``ID_WRITE`` and its entry as index. Each
issued write ends with one of two outcomes, durable or lost, after which its
entry retires in acceptance order. A write acknowledged without an error is
durable. A write acknowledged with an error is handled by the first rule that
applies:

1. Superseded. If a younger write to the same line has been issued, the
   failed write is not retried. Its successor is that younger write, or,
   when the younger write is itself superseded, that write's successor. The
   failed write becomes durable when its successor becomes durable and lost
   when its successor is lost. When a successor is superseded, every write
   waiting on it takes its successor. Because the successor is already
   issued, a superseded write never waits for a line further back in the
   drain.
2. Retried. If its own retry count is below ``RETRY_LIMIT`` and, during a
   power failure, the retry reserve is not used up, the write is issued
   again with the same id, ahead of any new issue. It is counted in
   ``CNT_RETRIES`` when the media takes it.
3. Lost. Otherwise the write is lost. It is counted in ``CNT_WRITES_LOST``,
   logged with its line address if the error log is empty, and the
   ``WRITE_LOST`` interrupt cause is raised.

A write superseded and then lost through its successor is lost in the same
way and counted in ``CNT_WRITES_LOST`` too, so a lost successor can count
several writes, all of one line. ``CNT_SUPERSEDED`` counts every write that
becomes superseded. The cycle that decides a loss is the cycle of the
acknowledge that makes the write, or its successor, lost, except for a retry
that the power-fail retry reserve does not cover (see *Power failure*). Its
loss, and that of every write that takes its outcome, is decided in the cycle
in which the reserve is found spent.

A younger write counts as issued from the cycle before its command is first
offered. Seen from the ports, a failed write whose younger write to the line
was offered on ``mc_*`` in or before the cycle of the error acknowledge is
superseded, one whose younger write is first offered three or more cycles
after that acknowledge is retried or lost, and in between either outcome is
correct. A retry is always offered before any younger write to its line, so a
retry never reorders two writes to one line.

The media command port is shared by the drain (retries first, then new
writes), the read misses and the shutdown record. The record goes first.
Otherwise the drain and the read misses alternate when both have a command
waiting. The drain goes first while more than ``DRAIN_HIGH`` released writes
wait to be issued, while the usage is above the capacity, and from the start
of a power-fail sequence. The priority is judged from the state of the
cycle before, so it follows a change of ``DRAIN_HIGH``, the usage or the
capacity one cycle late. A read miss is never passed by a write accepted
after it, so a drain held at a waiting miss lets the miss go first whatever
the priority. The order between a miss and a write accepted before it is
free.

Energy and protection
---------------------

Software programs the hold-up energy budget ``BUDGET``, the energy to drain
one line ``COST_LINE``, the fixed energy of a power-fail sequence
``COST_FIXED`` and the retry reserve ``PF_RETRIES`` in lines, in one energy
unit of its choice. The four registers are shadowed. A shadow commit
(``COMMAND.SHADOW_COMMIT``) puts all four into effect in the cycle after the
access and starts the capacity computation, which ends at most 16 cycles
later. ``STATUS.COMPUTING`` is high from the cycle after the access until
the new capacity is in effect. A shadow commit while a computation runs
starts it again with the values then in the shadow registers. From the start
of a power-fail sequence, shadow commits are ignored.

The capacity is the largest number of lines ``C``, from 0 to ``DEPTH``, for
which

    ``COST_FIXED + (C + PF_RETRIES) x COST_LINE <= BUDGET``

computed exactly, without wrap. With ``COST_LINE`` zero the capacity is
``DEPTH`` if ``COST_FIXED <= BUDGET``. When even ``C = 0`` does not meet the
inequality, the capacity reads zero and the controller is never protected
until a later shadow commit. From reset the capacity is zero and the
controller is not protected until the first computation has ended.

The usage is the number of released writes that are neither durable nor
lost (``USAGE``). The controller is protected (``STATUS.PROTECTED``) while
``CTRL.PROTECT`` is set, no power-fail sequence has started, no computation
runs, the last computation met the inequality, and the usage is at most the
capacity. The energy rule follows:
in every cycle in which the controller is protected,

    ``COST_FIXED + (usage + PF_RETRIES) x COST_LINE <= BUDGET``.

Because the drain runs in acceptance order, a flush that completes while the
controller is protected has every earlier write among the first
``capacity`` lines of the drain. A later commit that takes the usage above
the capacity only adds lines behind them. While the usage is above the
capacity, after a large commit, with a slow media or after the budget
shrank, flushes wait for the media rule and the drain has priority. The
``OVER_CAPACITY`` interrupt cause is raised when the usage rises above the
capacity while ``CTRL.PROTECT`` is set, and when ``CTRL.PROTECT`` is set
while the usage is above the capacity.

Admission never depends on energy. Software sets the costs so that the
energy rule is true of the module:

* ``COST_LINE`` covers one media write and the module's draw over the time
  one line takes at the slowest drain rate of the media.
* ``PF_RETRIES`` lines cover the retries that a power failure may need.
* ``COST_FIXED`` covers the module's draw and the media's work in every
  other part of the sequence: the synchronizer and filter delay from
  ``pf_i`` to the stop step (2 to 3 cycles plus ``PF_FILTER``, at least 1),
  up to 2 cycles to close the request port, the stop step and its wait for
  the last commit (up to ``COMMIT_WAIT`` cycles), the reads still in flight
  or waiting (up to ``READS`` media reads), the latency of the last
  acknowledge of the drain, the shutdown record with its acknowledge (up to
  ``RECORD_WAIT`` cycles), and the power-down after ``pf_done_o``.

A budget that shrinks leaves writes promised before the shrink exposed for a
bounded time. Let the shrink take effect in cycle s, at the end of its
computation (at most 16 cycles after the shadow commit), with usage ``U``
and new capacity ``C`` below ``U``. The promised writes are among the first
``U`` lines of the drain, and they are covered again once ``U - C`` of those
lines are durable or lost. The drain has priority meanwhile, so the exposure
is at most ``U - C`` lines, never more than ``DEPTH - C``, and lasts at most
``(U - C) x T`` cycles after cycle s plus the media's write latency, where
``T`` is the time per line at the slowest drain rate assumed by
``COST_LINE``. Each retry among those lines adds one ``T``. With the media
always ready the drain issues one line per cycle, so the exposure then ends
``U - C`` cycles plus the acknowledge latency after cycle s. In the default
build with a capacity of zero it is at most 128 lines.

Power failure
-------------

``pf_i`` and ``holdup_low_i`` each pass the synchronizer and a filter. The
filtered level rises in the cycle after the synchronized input has been high
for ``PF_FILTER`` consecutive cycles (0 and 1 both mean one cycle), so shorter
pulses are ignored, and falls in the cycle after the synchronized input falls.
A ``PF_FILTER`` written above the number of cycles that an input has been
high takes its filtered level low again until the input has been high for the
new length. A sequence starts when the filtered ``pf_i`` rises, or in the
cycle after software writes ``COMMAND.PF_START``, if no sequence has started
since reset. After reset the filtered ``pf_i`` starts no sequence until the
synchronized input has been low for ``PF_FILTER`` consecutive cycles, so a
``pf_i`` that is high when reset ends starts none until it has fallen,
because the buffer is empty then and a sequence would write a record to
``RECORD_ADDR`` before software has set it. Once the input has been low that
long, no later ``PF_FILTER`` holds the filtered ``pf_i`` back again. Once
started, the sequence runs to its end whatever ``pf_i`` does, and the
controller leaves it only through reset. ``STATUS.STEP`` shows the step.

.. list-table::
   :header-rows: 1

   * - step
     - ``STATUS.STEP``
     - action
     - ends when
   * - stop
     - ``STEP_STOP`` (1)
     - ``pf_active_o`` high, request port closed, commit port open
     - a commit or discard is accepted, or after ``COMMIT_WAIT`` cycles (at
       least one)
   * - drain
     - ``STEP_DRAIN`` (2)
     - commit port closed, unreleased writes dropped, released writes drained
       with priority, at most ``PF_RETRIES`` retries in all
     - every released write is durable or lost, or an abort
   * - record
     - ``STEP_RECORD`` (3)
     - one write of the shutdown record to ``RECORD_ADDR``
     - its acknowledge, or after ``RECORD_WAIT`` cycles (at least one)
   * - done
     - ``STEP_DONE`` (4)
     - ``pf_done_o`` high
     - reset

The sequence runs as follows.

1. The stop step starts at most 2 cycles after the filtered ``pf_i`` rises.
   From its first cycle ``pf_active_o`` is high and ``req_ready_o`` is low,
   both until reset, and the ``PF_ACTIVE`` interrupt cause is raised.
   Requests accepted before that cycle are handled as usual. The drain keeps
   running with priority. The deadline counter starts in the first cycle of
   the stop step.
2. The stop step ends in the cycle in which a commit or a discard is
   accepted. Without either it lasts exactly ``COMMIT_WAIT`` cycles. A commit
   releases what it covers and a discard drops what it covers, as usual.
3. In the first cycle of the drain step ``commit_ready_o`` falls, and every
   write still unreleased is dropped as by a discard and counted as dropped.
   With ``CTRL.AUTO_COMMIT`` set every accepted write is released before
   this point, so none is dropped. Every flush still waiting on a dropped
   write fails.
4. The drain issues every released write in acceptance order. A write counts
   as issued in the sequence when its command is first offered in it. The
   first ``CAPACITY`` writes issued in the sequence go out without waiting,
   with the ``CAPACITY`` in effect in the cycle of each first offer or in the
   cycle before it, which is the old value until a computation begun before
   the sequence ends. Each later one waits until every write issued before it
   is durable or lost, so that the retry reserve is spent on the promised
   writes first. From the first cycle of the stop step every retry taken on
   the port, a retry already offered at its start included, and every retry
   waiting to be offered counts against the reserve, a retry decided before
   the sequence included. The sequence therefore issues at most ``PF_RETRIES``
   retries, and with ``PF_RETRIES`` 0 only a retry already offered at its
   start, because an offered command is never withdrawn. When more retries
   wait than the reserve holds, which of them are issued is free, and the
   others are lost together without being issued. Their loss is decided in the
   first cycle of the stop or drain step, from the second cycle of the stop
   step on, in which the retries taken on ``mc_*`` in the sequence and a retry
   offered in that cycle number ``PF_RETRIES`` or more. With ``PF_RETRIES`` at
   0 this is the second cycle of the stop step. A write whose failing
   acknowledge comes later and finds the reserve spent is lost at that
   acknowledge unless it is superseded. ``RETRY_LIMIT`` still applies to each
   write. Read misses that wait are issued as usual, and reads already issued
   complete.
5. Responses owed are still offered, and flushes still complete by their
   rules, but nothing in the sequence waits for the response port.
6. The drain step ends when every released write is durable or lost, at
   the end of the second cycle after the acknowledge that decides the last
   of them, or of the cycle after a spent reserve's losses are decided. It
   lasts at least three cycles, in which the drop of step 3 is counted. The
   record is formed from the counts at the end of that cycle, and the
   record step starts.
7. With the command port free, the record is offered at most 4 cycles after
   the acknowledge that made the last write durable or lost. An acknowledge
   before the drain step counts as one in its first cycle. Nothing else is
   offered before the record, and only read misses still waiting are issued
   after it.
8. The record step ends at the record's acknowledge, or when ``RECORD_WAIT``
   cycles have passed since the step started. An error acknowledge is not
   retried. An error or a missing acknowledge is logged with kind
   ``ERROR_RECORD_FAILED`` and ``RECORD_ADDR``. A record still on the port
   at the end of the step stays offered until the media takes it.
9. In the done step ``pf_done_o`` is high until reset, and the ``PF_DONE``
   interrupt cause is raised.

Two events abort the drain. The deadline fires when the counter reaches
``PF_DEADLINE - RECORD_RESERVE`` cycles (at once if ``RECORD_RESERVE`` is at
least ``PF_DEADLINE``). The hold-up store is low when the filtered
``holdup_low_i`` is high in the stop or drain step. Either one ends the stop
or drain step at once. Unreleased writes are dropped as in step 3, and the
record step starts with the status ``RECORD_DEADLINE`` or
``RECORD_HOLDUP_LOW``. If both happen in the same cycle, the status is
``RECORD_HOLDUP_LOW``. A command that the drain (a new write or a retry)
loaded in the abort cycle is offered in the next cycle, and none is loaded
after it, so no later write is issued or retried. That command, or one
already offered on the port, stays offered until the media takes it, and the
record follows it.
Writes issued and not yet acknowledged when the record is formed count as
left unwritten, also if their acknowledges arrive later. Outside the stop
and drain steps ``holdup_low_i`` is ignored.

``RECORD_ADDR`` must name a line that holds no data. The record is ordered
after every write already issued, by the media contract. Like any command,
the record waits for ``mc_idle_i`` after reset.

The power-fail cases below follow from these rules.

.. list-table::
   :header-rows: 1

   * - power failure during
     - outcome
   * - a capacity computation
     - the sequence runs as usual, and the computation ends and updates
       ``CAPACITY``, and later shadow commits are ignored
   * - a discard offered in the cycle the stop step starts
     - the discard is accepted in a quiet cycle as usual and ends the stop
       step
   * - a retry waiting to be issued
     - the retry counts against the reserve, and it is issued if the reserve
       covers it and lost at once if not (step 4)
   * - a retry already offered
     - the retry stays offered, is taken as usual and counts against the
       reserve from the first cycle of the stop step (step 4)
   * - a retry in flight
     - the retry completes as usual and does not count against the reserve
   * - a media stall (``mc_ready_i`` low)
     - the drain waits, and if the stall lasts the deadline aborts the drain
       and the record waits behind the command on the port until
       ``RECORD_WAIT`` runs out, after which ``pf_done_o`` rises with the
       record still offered
   * - a stalled response port
     - the drain and the record proceed, and responses stay offered
   * - unreleased writes in the buffer
     - a commit in the stop step releases them and they are drained,
       or else they are dropped at the start of the drain step and counted
       in the record and in ``CNT_PF_DROPPED``
   * - the wait for ``mc_idle_i`` after reset
     - nothing is issued until ``mc_idle_i`` is seen, and the deadline or
       ``RECORD_WAIT`` ends the wait
   * - ``pf_i`` falling, or a glitch after the start
     - no effect

Shutdown record
---------------

The record is one 64-byte line written with id ``{ID_RECORD, 0}``, zero
metadata and no poison. Byte ``k`` of the line is ``mc_data_o[8k+7:8k]``, and
every field is little-endian. The counts cover the sequence from the first
cycle of its stop step.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
     - value
   * - 0 to 3
     - signature
     - 0x52445046, the bytes 46 50 44 52 ("FPDR")
   * - 4 to 5
     - version
     - 0x0001
   * - 6
     - status
     - ``RECORD_CLEAN`` (0) the drain ended normally with no write lost,
       ``RECORD_DEADLINE`` (1), ``RECORD_HOLDUP_LOW`` (2),
       ``RECORD_MEDIA_ERROR`` (3) the drain ended normally with at least one
       write lost
   * - 7
     - reserved
     - zero
   * - 8 to 11
     - lines written
     - writes that became durable in the sequence, superseded ones included
   * - 12 to 15
     - lines failed
     - writes whose loss was decided in the sequence, those that the retry
       reserve does not cover included
   * - 16 to 19
     - lines dropped
     - unreleased writes dropped in the sequence, by a discard in the stop
       step or by the drop of step 3, also after an abort
   * - 20 to 23
     - lines left unwritten
     - released writes neither durable nor lost when the record is formed
   * - 24 to 59
     - reserved
     - zero
   * - 60 to 63
     - CRC
     - CRC-32 over bytes 0 to 59

The CRC is the IEEE 802.3 CRC-32 (reflected, polynomial 0x04C11DB7, initial
value and final XOR 0xFFFFFFFF, as computed by ``zlib.crc32``), stored
little-endian. For example, a clean record with five lines written and every
other count zero has the CRC 0x129332B3, stored as the bytes B3 32 93 12.

Every released write that was neither durable nor lost when the sequence
started, or that the stop step released, is counted exactly once in lines
written, failed or left unwritten. At an abort, an acknowledge in the abort
cycle or the cycle before it can be counted as written or failed or as left
unwritten, but the write is counted once. An outcome decided by an earlier
acknowledge is counted as written or failed. The drain step ends two cycles
after the acknowledge of its last outcome (step 6), so an abort two or more
cycles after that acknowledge, and from the third cycle of the drain step
on, has no effect.

Where requests meet
-------------------

In the table, W, R, F, C and D are a write, read, flush, commit and discard,
X is one line, and a cycle number is the cycle in which the request is
accepted or the acknowledge is presented.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - W(X) in t, R(X) in t + 1
     - R returns W's data
   * - R(X) in t, W(X) in t + 1
     - R does not see W, and if R misses it reaches the media before W
   * - R(X) misses and waits for the media port, W(X) accepted later is
       released and waits too
     - R is issued first, because the drain issues nothing accepted after R until R
       is issued, while writes accepted before R go in the arbitration order
   * - two waiting misses
     - each holds back the writes accepted after it, and they are issued in
       acceptance order
   * - C and W in the same cycle t
     - both accepted, and W is not released by C
   * - W in t, C in t + 1
     - W is released, and W is the newest released write to its line from
       then on, also when the same cycle runs W's lookup
   * - D offered with a request
     - D is accepted and the request waits
   * - D offered in the cycle after a W is accepted
     - D waits one cycle, then drops W if W is unreleased
   * - R(X) in t - 1, D in t dropping the newest W(X)
     - R returns W's data, and W's entry is not reused until R has read it
   * - R(X) in t + 1 after D in t dropped the newest W(X)
     - R returns the newest released write to X in the buffer, or misses
   * - R(X) misses and waits with unreleased writes ahead of it, then D
       drops them, then W(X) is accepted and released
     - R is still issued before W, although W reuses an entry of a dropped
       write
   * - R(X) hits W(X) in the cycle W is acknowledged or retired
     - R returns W's data, and W's entry is not reused until R has read it
   * - W(X) lost by an acknowledge in cycle L, R(X) in L - 1, L, L + 1
     - R in L - 1 returns W's data with ``STATUS_OK``, R in L + 1 misses and
       returns ``STATUS_ERROR`` unless a younger write to X is in the buffer,
       R in L may do either
   * - R(X) after W(X) was retired durable
     - R misses and the media returns W's data
   * - W1(X) fails, W2(X) younger and released but not issued
     - W1 is retried before W2 is issued, or lost at its retry limit, in
       which case W2 is still issued and X ends with W2's outcome
   * - W1(X) fails, W2(X) already issued
     - W1 is superseded and becomes durable or lost with W2
   * - W1(X) fails, W2(X) already issued and already durable
     - W1 becomes durable at once
   * - W1(X) superseded by W2(X), W2 fails and W3(X) is issued
     - W2 is superseded by W3, and W1 follows W3
   * - W1(X) fails while W2(X) is being selected or offered
     - either outcome, as given under *Drain and write outcomes*, and the retry
       never follows W2
   * - F accepted in the same cycle as C
     - C covers F's barrier, and F completes on the protected rule if protected
   * - F waiting for C, D accepted
     - every such F fails at once if D drops a write before it
   * - F1 and F2 waiting, W before both lost
     - F1 and F2 both fail
   * - F waiting, W before F lost in cycle L, F accepted in L
     - F fails
   * - F accepted after the cycle of a loss of an earlier W
     - F is not failed by that loss, which is logged and counted
   * - F completed with ``STATUS_OK``, W before it lost later
     - F keeps its status, and the loss is logged, counted and raises
       ``WRITE_LOST``
   * - a loss and a flush completion in the same cycle
     - the flush fails
   * - media read data and a hit both ready to fill the response buffer
     - the read data goes first, the hit waits
   * - a read response and a flush completion both ready
     - order free, they alternate
   * - a retry, a drain write and a read miss all waiting
     - the record goes before all, the retry before the drain write, and the
       miss alternates with the drain unless the drain has priority
   * - acknowledge and read data in the same cycle
     - both taken
   * - an acknowledge or read data before ``mc_idle_i`` is seen after reset
     - ignored
   * - a shadow commit during a computation
     - the computation restarts with the current shadow values
   * - ``COMMAND.PF_START`` and the filtered ``pf_i`` in the same cycle, or
       either during a sequence
     - one sequence
   * - the deadline and ``holdup_low_i`` in the same cycle
     - status ``RECORD_HOLDUP_LOW``
   * - a commit offered in the cycle the stop step runs out
     - accepted if the cycle is still in the stop step, and from the first cycle
       of the drain step ``commit_ready_o`` is low
   * - an APB write and a hardware update of one counter in the same cycle
     - the write wins
   * - a write lost and a read error in the same cycle, error log empty
     - the write loss is logged

Budgets
-------

The figures below are the specification's targets. Each names the test of
``make test`` that measures it. Latencies count from the cycle of the
transfer or event to the first cycle in which the output is high.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured by
   * - request port, writes only, media always ready, commits after every
       burst
     - one write per cycle, no stall
     - ``pdc_budget_write_rate``
   * - request port, reads only, hits or misses, response port ready, media
       read latency at most ``READS`` cycles
     - one read per cycle, no stall
     - ``pdc_budget_read_rate``
   * - read hit, accept to ``rsp_valid_o``, response port ready and idle
     - at most 6 cycles
     - ``pdc_budget_hit_latency``
   * - read miss, accept to ``mc_valid_o``, media port idle
     - at most 4 cycles
     - ``pdc_budget_miss_latency``
   * - released write, commit to ``mc_valid_o``, media port idle
     - at most 4 cycles
     - ``pdc_budget_commit_latency``
   * - flush in protected operation, from the later of its accept and the
       commit covering its writes, to ``rsp_valid_o``
     - at most 4 cycles
     - ``pdc_budget_flush_latency``
   * - filtered power fail to ``req_ready_o`` low
     - at most 2 cycles
     - ``pdc_budget_pf_stop``
   * - drain issue rate during a power failure, media always ready, over the
       first ``CAPACITY`` lines
     - one line per cycle
     - ``pdc_budget_pf_drain_rate``
   * - last drain acknowledge to the record command, counted as in step 7
       under *Power failure*
     - at most 4 cycles
     - ``pdc_budget_record_latency``
   * - energy
     - while protected, ``COST_FIXED + (usage + PF_RETRIES) x COST_LINE <=
       BUDGET`` in every cycle, and with the costs set by the rule under
       *Energy and protection*, the hold-up model never runs out before
       every promised write is durable and the record is acknowledged
     - ``pdc_energy_ledger``

A read keeps its response slot from its accept until its response is taken,
which is the media latency plus the controller's own path (up to 4 cycles to
the command and about 12 from the read data to the response being taken at
most). The read unit therefore has ``READS + 20`` response slots, while at
most ``READS`` reads are at the media at once. A read whose data arrives in a
cycle frees its place at the media in that cycle, so ``READS`` reads in flight
carry one read per cycle at a media latency of ``READS`` cycles. A read
miss loaded for the command port while ``READS`` reads are at the media is
first offered in a cycle in which read data arrives, so ``mc_valid_o`` can
rise in the same cycle as ``md_valid_i``. The path from ``md_valid_i`` and
the kind bits of ``md_id_i`` to ``mc_valid_o`` is combinational and a few
gates deep.

During a power failure the drain shares the buffer's read port with the
read hits accepted before the request port closed, alternating with them,
so the one-line-per-cycle rate applies once those hits have read their data.
