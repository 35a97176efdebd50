SSC-DSD code
============

Every flit is protected by eight interleaved Reed-Solomon codewords and a
CRC-32. The code corrects one wrong symbol in each codeword and detects two.
Because eight consecutive bytes on one lane always fall in eight different
codewords, any single-lane burst of up to 57 bits is corrected. The CRC is
checked after correction, so a triple-symbol error that the code miscorrects
is still caught by the flit check.

The encoder (``fer_fec_enc``) and the decoder (``fer_fec_dec``) implement the
code, and ``fer_gf_pkg`` holds the field arithmetic and the constants derived
from it as constant functions.

Field and generator
-------------------

Symbols are elements of GF(2^8) built on the primitive polynomial
x^8 + x^4 + x^3 + x^2 + 1 (``0x11D``), with the primitive element alpha = x
(``0x02``). Each codeword is a systematic RS(32,29) codeword, shortened from
RS(255,252), with generator

   g(x) = (x + 1)(x + alpha)(x + alpha^2) = x^3 + 0x07 x^2 + 0x0E x + 0x08

and minimum distance 4. The first consecutive root is alpha^0. This is the
code that the Python package galois builds as ``ReedSolomon(255, 252, c=0)``
and uses shortened with 29 message symbols.

Interleave
----------

Flit byte ``i`` (0 to 255) is symbol position ``p = i div 8`` of codeword
``j = i mod 8``. Position ``p`` holds the coefficient of x^(31-p), so the
codeword read in position order starts with the highest degree.

.. list-table::
   :header-rows: 1

   * - positions
     - flit bytes
     - contents
   * - 0 to 27
     - 0 to 223
     - header, link control and slots
   * - 28
     - 224 to 231
     - slot bytes in codewords 0 to 3, CRC bytes in codewords 4 to 7
   * - 29 to 31
     - 232 to 255
     - check symbols

The CRC bytes 228 to 231 are therefore data symbols of codewords 4 to 7. The
check symbols are the remainder of m(x) x^3 modulo g(x), where m(x) holds
positions 0 to 28, with position 29 the coefficient of x^2.

Encoder
-------

The encoder takes a flit whose bytes 0 to 227 are valid and ignores bytes 228
to 255. It takes a new flit when it is empty or in the cycle in which the
framer takes its beat 3, and offers beat 0 from a register in the next cycle,
so flits leave back to back when the framer takes a beat every cycle.

The CRC and the check bytes are computed in two stages while beats 0 to 2
leave. The first stage forms the CRC contribution of each beat and the parity
of every codeword over its data symbols, with the CRC symbols of codewords 4
to 7 taken as zero. The second stage adds the four CRC terms to the CRC of an
all-zero flit, and adds the CRC bytes' share of the parity of codewords 4 to
7. Both codes are linear, so the split is exact. Beat 3, which carries bytes
192 to 227, the CRC and the check bytes, is offered no earlier than three
cycles after beat 0, by which time both stages have settled.

Decoder
-------

Syndromes
~~~~~~~~~

The decoder forms the three syndromes S0, S1 and S2 of each codeword, where
S_k is the received codeword evaluated at alpha^k. Beat ``b`` holds positions
``8b`` to ``8b+7`` of every codeword, so the syndromes are accumulated by
Horner's rule over the beats: S_k is multiplied by alpha^(8k) and the
contribution of the beat's eight symbols is added. Beat 0 starts a new sum.
Beats arrive in order 0 to 3, and cycles without ``beat_valid_i`` may fall
anywhere. The framer may abandon a flit after losing alignment and deliver
beat 0 of another. The abandoned flit then produces no output, and the flit
check sees it as a sequence gap.

Correction rule
~~~~~~~~~~~~~~~

Each codeword is judged by its syndromes alone.

.. list-table::
   :header-rows: 1

   * - condition
     - status
     - action
   * - S0, S1 and S2 all zero
     - ``CW_CLEAN``
     - none
   * - S0, S1 and S2 all nonzero, S1 S1 = S0 S2, and S1 / S0 = alpha^e with
       ``e`` from 0 to 31
     - ``CW_CORRECTED``
     - S0 is added to position ``31 - e``
   * - any other case
     - ``CW_UNCORRECTABLE``
     - none, the codeword is passed on as received

The locator S1 / S0 is formed as S1 times the inverse of S0, from a 256-entry
inverse table, and is compared with alpha^(31-p) for all 32 positions at
once. ``flit_uncorrectable_o`` is set when any codeword is uncorrectable.
Every codeword at distance 2 from a codeword is detected. A codeword with
three wrong symbols may be corrected to another codeword, which the CRC
check then rejects.

Report
~~~~~~

``report_o`` (``dec_report_t``) holds, for each codeword ``j``:

.. list-table::
   :header-rows: 1

   * - field
     - contents
   * - ``status[j]``
     - ``cw_status_e`` as in the table above
   * - ``syndrome[j][k]``
     - S_k, for every status
   * - ``position[j]``
     - corrected position, zero unless the status is ``CW_CORRECTED``
   * - ``lane[j]``
     - physical lane of the corrected symbol, zero unless the status is
       ``CW_CORRECTED``

Lane attribution
~~~~~~~~~~~~~~~~

A corrected symbol at position ``p`` came from logical lane ``p mod 8`` at x8
and from logical lane ``p mod 4`` at x4. Logical lane ``k`` is the ``k``-th
set bit, counting up from lane 0, of ``beat_map_i``, which has eight set bits
at x8 and four at x4. The report gives the physical lane. The map must be the
same on all four beats of a flit.

Latency
~~~~~~~

The corrected flit, ``flit_uncorrectable_o`` and ``report_o`` are visible
exactly two cycles after beat 3 was visible at the input, whether or not a
symbol was corrected. The syndromes including beat 3 are registered at the
end of the first cycle, and the correction is registered at the end of the
second. Beat 0 of the next flit may arrive in the cycle right after beat 3,
because the correction reads the held flit and syndromes before the new beat
overwrites them. ``flit_valid_o`` is high for one cycle per flit and the
outputs hold until the next flit.

Viral correction
----------------

The framer sets the viral bit of a flit that is already encoded by XORing
``fer_gf_pkg::viral_flip_mask()`` into it. The mask sets flit bit 14 (byte 1,
value ``0x40``) and changes the CRC and the check bytes by the amounts that
this bit causes, so a valid flit with viral clear becomes the valid flit with
viral set. The nonzero bytes of the mask are:

.. list-table::
   :header-rows: 1

   * - bytes
     - values
   * - 1
     - ``40``
   * - 228 to 231
     - ``c7 e4 c5 80``
   * - 233, 241, 249
     - ``b5 c4 31``
   * - 236 to 239
     - ``6f 86 61 a7``
   * - 244 to 247
     - ``de 11 c2 53``
   * - 252 to 255
     - ``76 73 66 74``

Verification
------------

The codec test (``fec`` in ``make test``) runs the encoder and the decoder
against vectors that ``dv/unit/fec/gen_vectors.py`` writes into the build
folder before the simulation. The generator encodes with galois and zlib,
confirms that galois builds the generator above, and computes every expected
decoder result from the syndromes with galois arithmetic. The testbench
compares:

- every encoder beat with the galois codeword, with the framer taking beats
  every cycle (where no bubble is allowed between flits), at random and every
  second cycle;
- every decoder output with the generator's corrected flit, flag and report,
  and its timing with the two-cycle latency, with random idle cycles between
  beats and back-to-back flits;
- the viral mask with the galois encoding of the same flit with viral set;
- the CRC of every decoder output, which must fail exactly where the
  generator says it does;
- both units after a reset in the middle of a flit, and the decoder after
  flits abandoned after one to three beats.

.. list-table:: Decoder vectors
   :header-rows: 1

   * - kind
     - vectors
     - expectation
   * - clean flits, x8 and x4
     - 60
     - passed unchanged
   * - one symbol error at every position of every codeword, once at x8
       and once under a random x4 map
     - 512
     - corrected, lane reported
   * - one error in each of the eight codewords
     - 40
     - corrected
   * - single-lane bursts of up to 57 bits, at every bit offset of every
       lane, at x8 and x4
     - 768
     - corrected
   * - bursts straddling two flits (the pair of flits counted)
     - 96
     - both corrected
   * - two symbol errors in one codeword
     - 150
     - uncorrectable
   * - three random symbol errors in one codeword
     - 150
     - as the rule gives, mostly uncorrectable
   * - three of the four symbols of a weight-4 codeword
     - 150
     - miscorrected, CRC fails
