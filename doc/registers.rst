Registers
=========

The register block sits on an APB4 slave port in the ``clk_i`` domain, with a
12-bit byte address and 32-bit data. It holds the link controls, the shadowed
thresholds and class limits, the link status, a first-error log, event
counters and the interrupt. Software includes ``include/fer_regs.h``, which
gives every offset, field shift and mask, and reset value below.

APB behaviour
-------------

Every access completes with no wait state: ``pready_o`` is high in every
cycle from the second after reset. The register block decodes the address and reads the
register in the setup phase and presents the registered result in the access
phase, so a read returns the value the register held at the end of the setup
phase. Reads have no side effects. A write takes effect at the end of its
access phase, and a read that follows it back to back returns the new value.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - address bits 1 and 0
     - ignored, the access goes to the enclosing word
   * - ``pstrb_i`` on a write
     - only the bytes whose strobe is set are written, cleared or pulsed
   * - ``pprot_i``
     - accepted and ignored
   * - read or write of an address not in the map
     - ``pslverr_o`` high, the write has no effect, read data is zero
   * - write to a read-only register
     - ``pslverr_o`` high, the write has no effect
   * - read of the command register
     - returns zero, no error
   * - ``rst_ni`` low
     - ``pready_o``, ``pslverr_o``, ``prdata_o`` and ``irq_o`` low
   * - setup phase in the first cycle after reset
     - the access completes normally with no wait state and sees the reset
       values
   * - access phase already running when reset ends
     - ``pready_o`` is low in the first cycle after reset, then the access
       completes with the register's value

Access types
------------

.. list-table::
   :header-rows: 1

   * - type
     - read
     - write
   * - RO
     - value
     - refused with ``pslverr_o``
   * - RW
     - value
     - strobed bytes replaced
   * - W1C
     - value
     - each written 1 clears its bit
   * - W1P
     - zero
     - each written 1 raises a one-cycle pulse in the cycle after the access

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
     - lane count and slot buffer depth of the build
   * - 0x010
     - ``CTRL``
     - RW
     - link enable
   * - 0x014
     - ``COMMAND``
     - W1P
     - containment request, reconfiguration request, shadow commit
   * - 0x018
     - ``RCFG_MAP``
     - RW
     - lane map of a software reconfiguration request
   * - 0x01C
     - ``LANE_EN``
     - RW
     - lane enables
   * - 0x020
     - ``SWITCH_MARGIN``
     - RW
     - flits between a switch announcement and the switch
   * - 0x024
     - ``RECOVERY_DELAY``
     - RW
     - cycles from the loss of an active lane to a recovery remap, 0 for none
   * - 0x028
     - ``FENCE_TIMEOUT``
     - RW
     - cycles the media side has to accept a fence
   * - 0x02C
     - ``RESYNC_TIMEOUT``
     - RW
     - cycles the resync handshake has to finish
   * - 0x040
     - ``HEALTH_THRESHOLD``
     - RW, shadow
     - corrected symbols per lane window that raise a degrade request
   * - 0x044
     - ``BUCKET_FLITS``
     - RW, shadow
     - flits per lane-health bucket
   * - 0x048, 0x04C, 0x050
     - ``LIMIT_REQ``, ``LIMIT_RSP``, ``LIMIT_FLUSH``
     - RW, shadow
     - receive slot limit per class
   * - 0x060 to 0x070
     - ``ACTIVE_*``
     - RO
     - the five shadowed values now in effect, in the same order
   * - 0x080
     - ``LINK_STATUS``
     - RO
     - link state, viral, busy flags, commit state, last clean sequence
   * - 0x084
     - ``MAP_STATUS``
     - RO
     - transmit and receive lane maps, lane lock
   * - 0x088
     - ``TX_CREDIT``
     - RO
     - transmit credits per class
   * - 0x08C
     - ``LANE_STATUS``
     - RO
     - lanes never locked, lanes lost, too few lanes
   * - 0x090
     - ``EVENT_STATUS``
     - W1C
     - sticky event flags
   * - 0x0A0
     - ``ERR_LOG``
     - W1C, RO
     - first error
   * - 0x0A4
     - ``ERR_SYNDROME``
     - RO
     - syndromes of the first flagged codeword of the first error
   * - 0x0A8
     - ``ERR_COUNT``
     - RO
     - errors since the first
   * - 0x0AC
     - ``CAUSE_LOG``
     - W1C, RO
     - first containment cause and causes since
   * - 0x0C0
     - ``IRQ_STATUS``
     - W1C
     - interrupt causes
   * - 0x0C4
     - ``IRQ_ENABLE``
     - RW
     - interrupt enables
   * - 0x100 to 0x154
     - ``CNT_*``
     - W1C
     - event counters
   * - 0x180 + 4l
     - ``CNT_CORRECTED_l``
     - W1C
     - corrected symbols on physical lane ``l``, for ``l`` below ``NUM_LANES``

Bits not listed in a register read as zero and ignore writes.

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
     - 0x4645524C
     - block identifier

.. list-table:: ``BUILD``, 0x004
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``LANES``
     - 3:0
     - RO
     - ``NUM_LANES``
     - lanes of the build
   * - ``SLOT_DEPTH``
     - 24:16
     - RO
     - ``SLOT_DEPTH``
     - receive slot buffer entries

Control
-------

.. list-table:: ``CTRL``, 0x010
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``LINK_EN``
     - 0
     - RW
     - 1
     - link enable, to the link state machine

.. list-table:: ``COMMAND``, 0x014
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``CONTAIN``
     - 0
     - W1P
     - 0
     - software containment request
   * - ``RCFG``
     - 1
     - W1P
     - 0
     - software reconfiguration request to the map in ``RCFG_MAP``
   * - ``COMMIT``
     - 2
     - W1P
     - 0
     - commit the shadow registers, see *Shadow commit*

.. list-table:: ``RCFG_MAP``, 0x018
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``MAP``
     - 7:0
     - RW
     - 0x00
     - physical lanes of a requested map, one bit per lane

.. list-table:: ``LANE_EN``, 0x01C
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``LANES``
     - ``NUM_LANES`` - 1 to 0
     - RW
     - all ones
     - a cleared lane drives electrical idle

.. list-table:: ``SWITCH_MARGIN``, 0x020
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``FLITS``
     - 5:0
     - RW
     - 8
     - a write below 4 stores 4, so the field holds 4 to 63

.. list-table:: ``RECOVERY_DELAY``, ``FENCE_TIMEOUT``, ``RESYNC_TIMEOUT``, 0x024 to 0x02C
   :header-rows: 1

   * - register
     - bits
     - type
     - reset
     - description
   * - ``RECOVERY_DELAY``
     - 15:0
     - RW
     - 512
     - cycles, counted from the first loss of lock of an active lane until a
       flit is received again (see *Link protocol*, section *Lane switch*).
       0 turns off every recovery request of the block, also the one for a
       lane that never locks (see *Interface specification*, section
       *Bring-up after reset*)
   * - ``FENCE_TIMEOUT``
     - 15:0
     - RW
     - 0xFFFF
     - cycles, 0 means never
   * - ``RESYNC_TIMEOUT``
     - 15:0
     - RW
     - 0xFFFF
     - cycles, 0 means never

Shadow commit
-------------

Writes to the shadowed registers change only the shadow copy, which is what a
read returns. A 1 written to ``COMMAND.COMMIT`` makes the commit pending
(``LINK_STATUS.COMMIT_PENDING``). While the link state is active, the commit
is applied in the first cycle after the access phase in which a received flit
is reported (``verdict_valid_i`` high), so the new values take effect at a
flit boundary. In any other link state no flit arrives, and the commit is
applied in the cycle after the access phase. The shadow values at the time of
application are used.

When applied, a commit whose three limits sum to at most ``SLOT_DEPTH`` copies
all five shadow values into effect together. The new values appear on the
outputs and in the ``ACTIVE_*`` registers in the next cycle, together with a
one-cycle pulse on ``limit_apply_o``. It clears ``COMMIT_REFUSED`` and raises
the cause ``COMMIT_DONE``. A commit whose limits sum above ``SLOT_DEPTH`` is
refused whole: nothing changes, ``COMMIT_REFUSED`` is set and the cause
``COMMIT_REFUSED`` is raised. A commit written while one is pending stays
pending.

.. list-table:: Shadowed registers, 0x040 to 0x050
   :header-rows: 1

   * - register
     - bits
     - type
     - reset
     - description
   * - ``HEALTH_THRESHOLD``
     - 7:0
     - RW
     - 16
     - corrected symbols in a lane window
   * - ``BUCKET_FLITS``
     - 15:0
     - RW
     - 1024
     - a write of 0 stores 1
   * - ``LIMIT_REQ``
     - 8:0
     - RW
     - 3/8 of ``SLOT_DEPTH``
     - request class
   * - ``LIMIT_RSP``
     - 8:0
     - RW
     - 3/8 of ``SLOT_DEPTH``
     - response class
   * - ``LIMIT_FLUSH``
     - 8:0
     - RW
     - 1/4 of ``SLOT_DEPTH``
     - persistent flush class

The ``ACTIVE_HEALTH_THRESHOLD`` (0x060), ``ACTIVE_BUCKET_FLITS`` (0x064),
``ACTIVE_LIMIT_REQ`` (0x068), ``ACTIVE_LIMIT_RSP`` (0x06C) and
``ACTIVE_LIMIT_FLUSH`` (0x070) registers are read-only, have the same fields
and reset values, and show the values in effect.

Status
------

.. list-table:: ``LINK_STATUS``, 0x080
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``STATE``
     - 2:0
     - RO
     - 1
     - locking 0, drain 1, sync 2, active 3, contain 4
   * - ``VIRAL``
     - 3
     - RO
     - 0
     - ``viral_o``
   * - ``REPARTITION``
     - 4
     - RO
     - 0
     - a class shrink has not finished
   * - ``SWITCH``
     - 5
     - RO
     - 0
     - a lane map switch is in progress
   * - ``COMMIT_PENDING``
     - 6
     - RO
     - 0
     - a shadow commit waits for a flit boundary
   * - ``COMMIT_REFUSED``
     - 7
     - RO
     - 0
     - the last applied commit was refused
   * - ``SKEW_ERROR``
     - 8
     - RO
     - 0
     - the one-cycle pulse of a lane's skew or stall fault, high only when the
       pulse falls in the setup phase of the read, and kept in
       ``IRQ_STATUS.SKEW_ERROR``
   * - ``LAST_CLEAN_SEQ``
     - 27:16
     - RO
     - 0
     - last clean received sequence

.. list-table:: ``MAP_STATUS``, 0x084
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``TX_MAP``
     - 7:0
     - RO
     - from the framer
     - transmit lane map
   * - ``RX_MAP``
     - 15:8
     - RO
     - from the framer
     - receive lane map
   * - ``LOCKED``
     - 15 + ``NUM_LANES`` to 16
     - RO
     - 0
     - marker lock per lane

.. list-table:: ``TX_CREDIT``, 0x088
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``REQ``
     - 8:0
     - RO
     - 0
     - transmit credits, request class
   * - ``RSP``
     - 18:10
     - RO
     - 0
     - response class
   * - ``FLUSH``
     - 28:20
     - RO
     - 0
     - persistent flush class

.. list-table:: ``LANE_STATUS``, 0x08C
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``NEVER_LOCKED``
     - ``NUM_LANES`` - 1 to 0
     - RO
     - all ones
     - the lane has not been marker-locked since reset
   * - ``LOST``
     - 7 + ``NUM_LANES`` to 8
     - RO
     - 0
     - the lane is counted lost past the specification's bound
       (``lane_lost_i``)
   * - ``SHORT``
     - 16
     - RO
     - 0
     - the receive direction has fewer than four usable lanes past that bound
       (``lanes_short_i``)

A ``NEVER_LOCKED`` bit reads 1 from reset until the first cycle in which
``rx_lane_locked_i`` is high for its lane, and 0 from that cycle until the
next reset, whatever the lock does later. It is kept by the register block
itself, and a lane disabled in ``LANE_EN`` still reports. ``LOST`` and
``SHORT`` show their inputs as they are in the setup phase of the read, like
the other status fields. A ``LOST`` bit names a physical lane of the active
receive map or of the map that the lanes of the active map announce in their
markers, or before the first map adoption a lane of the map announced in the
markers of the locked lanes. ``SHORT`` can be set in every link state but
active. While it is set the link does not reach active: after reset it stays
in locking, and after a containment episode in sync, until four lanes are
usable.

.. list-table:: ``EVENT_STATUS``, 0x090
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``SWITCH_DROPPED``
     - 0
     - W1C
     - 0
     - a software reconfiguration request was dropped because a switch was in
       progress

``SWITCH_DROPPED`` is set by a pulse on ``sw_rcfg_dropped_i`` and stays set
until software writes 1 to it. It is set in the second cycle after the pulse,
with the same timing as an interrupt cause. A write of 1 clears it at the end
of the access phase, and no pulse is lost to a clear. A pulse in the cycle
before the access phase keeps the bit set through the clear, and a pulse in
the access phase sets it again one cycle later, in the second cycle after the
pulse as usual. ``SWITCH_DROPPED`` raises no interrupt.

Error log
---------

The error log captures the first received flit whose verdict is not clean, in
the cycle its verdict is reported. It then holds until software writes 1 to
``ERR_LOG.VALID``, which clears the log and ``ERR_COUNT``. Each later flit
that is not clean increments ``ERR_COUNT``, which stops at 0xFFFF. A clear in
the cycle of such a verdict wins, and that verdict is neither logged nor
counted in the log. The codeword fields name the lowest-numbered codeword
whose decoder status is not clean. The lane fields name the physical lane of
the lowest-numbered corrected codeword, which need not be the same codeword.

.. list-table:: ``ERR_LOG``, 0x0A0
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
     - an error is logged, every other field reads zero without it
   * - ``VERDICT``
     - 3:1
     - RO
     - 0
     - uncorrectable 1, CRC 2, sequence 3, partner viral 4, protocol 5
   * - ``SEQ``
     - 15:4
     - RO
     - 0
     - sequence number in the flit header
   * - ``CW_VALID``
     - 16
     - RO
     - 0
     - a codeword was flagged by the decoder
   * - ``CW``
     - 19:17
     - RO
     - 0
     - that codeword
   * - ``CW_STATUS``
     - 21:20
     - RO
     - 0
     - its status, corrected 1, uncorrectable 2
   * - ``LANE_VALID``
     - 22
     - RO
     - 0
     - a symbol was corrected
   * - ``LANE``
     - 25:23
     - RO
     - 0
     - physical lane of that symbol

.. list-table:: ``ERR_SYNDROME``, 0x0A4
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``S0``, ``S1``, ``S2``
     - 7:0, 15:8, 23:16
     - RO
     - 0
     - syndromes of the codeword in ``ERR_LOG.CW``, zero without ``VALID``

.. list-table:: ``ERR_COUNT``, 0x0A8
   :header-rows: 1

   * - field
     - bits
     - type
     - reset
     - description
   * - ``COUNT``
     - 15:0
     - RO
     - 0
     - flits not clean since the logged one, saturating

.. list-table:: ``CAUSE_LOG``, 0x0AC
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
     - a cause is logged, a 1 clears the log and ``COUNT``
   * - ``CAUSE``
     - 7:4
     - RO
     - 0
     - first cause reported by containment (``cause_e`` encoding, 1 to 10)
   * - ``COUNT``
     - 31:16
     - RO
     - 0
     - causes reported since, saturating

Interrupt
---------

``irq_o`` is high while any cause set in ``IRQ_STATUS`` is enabled in
``IRQ_ENABLE``. It is registered and follows a change of either register by
one cycle. A cause is set in the second cycle after its event reaches the
register block. An event and a clear of its cause in the same cycle leave the
cause set. A cause set by a rising edge counts an input that is already high
in the first cycle after reset as rising. Both registers have the fields
below, with reset value 0.

.. list-table:: ``IRQ_STATUS`` (W1C), 0x0C0, and ``IRQ_ENABLE`` (RW), 0x0C4
   :header-rows: 1

   * - field
     - bit
     - set by
   * - ``ERROR``
     - 0
     - a received flit whose verdict is not clean
   * - ``CONTAIN``
     - 1
     - a containment cause other than a time-out
   * - ``FENCE_TIMEOUT``
     - 2
     - the fence time-out
   * - ``RESYNC_TIMEOUT``
     - 3
     - the resync time-out
   * - ``COMMIT_DONE``
     - 4
     - a shadow commit applied
   * - ``COMMIT_REFUSED``
     - 5
     - a shadow commit refused
   * - ``SWITCH_DONE``
     - 6
     - rising edge of ``switch_done_i``
   * - ``DEGRADE``
     - 7
     - rising edge of ``degrade_request_i``
   * - ``RECOVERY``
     - 8
     - rising edge of ``recovery_remap_i``
   * - ``SKEW_ERROR``
     - 9
     - rising edge of ``rx_skew_error_i``
   * - ``LINK_UP``
     - 10
     - the link state entering active
   * - ``LANE_LOST``
     - 11
     - a lane newly counted lost, a rising edge of any bit of ``lane_lost_i``
   * - ``LANES_SHORT``
     - 12
     - rising edge of ``lanes_short_i``

Counters
--------

Every counter is 32 bits, resets to zero and stops at 0xFFFFFFFF. Writing 1 to
a bit clears it, so writing the value read, or all ones, clears the counter.
A counter is updated in the second cycle after its event reaches the register
block. A write to a counter in the cycle of its update wins, and that update
is lost. Received flit types and errors come from the verdict of each received
flit, and received slots only from verdicts that deliver their slots.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - counts
   * - 0x100
     - ``CNT_TX_FLITS``
     - flits sent
   * - 0x104
     - ``CNT_TX_NOP``
     - NOP flits sent
   * - 0x108
     - ``CNT_TX_CONTROL``
     - control flits sent
   * - 0x10C, 0x110, 0x114
     - ``CNT_TX_SLOTS_REQ``, ``_RSP``, ``_FLUSH``
     - valid slots sent per class
   * - 0x118
     - ``CNT_RX_FLITS``
     - flits received, every verdict
   * - 0x11C
     - ``CNT_RX_NOP``
     - clean NOP flits received
   * - 0x120
     - ``CNT_RX_CONTROL``
     - clean control flits received
   * - 0x124, 0x128, 0x12C
     - ``CNT_RX_SLOTS_REQ``, ``_RSP``, ``_FLUSH``
     - valid slots delivered per class
   * - 0x130
     - ``CNT_UNCORRECTABLE``
     - uncorrectable flits
   * - 0x134
     - ``CNT_CRC``
     - CRC errors after correction
   * - 0x138
     - ``CNT_SEQ``
     - sequence errors
   * - 0x13C
     - ``CNT_VIRAL``
     - flits with the partner's viral bit
   * - 0x140
     - ``CNT_PROTOCOL``
     - protocol errors
   * - 0x144
     - ``CNT_EPISODES``
     - containment causes other than a time-out
   * - 0x148
     - ``CNT_DISCARDED``
     - media response slots discarded
   * - 0x14C
     - ``CNT_SWITCHES``
     - lane map switches, rising edges of ``switch_done_i``
   * - 0x150
     - ``CNT_RECOVERY``
     - recovery remaps, rising edges of ``recovery_remap_i``
   * - 0x154
     - ``CNT_DEGRADE``
     - degrade requests, rising edges of ``degrade_request_i``
   * - 0x180 + 4l
     - ``CNT_CORRECTED_l``
     - corrected codewords attributed to physical lane ``l``, from every
       verdict
