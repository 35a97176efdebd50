Persistence-domain controller registers
=======================================

The controller's register block sits on an APB4 slave port in the ``clk_i``
domain, with a 12-bit byte address and 32-bit data. It holds the controls,
the shadowed energy settings, the power-fail and drain settings, the status,
event counters, a first-error log and the interrupt. Software includes
``include/fer_pdc_regs.h``, which gives every offset, field shift and mask,
reset value and record constant below.

APB behaviour
-------------

The APB4 port behaves exactly as the link's, as given in *Registers*, sections
*APB behaviour* and *Access types*. Every access completes with no wait
state, an address outside the map or a write to a read-only register is
refused with ``pslverr_o``, ``pstrb_i`` selects the bytes written, and
``pprot_i`` is ignored. ``COMMAND`` is of type W1P and reads zero without
error. While ``rst_ni`` is low ``pready_o``, ``pslverr_o``, ``prdata_o`` and
``irq_o`` are low. ``pready_o`` stays low in the first cycle after reset and
is high from the second, so an access phase running when reset ends
completes a cycle later, and one that starts in the second cycle has no wait
state. A write takes effect at the end of its access phase, and
a control or setting written there is used from the next cycle on. Bits not
listed in a register read as zero and ignore writes.

Register map
------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - contents
   * - 0x000
     - ``ID``
     - RO
     - block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - ``DEPTH``, ``READS`` and ``FLUSHES`` of the build
   * - 0x008
     - ``BUILD_WIDTH``
     - RO
     - ``ADDR_W`` and ``TAG_W`` of the build
   * - 0x010
     - ``CTRL``
     - RW
     - protection enable, auto-commit
   * - 0x014
     - ``COMMAND``
     - W1P
     - shadow commit, software power-fail start
   * - 0x020
     - ``BUDGET``
     - RW, shadow
     - hold-up energy budget
   * - 0x024
     - ``COST_LINE``
     - RW, shadow
     - energy to drain one line
   * - 0x028
     - ``COST_FIXED``
     - RW, shadow
     - fixed energy of a power-fail sequence
   * - 0x02C
     - ``PF_RETRIES``
     - RW, shadow
     - retry reserve in lines
   * - 0x030
     - ``PF_FILTER``
     - RW
     - filter length of ``pf_i`` and ``holdup_low_i``
   * - 0x034
     - ``COMMIT_WAIT``
     - RW
     - longest stop step
   * - 0x038
     - ``PF_DEADLINE``
     - RW
     - deadline of a power-fail sequence
   * - 0x03C
     - ``RECORD_RESERVE``
     - RW
     - cycles kept back from the deadline for the record
   * - 0x040
     - ``RECORD_WAIT``
     - RW
     - longest record step
   * - 0x044, 0x048
     - ``RECORD_ADDR_LO``, ``RECORD_ADDR_HI``
     - RW
     - line address of the shutdown record
   * - 0x04C
     - ``RETRY_LIMIT``
     - RW
     - retries of one write
   * - 0x050
     - ``DRAIN_HIGH``
     - RW
     - released writes waiting above which the drain has priority
   * - 0x060
     - ``STATUS``
     - RO
     - power-fail step, protection, computation, media idle seen
   * - 0x064
     - ``CAPACITY``
     - RO
     - capacity in lines
   * - 0x068
     - ``USAGE``
     - RO
     - usage in lines
   * - 0x080 to 0x0A8
     - ``CNT_*``
     - W1C
     - event counters
   * - 0x0C0
     - ``ERR_LOG``
     - W1C, RO
     - first error
   * - 0x0C4, 0x0C8
     - ``ERR_ADDR_LO``, ``ERR_ADDR_HI``
     - RO
     - line address of the first error
   * - 0x0D0
     - ``IRQ_STATUS``
     - W1C
     - interrupt causes
   * - 0x0D4
     - ``IRQ_MASK``
     - RW
     - interrupt enables, 1 enables a cause

Identification
--------------

.. list-table:: ``ID``, 0x000
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``ID``
     - 31:0
     - RO
     - 0x46504443
     - block identifier

.. list-table:: ``BUILD``, 0x004
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``DEPTH``
     - 8:0
     - RO
     - ``DEPTH``
     - write buffer entries
   * - ``READS``
     - 22:16
     - RO
     - ``READS``
     - media reads in flight
   * - ``FLUSHES``
     - 29:24
     - RO
     - ``FLUSHES``
     - flush queue entries

.. list-table:: ``BUILD_WIDTH``, 0x008
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``ADDR_W``
     - 5:0
     - RO
     - ``ADDR_W``
     - line address width
   * - ``TAG_W``
     - 11:8
     - RO
     - ``TAG_W``
     - tag width

Control
-------

.. list-table:: ``CTRL``, 0x010
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``PROTECT``
     - 0
     - RW
     - 1
     - flushes may complete on the protected rule, clear for write-through only
   * - ``AUTO_COMMIT``
     - 1
     - RW
     - 0
     - release every write in the cycle after its accept, if the bit is set
       in that cycle

.. list-table:: ``COMMAND``, 0x014
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``SHADOW_COMMIT``
     - 0
     - W1P
     - 0
     - put the shadowed energy settings into effect, see *Shadow commit*
   * - ``PF_START``
     - 1
     - W1P
     - 0
     - start a power-fail sequence, for a planned shutdown

``PF_START`` starts a sequence in the cycle after the access, as the
filtered ``pf_i`` does (see *Persistence-domain controller interface*,
section *Power failure*). Written during a sequence it has no effect.

Shadow commit
-------------

Writes to the four shadowed registers change only the shadow copy, which is
what a read returns. The values in effect are not readable, and ``CAPACITY``
shows their result. A 1 written to ``COMMAND.SHADOW_COMMIT`` copies all four
shadow values into effect in the cycle after the access phase and starts the
capacity computation, which ends at most 16 cycles later.
``STATUS.COMPUTING`` is high from that cycle until the new capacity is in
``CAPACITY``, and the controller is not protected meanwhile. A shadow commit
written during a computation restarts it with the shadow values of that
moment. A shadow commit is never refused. One whose access phase falls in a
power-fail sequence is ignored. One whose access phase is in the cycle
before the first cycle of a sequence, as a shadow commit written together
with ``COMMAND.PF_START`` is, still takes effect at the end of that first
cycle, and the retry reserve and the costs of the sequence are then the new
values. The drain still judges the retries of that first cycle by the old
reserve, so a retry loaded in the cycle before it or in it can go out beyond
a smaller new reserve. The capacity formula is in *Persistence-domain
controller interface*, section *Energy and protection*.

.. list-table:: Shadowed registers, 0x020 to 0x02C
   :header-rows: 1

   * - register
     - bits
     - type
     - reset
     - description
   * - ``BUDGET``
     - 31:0
     - RW
     - 0
     - hold-up energy budget, in the software's unit
   * - ``COST_LINE``
     - 15:0
     - RW
     - 1
     - energy to drain one line
   * - ``COST_FIXED``
     - 31:0
     - RW
     - 0
     - fixed energy of a power-fail sequence
   * - ``PF_RETRIES``
     - 7:0
     - RW
     - 0
     - retry reserve in lines, and the most retries a sequence issues

Power fail and drain
--------------------

These registers are used as they are, without a shadow commit, and a value
written during a power-fail sequence is used from the cycle after the access
phase. A ``COMMIT_WAIT``, a ``RECORD_WAIT`` or a deadline (``PF_DEADLINE``
less ``RECORD_RESERVE``) lowered to no more than the cycles already counted
against it ends its step at the end of that cycle, the deadline by an abort,
as an accepted commit ends the stop step in its own cycle.

.. list-table:: Power-fail and drain registers, 0x030 to 0x050
   :header-rows: 1

   * - register
     - bits
     - type
     - reset
     - description
   * - ``PF_FILTER``
     - 7:0
     - RW
     - 4
     - cycles a synchronized ``pf_i`` or ``holdup_low_i`` level must hold to count, 0 and 1 both mean one
   * - ``COMMIT_WAIT``
     - 15:0
     - RW
     - 64
     - cycles of the stop step without a commit or discard, 0 means one
   * - ``PF_DEADLINE``
     - 23:0
     - RW
     - 100000
     - cycles from the start of a sequence to the deadline
   * - ``RECORD_RESERVE``
     - 15:0
     - RW
     - 256
     - cycles before the deadline at which the drain is aborted
   * - ``RECORD_WAIT``
     - 15:0
     - RW
     - 1024
     - cycles of the record step without an acknowledge, 0 means one
   * - ``RECORD_ADDR_LO``
     - 31:0
     - RW
     - 0
     - bits 31 to 0 of the record's line address
   * - ``RECORD_ADDR_HI``
     - 7:0
     - RW
     - 0
     - bits ``ADDR_W`` - 1 to 32 of the record's line address
   * - ``RETRY_LIMIT``
     - 3:0
     - RW
     - 3
     - retries of one failed write, 0 for none. An error acknowledge is held
       to the value in use in the cycle after it.
   * - ``DRAIN_HIGH``
     - 8:0
     - RW
     - ``DEPTH`` / 2
     - released writes waiting to be issued above which the drain has priority

Address bits at and above ``ADDR_W`` are not stored in ``RECORD_ADDR_LO``
and ``RECORD_ADDR_HI`` and read as zero. ``RECORD_ADDR_HI`` reads zero in a
build with ``ADDR_W`` of 32 or less. A sequence writes its record to the
``RECORD_ADDR`` in use in its first cycle, and a failed record is logged
with that address. A ``DRAIN_HIGH`` of ``DEPTH`` or more never gives the
drain priority by itself.

Status
------

.. list-table:: ``STATUS``, 0x060
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``STEP``
     - 2:0
     - RO
     - 0
     - power-fail step: idle 0, stop 1, drain 2, record 3, done 4 (``pf_step_e``)
   * - ``PROTECTED``
     - 4
     - RO
     - 0
     - the controller is protected
   * - ``COMPUTING``
     - 5
     - RO
     - 0
     - a capacity computation runs
   * - ``MEDIA_IDLE_SEEN``
     - 6
     - RO
     - 0
     - ``mc_idle_i`` has been seen high since reset

.. list-table:: ``CAPACITY``, 0x064, and ``USAGE``, 0x068
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``CAPACITY``
     - 8:0
     - RO
     - 0
     - lines the budget covers, from the last computation
   * - ``USAGE``
     - 8:0
     - RO
     - 0
     - released writes neither durable nor lost

Counters
--------

Every counter is 32 bits, resets to zero and stops at 0xFFFFFFFF. Writing 1
to a bit clears it, so writing the value read, or all ones, clears the
counter. A counter adds the events that reach the register block in one
cycle together, at the end of the next cycle, so a read shows them from the
second cycle after they reach it. A write to a counter whose access phase is
that next cycle wins, and those events are lost. Acknowledges and read data
ignored before ``mc_idle_i`` is seen are not counted.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - counts
   * - 0x080
     - ``CNT_WRITES``
     - writes accepted
   * - 0x084
     - ``CNT_READS``
     - reads accepted
   * - 0x088
     - ``CNT_READ_HITS``
     - reads answered from the buffer
   * - 0x08C
     - ``CNT_FLUSHES``
     - flushes accepted
   * - 0x090
     - ``CNT_FLUSHES_FAILED``
     - flushes completed with ``STATUS_FAILED``
   * - 0x094
     - ``CNT_MEDIA_ERRORS``
     - acknowledges with ``ma_error_i`` and read data with ``md_error_i``,
       the record's included
   * - 0x098
     - ``CNT_RETRIES``
     - retries whose command the media has taken on ``mc_*``
   * - 0x09C
     - ``CNT_SUPERSEDED``
     - failed writes superseded by a younger write to their line
   * - 0x0A0
     - ``CNT_WRITES_LOST``
     - writes lost, superseded ones included
   * - 0x0A4
     - ``CNT_PF_DRAINED``
     - exactly the writes counted in the shutdown record's lines written
   * - 0x0A8
     - ``CNT_PF_DROPPED``
     - exactly the writes counted in the shutdown record's lines dropped

Error log
---------

The error log captures the first media error: a write lost, read data with
``md_error_i``, or a failed shutdown record (an error acknowledge, or none
within ``RECORD_WAIT``). Errors are ordered by the cycle that decides them.
For a write loss this is the cycle that *Persistence-domain controller
interface*, section *Drain and write outcomes*, gives for it, as a rule that
of its acknowledge. For a read error it is the cycle of its read data, and
for a failed record the cycle of its error acknowledge or the last cycle of
the record step. Of errors decided in the same cycle a write loss goes
ahead of a read error, and a read error ahead of a failed record. The log
then holds until software writes 1 to ``ERR_LOG.VALID``, which clears it and
lets the next error be captured. An error decided in the cycle of a clear or
before it is never logged after the clear.

.. list-table:: ``ERR_LOG``, 0x0C0
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``VALID``
     - 0
     - W1C
     - 0
     - an error is logged, the other fields and ``ERR_ADDR_*`` read zero without it
   * - ``KIND``
     - 2:1
     - RO
     - 0
     - write lost 0, read error 1, record failed 2 (``error_kind_e``)

.. list-table:: ``ERR_ADDR_LO``, 0x0C4, and ``ERR_ADDR_HI``, 0x0C8
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``ERR_ADDR_LO``
     - 31:0
     - RO
     - 0
     - bits 31 to 0 of the line address of the logged error
   * - ``ERR_ADDR_HI``
     - 7:0
     - RO
     - 0
     - bits ``ADDR_W`` - 1 to 32 of it

Interrupt
---------

``irq_o`` is high while any cause set in ``IRQ_STATUS`` is enabled in
``IRQ_MASK`` (a 1 enables). It is formed from the two registers alone and
changes with them. A cause is set at the end of the cycle in which its event
reaches the register block, and an event and a clear of its cause in the
same cycle leave the cause set. A write loss reaches the register block in
the fourth cycle after the cycle that decides it, and read data with
``md_error_i`` in the cycle after it arrives. Both registers have the fields
below, with reset value 0.

.. list-table:: ``IRQ_STATUS`` (W1C), 0x0D0, and ``IRQ_MASK`` (RW), 0x0D4
   :header-rows: 1

   * - field
     - bit
     - set by
   * - ``WRITE_LOST``
     - 0
     - a write lost
   * - ``READ_ERROR``
     - 1
     - read data with ``md_error_i``
   * - ``FLUSH_FAILED``
     - 2
     - a flush completed with ``STATUS_FAILED``
   * - ``PF_ACTIVE``
     - 3
     - the first cycle of the stop step
   * - ``PF_DONE``
     - 4
     - the first cycle of the done step
   * - ``OVER_CAPACITY``
     - 5
     - ``CTRL.PROTECT`` set and the usage above the capacity, where this was
       not so in the cycle before
