Microarchitecture
=================

Ferrierite-LL is built from eight units around two pipelines. The transmit
pipeline runs from the media response stream through the packer, the encoder
and the transmit framer to the PHY. The receive pipeline runs from the PHY
through the receive framer, the decoder and the flit check into the slot
buffer, which feeds the media request stream. Containment, reconfiguration and
the register block sit beside the pipelines and steer them.

.. code-block:: text

   media rsp --> fer_tx_packer --> fer_fec_enc --> fer_lane_tx --> phy tx
                    ^   ^                              ^
                    |   +---- fer_contain ------------+ (viral)
                    |            ^    |
   media req <-- fer_rx_unpack <-- fer_rx_check <-- fer_fec_dec <-- fer_lane_rx <-- phy rx
   commit    <--/   (fer_rx_credit)     |                                  |
                                  fer_reconfig <---------------------------+
                                  fer_csr (apb4, counters, error log)

Shared definitions live in ``fer_pkg`` (flit layout, enums, structs, widths)
and ``fer_gf_pkg`` (field arithmetic, code constants, CRC). Every module
includes ``fer_assert.svh`` for its assertion macros.

Conventions
-----------

A flit is held as a 2048-bit vector in which byte ``i`` occupies bits
``8i+7`` down to ``8i``. Beat ``b`` of a flit is bits ``512b+511`` down to
``512b``, so it holds bytes ``64b`` to ``64b+63``. Multi-byte fields are
little-endian within their bytes, and packed structs in ``fer_pkg`` map onto
the vector directly (for example ``flit_hdr_t'(flit[31:0])``).

Cycle numbers in this chapter count from the cycle in which the last word of a
received flit is valid on the receive pins of the last lane to deliver it
(cycle 0). "Visible in cycle n" means that a register output carries the value
during cycle n.

Unit boundaries
---------------

Each unit keeps to the latency below, so that the budgets of the requirements
hold at the top without one unit borrowing from another.

.. list-table::
   :header-rows: 1

   * - unit
     - input
     - output
     - latency
   * - ``fer_lane_rx``
     - last word on the pins (cycle 0)
     - last beat of the flit visible on ``beat_*_o``
     - 2 cycles (visible in cycle 2)
   * - ``fer_fec_dec``
     - last beat visible
     - corrected flit and report visible on ``flit_*_o``
     - 2 cycles (visible in cycle 4), whether or not a symbol is corrected
   * - ``fer_rx_check``
     - flit visible
     - verdict, slots and aligned report visible
     - 2 cycles (visible in cycle 6)
   * - ``fer_rx_unpack``
     - verdict visible
     - first slot on ``media_req_valid_o``
     - 4 cycles with the buffer empty and ready high (visible in cycle 10)
   * - ``fer_contain``
     - verdict visible
     - ``tx_viral_o``
     - same cycle (combinational from the verdict register)
   * - ``fer_lane_tx``
     - ``viral_i`` high
     - viral in the next header loaded into the output register
     - header on the pins one cycle after the load
   * - ``fer_tx_packer`` to pins
     - slot accepted on the media response stream
     - first word of its flit on the pins
     - at most 6 cycles with the PHY ready 15 cycles in 16

Transmit pipeline
-----------------

The packer forms one whole flit at a time (bytes 0 to 227, the rest zero) and
offers it to the encoder on ``flit_valid_o``/``flit_ready_i``. Unlike the
ports, this offer is not stable until taken: the packer keeps binding slots
and credit returns to it until the cycle in which the encoder takes it. The encoder
takes a flit in the cycle in which the last beat of the previous flit is
taken by the framer, or whenever it is empty, and offers beat 0 registered in
the next cycle. It fills the CRC (bytes 228 to 231) and the check bytes
(232 to 255) into beat 3, computing them while beats 0 to 2 leave, and offers
beats on ``beat_valid_o``/``beat_ready_i`` with ``beat_idx_o``. The framer
takes one beat per cycle at x8 and one every two cycles at x4, only in cycles
in which the PHY takes a word and no marker is due, and loads it into the
output register, so a word taken in cycle t is on the pins in cycle t+1. The
PHY's ready arrives a cycle ahead and is registered in the framer, so the
whole transmit handshake starts from that register.

``flit_due_o`` of the framer gives the number of cycles, counting the PHY as
ready throughout, until the framer takes beat 0 of the next flit (0 means the
current cycle). The packer opens its accept window from it, so that a slot
accepted in cycle t goes into a flit whose beat 0 is taken by cycle t+5 even
with one PHY gap. The window is at least three cycles per flit at both widths,
so three slots can be bound to every flit. The containment unit asks for
control flits only in sync, while the packer discards and its staging is
empty, so a staged slot never waits behind a control flit. ``fer_link``
asserts this (``control_flit_while_discarding_a``).

The viral bit is set by the framer alone. When ``viral_i`` is high as beat 0
of a flit is loaded into the output register, the framer sets the header's
viral bit and XORs the fixed correction ``fer_gf_pkg::viral_flip_mask()`` into
the CRC and check bytes of beat 3 of the same flit. The correction is exact
because both codes are linear, so the flit stays a valid codeword. The packer
always builds headers with viral clear.

Receive pipeline
----------------

The receive framer locks each lane on its alignment markers, writes words into
an 8-word deskew FIFO per lane in cycle 0, and in cycle 1 reads the lanes of
the active receive map together, remaps them to logical lanes and loads the
512-bit beat register. ``beat_map_o`` gives the receive map of the flit, so
that the decoder can attribute a corrected symbol to its physical lane.

The decoder accumulates the three syndromes of all eight codewords beat by
beat, holds the flit, and corrects in the two cycles after the last beat. A
codeword is clean when all three syndromes are zero. It is corrected when
``S0``, ``S1`` and ``S2`` are all nonzero, ``S1 * S1 == S0 * S2`` and the
locator ``S1 / S0`` is ``alpha^k`` with ``k`` below 32. The symbol at position
``31 - k`` then gets ``S0`` added. Anything else makes the flit
uncorrectable.

The flit check computes the CRC of the corrected flit, compares the sequence
with the expected one, decodes the header and link-control field and
registers the verdict with the three slots. ``deliver`` in the verdict is set
for a clean payload or NOP flit received while the link is active, and only
then are slots written and credit returns taken.

Credits
-------

``fer_rx_credit``, inside the unpacker, keeps per class the credits owned, the
entries held and the returns pending. ``class_room_o`` is owned minus held
minus pending, the number of slots the partner may still send, and the flit
check flags a flit that carries more slots of a class than its room as a
protocol error. The packer takes pending returns when it forms a flit
(``return_take_o`` with the counts it inserted, at most 255 per class).
