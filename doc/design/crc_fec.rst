CRC and FEC units
=================

Each port has two ``lmg_crc`` and two ``lmg_fec`` instances. On transmit, the CRC generator
writes the CRC-64 into bytes 240 to 247 of every flit and the FEC encoder then writes the
Reed-Solomon parity into bytes 248 to 255. On receive, the FEC decoder corrects the flit and the
CRC checker hands it on as one whole flit with a good bit. Both units take one half-flit (1,024
bits) per cycle and are fully pipelined, so they never stall.

The CRC is CRC-64/XZ over bytes 0 to 239: the ECMA-182 polynomial 0x42F0E1EBA9EA3693, reflected,
with initial value and final XOR all ones. The result is stored little-endian, so result bits 7:0
are in byte 240. The FEC is four byte-interleaved RS(64,62) codewords, shortened from
RS(255,253) over GF(2^8) with field polynomial 0x11D, alpha = 0x02 and generator roots alpha^0
and alpha^1. Codeword j (0 to 3) is made of flit bytes 4k + j for k = 0 to 63, symbol k being
the coefficient of x^(63-k). Its parity symbols are bytes 248 + j and 252 + j. A burst of up to
four bytes touches each codeword at most once, so it is always corrected.

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rtl/lmg_crc.sv``
     - CRC generator (``Check = 0``) and checker (``Check = 1``)
   * - ``rtl/lmg_fec.sv``
     - RS encoder (``Decode = 0``) and decoder (``Decode = 1``)

Both files need only ``rtl/lmg_pkg.sv``. The parallel CRC matrix, the GF(2^8) constant
multipliers and the GF(2^8) logarithm table are computed by constant functions during
elaboration, so there is no generated file.

Ports
-----

.. list-table:: ``lmg_crc #(parameter bit Check = 1'b0)``
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     - Core clock, active-low asynchronous reset
   * - ``in_half``
     - in
     - ``lmg_half_t``
     - Half-flits in
   * - ``in_bad``
     - in
     - ``logic``
     - Checker only. FEC uncorrectable flag, sampled with the second half
   * - ``out_half``
     - out
     - ``lmg_half_t``
     - Generator only. Halves out, CRC in bytes 240 to 247 of the second half
   * - ``out_flit``
     - out
     - ``lmg_rx_flit_t``
     - Checker only. Whole flit, one cycle per flit
   * - ``out_ctl``
     - out
     - ``lmg_rx_ctl_t``
     - Checker only. Header (flit bits 47:0) of a good flit, valid with ``out_flit``
   * - ``crc_error``
     - out
     - ``logic``
     - Checker only. Pulse with ``out_flit`` when the CRC does not match and ``in_bad`` was low

.. list-table:: ``lmg_fec #(parameter bit Decode = 1'b0)``
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     - Core clock, active-low asynchronous reset
   * - ``flag_only``
     - in
     - ``logic``
     - Decoder only. Detect only, correct nothing
   * - ``in_half``
     - in
     - ``lmg_half_t``
     - Half-flits in
   * - ``out_half``
     - out
     - ``lmg_half_t``
     - Encoder: halves with parity in bytes 248 to 255. Decoder: corrected halves, back to back
   * - ``out_uncorrectable``
     - out
     - ``logic``
     - Decoder only. Valid with the second half out
   * - ``out_corrected``
     - out
     - ``logic``
     - Decoder only. Pulse with the second half out when at least one symbol was corrected

Outputs that a mode does not use are tied to zero.

Latency
-------

Latency is counted from the clock edge that samples a half on ``in_half`` to the first clock
edge at which the result is on the outputs.

.. list-table::
   :header-rows: 1

   * - Unit and mode
     - From
     - To
     - Cycles
   * - CRC generator
     - Any half in
     - Same half out
     - 2
   * - CRC checker
     - Second half in
     - ``out_flit``, ``out_ctl``, ``crc_error``
     - 3
   * - FEC encoder
     - Any half in
     - Same half out
     - 2
   * - FEC decoder
     - Second half in
     - Corrected first half out
     - 4
   * - FEC decoder
     - Second half in
     - Corrected second half, ``out_uncorrectable``, ``out_corrected``
     - 5

With halves back to back, the receive path from the first half into the decoder to ``out_flit``
of the checker takes 1 + 5 + 3 = 9 cycles. The transmit path from a half into the CRC generator
to the same half out of the encoder takes 4 cycles.

CRC generator
-------------

A reflected CRC is linear in its input bits and in its start value, so the register after a
1,024-bit block is the XOR of one 64-bit column per set data bit and a 64 x 64 matrix applied to
the start value. Loading a start value is the same as XORing it into the first 64 bits of the
block, so one set of columns serves both. The columns are computed at elaboration by stepping
the bit-serial register, and each register bit is a masked XOR reduction (``^(data & mask)``),
which synthesis maps to a balanced tree.

Half 1 covers only 896 bits (bytes 128 to 239). It is shifted up by 128 bit positions into the
tail of the block, so both halves use one set of data columns. Bytes 240 to 255 of the input are
ignored.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Four group terms, one per 256-bit group of the (shifted) half, each a 64-bit XOR of at
       most 256 inputs
   * - 2
     - Fold the group terms with the start value (all ones for half 0) or the state carried from
       half 0 (half 1). Half 0 updates the carried state. Half 1 gets the final XOR and the CRC
       is written into bytes 240 to 247

Half 0 leaves unchanged and with the same latency as half 1, so the halves stay back to back.
Bytes 248 to 255 pass through. Bubbles between flits are allowed. The carried state is updated
only by a first half, so bubbles between the halves would also be tolerated, although the
transmit pipeline never makes them.

CRC checker
-----------

The checker shares stages 1 and 2 with the generator and adds a third stage that compares the
computed CRC with bytes 240 to 247 of the received flit. The first half is kept in a holding
register until its second half has passed stage 2, so bubbles are allowed between and around
the halves. The whole flit is then handed on with

``good = (CRC matches) && !in_bad``

and ``out_ctl`` carries the header of the flit only when ``good`` is set. ``crc_error`` pulses
for a mismatch only when ``in_bad`` is low, so a flit that the FEC already rejected is counted
once. A second half that arrives without a first half is dropped without any output. A first
half followed by another first half is replaced by the newer one.

FEC encoder
-----------

The parity of a codeword is the remainder of m(x) x^2 modulo g(x) = x^2 + 3x + 2, which is a
linear function of the data symbols. Each half computes its own remainder as if its symbols were
at x^31 down to x^0 (the parity bytes of half 1 are masked out). The half 0 remainder is then
moved up by x^32 with four constant multiplications and carried to half 1.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Remainder of the half per codeword: two symbols, each a sum of 32 constant GF(2^8)
       products (one XOR tree of at most 256 inputs per bit)
   * - 2
     - Half 0: remainder times x^32 modulo g(x), kept as the carried term. Half 1: carried term
       plus remainder, written into bytes 248 to 255

GF(2^8) arithmetic follows "Cryptographic Implementations for FPGA", section 2.1: addition is
XOR and a product is reduced modulo the field polynomial. Every product in these units has one
constant operand, so each is the parallel multiplier of its section 2.1.2, reduced to an XOR
network.

FEC decoder
-----------

The decoder computes the syndromes S0 = r(1) and S1 = r(alpha) of each codeword. A single error
of value e at symbol k gives S0 = e and S1 = e alpha^(63-k), so
log(S1) - log(S0) = 63 - k (modulo 255). The partial syndromes of half 0 are computed when it
arrives and held with its data until the second half arrives, so bubbles are allowed between and
around halves.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1, syndrome
     - Syndromes of half 1, plus the held syndromes of half 0 (S1 of half 0 scaled by alpha^32)
   * - 2, locator
     - Logarithm table lookups and d = log(S1) - log(S0) modulo 255, formed as a subtraction and
       a parallel subtraction minus one, selected by the borrow
   * - 3, evaluation
     - Error value S0, error position k = 63 - d as a one-hot over 64 symbols, and the decision
       per codeword
   * - 4, correction
     - XOR the error value into the selected symbol, register half 0 for output and keep half 1
       for the next cycle

A codeword is decided as follows.

.. list-table::
   :header-rows: 1

   * - S0
     - S1
     - Condition
     - Result
   * - 0
     - 0
     -
     - No error
   * - nonzero
     - nonzero
     - d is 0 to 63
     - Symbol 63 - d corrected by S0
   * - nonzero
     - nonzero
     - d is 64 to 254 (outside the shortened code)
     - Uncorrectable
   * - 0
     - nonzero
     -
     - Uncorrectable
   * - nonzero
     - 0
     -
     - Uncorrectable

A flit with any uncorrectable codeword is handed on as received (nothing is corrected) with
``out_uncorrectable`` set. Otherwise ``out_corrected`` is set when at least one symbol was
changed. The two flags are never set together. With ``flag_only`` high, any nonzero syndrome
marks the flit uncorrectable and nothing is corrected. ``flag_only`` is read in stage 3, so you
should change it only while the decoder is empty.

Two symbol errors in one codeword are beyond the code. In about three cases out of four they
are flagged uncorrectable. In the rest the syndromes point at a valid position and the codeword
is miscorrected, exactly as a software decoder does, and the CRC check then rejects the flit.

A second half that arrives without a first half is dropped without any output, so a receive
framing slip never produces a half-flit pair on the output.

Resources and timing
--------------------

Each pipeline stage is at most one XOR tree of 256 inputs, one 8-bit table lookup with an 8-bit
subtraction, or one 64-bit comparison. Yosys generic synthesis (``synth -flatten``) of each unit
alone gives the figures below. Logic depth is the longest path in generic gates between
registers.

.. list-table::
   :header-rows: 1

   * - Unit and mode
     - Cells
     - Flip-flops
     - Logic depth
   * - CRC generator
     - 22,289
     - 2,372
     - 11
   * - CRC checker
     - 25,481
     - 5,513
     - 11
   * - FEC encoder
     - 7,327
     - 2,180
     - 9
   * - FEC decoder
     - 24,399
     - 9,787
     - 22

The decoder carries the whole flit through its four stages, which accounts for most of its
flip-flops. These figures come from generic gates, not from the ASAP7 flow.

Verification
------------

The unit testbenches are ``dv/unit/crc/tb_crc.sv`` and ``dv/unit/fec/tb_fec.sv``. Their vectors
come from ``gen.py`` in the same folder. The CRC vectors come from a bitwise CRC-64/XZ model
that is checked against the standard check value 0x995DC9BBDF1939FA for "123456789". The RS
vectors come from reedsolo and every encoding, decoding and syndrome test is repeated with
galois. Each testbench checks exact data, flags and latency, and covers the following cases:

* CRC generator: 600 random flits plus all-zero and all-one flits, with gaps between flits.
* CRC checker: good flits, every single-bit flip in bytes 0 to 255 (flips in bytes 248 to 255
  must stay good), random multi-byte corruptions, ``in_bad`` forcing a flit bad, bubbles between
  and around halves, lone second halves and repeated first halves.
* FEC encoder: 400 random flits with garbage in the parity bytes.
* FEC decoder: a single-symbol error at each of the 64 positions of each codeword, one error in
  every codeword at once, a 4-byte burst at every offset, 500 flits with two errors in one
  codeword, flag-only mode, bubbles, lone second halves and repeated first halves.
* Generator into checker and encoder into decoder, with hits between the two.
* A reset in mid-flit, with a lone second half in the first cycle after it.

Run them with ``make test``, or by hand::

    build/venv/bin/python dv/unit/crc/gen.py build/unit_crc/vectors
    verilator --binary --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique \
      -f dv/unit/crc/files.f --top-module tb_crc -Mdir build/unit_crc
    build/unit_crc/Vtb_crc +verilator+rand+reset+2 +verilator+seed+1 \
      +vectors=build/unit_crc/vectors

and the same with ``fec`` in place of ``crc``.
