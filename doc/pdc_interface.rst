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
     - response slots, which bound the reads in flight
   * - ``FLUSHES``
     - 4 to 32
     - 16
     - flushes waiting for completion

``DEPTH`` need not be a power of two. Buffer pointers wrap at ``DEPTH`` and
carry a separate wrap bit. The media id is ``ID_W = 2 + IndexW`` bits wide,
where ``IndexW`` is the larger of ``clog2(DEPTH)`` and ``clog2(READS)`` (9
bits in the default build). The default build and the builds with ``DEPTH``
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
     - response slot, 0 to ``READS`` - 1
     - a read miss
   * - ``ID_RECORD``
     - 2
     - 0
     - the shutdown record

A retry reuses the id of the failed write, whose command has been
acknowledged by then. An entry or a slot has at most one command in flight,
so ids are unique among commands in flight. An acknowledge or read data whose
id is not in flight is ignored. Once ``mc_idle_i`` has been seen after reset
this breaks the media contract, and an assertion reports it.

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
the reads accepted after the discard no longer see it. A discard is accepted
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
The buffer supplies that write's data, metadata and poison with
``STATUS_OK`` (a hit) while the write's entry is still allocated. Otherwise
the read misses and the line is read from the media, which returns the data
of the latest write to the line that it has taken (see *Media contract*).
Because a read that misses has no earlier write to its line left in the
buffer, the two give the same result. A read sees a write accepted in the
cycle before it. Poison travels with the data in both directions.

Two cases differ from a plain hit:

* A read that matched a write in its lookup returns that write's data even
  if the write is dropped by a discard accepted in the cycle of the lookup,
  and even if its entry is retired before the data is read. The entry is not
  allocated again until the read has its data.
* Once a write is lost (see *Drain and write outcomes*), it no longer
  answers reads. Let L be the cycle of the acknowledge that decides the loss.
  A read accepted before cycle L returns the write's data with ``STATUS_OK``,
  a read accepted after cycle L misses unless a younger write to the line is
  in the buffer, and a read accepted in cycle L may do either. A miss then
  returns ``STATUS_ERROR`` by the media contract.

Whether a read of a durable write that is still in the buffer hits or misses
is not visible at the ports except in the ``CNT_READ_HITS`` counter, because
the data are the same.

A read that misses reaches the media command port ahead of every write
accepted after it, whatever the arbitration, retries and discards in
between. Each waiting miss holds back the drain of every entry allocated
after the read was accepted, so a miss that waits for the media port delays
the writes behind it but none ahead of it. A miss waits for the port no
longer than it takes to issue the released writes that were accepted before
it and the retries pending.

The response to a read carries ``RSP_READ``, the read's tag, and the data,
metadata and poison of the hit or of the media read data. Its status is
``STATUS_OK``, or ``STATUS_ERROR`` when the read data came with
``md_error_i``, in which case data, metadata and poison are passed on as the
media returned them.

Flushes
-------

A flush completes once every write in its barrier is safe. It completes
with ``STATUS_OK`` in the first cycle in which either rule holds:

* protected rule: the controller is protected (see *Energy and protection*)
  and every write in the barrier is released. The usage against which
  protection is judged includes the writes released by the commit that
  covers the flush;
* media rule: every write in the barrier is durable or lost.

While the capacity is being computed, and while ``CTRL.PROTECT`` is clear,
only the media rule applies. A flush with an empty barrier, or one whose
writes are all durable already, completes at once.

A flush completes with ``STATUS_FAILED`` as soon as a write in its barrier is
dropped or lost while the flush is waiting. It does not wait for the media.
Every flush waiting at such an event fails, not only the oldest. The events
are:

* a discard that drops a write in the barrier, which is a discard accepted
  while the flush waits for a commit covering its barrier;
* the drop of unreleased writes at the start of the power-fail drain step;
* the loss of a write in the barrier, decided by an acknowledge in cycle L,
  for every flush accepted in cycle L or earlier that has not completed
  before cycle L.

A flush that has completed keeps its status. A write lost after its flush
completed with ``STATUS_OK`` is reported only through the error log, the
``CNT_WRITES_LOST`` counter and the ``WRITE_LOST`` interrupt cause. A flush
accepted after a loss is not failed by it. The response to a flush carries
``RSP_FLUSH``, the flush's tag, the status, and zero data, metadata and
poison.

Responses
---------

Responses to reads and flushes are offered one at a time on ``rsp_*`` in any
order and are matched by tag. The controller never checks tags. A source that
needs to tell two outstanding requests apart must give them different tags.
The source can hold ``rsp_ready_i`` low for any time. A stalled response port
stops no write, commit or drain, and it delays reads and flushes only by
keeping their slots and queue entries until their responses are taken.
