Security unit
=============

``lmg_sec`` adds AES-256-GCM to one port in the security build. On transmit it sits between
``lmg_tx_pack`` and ``lmg_replay``, so the replay RAM keeps ciphertext and a replayed flit
reuses no counter. On receive it sits between the CRC check and ``lmg_rx_order``. Only data
flits are encrypted. Header ACK, NAK, credit and resync fields change on replay, so they stay
outside the tag and are protected by the CRC alone. The AES rounds follow the iterative
one-round AES of *Cryptographic Implementations for FPGA* (section on AES), unrolled here into
one round per pipeline stage. GHASH uses the parallel polynomial-basis multiplier of the same
document (section on GF(2^m) arithmetic).

Each direction has eight 14-stage AES-256 pipelines (16 blocks per flit slot) and eight
GF(2^128) multipliers. A flit needs 14 blocks, E(J0) and 13 counter blocks, and 16 GHASH blocks.
Keystream depends only on the key, the salt and the extended sequence, so it is generated ahead
and the data path adds one XOR.

Files
-----

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rtl/lmg_sec_pkg.sv``
     - Constants, block layout functions, S-box table function, GF(2^128) helpers
   * - ``rtl/lmg_sec.sv``
     - Top level of one port
   * - ``rtl/lmg_sec_regs.sv``
     - Register window
   * - ``rtl/lmg_sec_keys.sv``
     - Key expansion, H and its powers, one shared sequential engine for the four key slots
   * - ``rtl/lmg_sec_keystream.sv``
     - Eight AES pipelines with request and stream assembly, stalled as a whole
   * - ``rtl/lmg_sec_aes_pipe.sv``, ``rtl/lmg_sec_aes_round.sv``, ``rtl/lmg_sec_sbox.sv``
     - One unrolled pipeline, one round, one S-box
   * - ``rtl/lmg_sec_ghash.sv``, ``rtl/lmg_sec_ghash_mul.sv``
     - Two-pass GHASH of one flit, two-stage multiplier
   * - ``rtl/lmg_sec_tx.sv``, ``rtl/lmg_sec_rx.sv``
     - Transmit and receive paths

``lmg_sec_pkg.sv`` must be listed in ``rtl/lmg_sec.f`` after ``lmg_pkg.sv``, followed by the
other ``lmg_sec_*`` files.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     - Core clock, asynchronous active-low reset
   * - ``link``
     - in
     - ``lmg_link_ctl_t``
     - Only ``reinit`` is used
   * - ``tx_in``, ``tx_in_ready``
     - in, out
     - ``lmg_tx_flit_t``, ``logic``
     - Plaintext data flit from ``lmg_tx_pack``
   * - ``tx_out``, ``tx_out_ready``
     - out, in
     - ``lmg_tx_flit_t``, ``logic``
     - Ciphertext data flit with tag and key slot, to ``lmg_replay``
   * - ``rx_in``
     - in
     - ``lmg_rx_flit_t``
     - Whole flit from the CRC check, at most one every other cycle
   * - ``rx_out``
     - out
     - ``lmg_rx_flit_t``
     - Decrypted flit to ``lmg_rx_order``, ``good`` cleared on a tag failure
   * - ``release_seq``, ``top_seq``, ``hole_seq``
     - in
     - ``logic [9:0]``
     - Reorder pointers for the extended sequence and the hole look-ahead
   * - ``reg_req``, ``reg_rsp``
     - in, out
     - ``lmg_reg_req_t``, ``lmg_reg_rsp_t``
     - Security register window, answered one cycle after the request
   * - ``irq``
     - out
     - ``logic``
     - Any enabled bit of ``IRQ_STATUS``
   * - ``tag_error``
     - out
     - ``logic``
     - Pulse per data flit dropped for a bad tag or an invalid key slot

Transmit
--------

The transmit path keeps a 64-bit extended sequence that starts at 0 after reset or
re-initialization and counts every data flit taken, so the sequence wrap is counted. The
keystream generator runs up to ten flits ahead of it under the selected slot and parks finished
streams in a two-entry queue. When that queue is full the whole AES array stalls, which keeps
the look-ahead storage at two streams. A slot switch, a transmit key load or a
re-initialization throws the look-ahead away and starts it again.

A flit is taken when its keystream is at the head of the queue and the first hash stage is
free. In that cycle the 13 data slots are XORed with the keystream and the first GHASH pass
multiplies eight blocks. In the next cycle the second pass multiplies the other eight and the
first pass is reduced and summed. In the third cycle the second pass is reduced and summed with
the first and with E(J0), which gives the tag in slot 13 of ``tx_out``. ``tx_out`` is
therefore valid two cycles after the ``tx_in`` handshake, against zero in a build without
security. The unit takes one flit every two cycles, which is the link rate. ``tx_in_ready`` is
low while the selected transmit slot is not valid, so after a re-initialization only null
flits are sent until software has loaded a new transmit key.

Receive
-------

The receiver rebuilds the extended sequence of every arriving flit from its 10-bit sequence,
``release_seq`` and its own count of release wraps. A sequence less than 512 ahead of release
belongs to the current or next wrap, and one behind release to the current or previous wrap.
Good flits enter a 16-entry queue in arrival order. Flits that failed the CRC are not queued,
because the reorder unit ignores them. The head flit starts when its keystream is found in one
of three places:

* the look-ahead queue, which runs up to ten flits ahead of the highest sequence seen under the
  slot of the last data flit,
* the hole stream, generated for ``hole_seq`` while ``top_seq`` differs from ``release_seq``,
* the demand stream, requested for the head flit when neither of the others can serve it.

A flit that starts goes through the same two hash passes as on transmit, and the computed tag
is compared with slot 13 in the third cycle. ``rx_out`` is registered, so an in-order flit
whose keystream is ready leaves four cycles after it arrives on ``rx_in``. A null flit and a
flit that failed the CRC pass unchanged. A data flit whose key slot is not valid is dropped like
a tag failure. A null flit at the head of the queue is dropped when another flit waits behind
it, because the flit behind moves the reorder pointers as far. This lets a backlog shrink.

Note that flits leave at most one every two cycles, which is also the highest arrival rate.
A flit that waits for a demand stream (about 18 cycles) leaves the flits behind it queued, and
that backlog shrinks only in flit slots without a good data flit. The first flit under a newly
used key slot and a replay that is not the oldest hole both wait this way. The queue holds 16
flits and an assertion flags an overflow.

Keys
----

Software writes the key words and the salt of a slot and then writes 1 to its ``LOAD``
register. The key engine expands the key one round key per cycle, encrypts the zero block one
round per cycle for H, and multiplies up H^2 to H^16 with one multiplier, about 60 cycles in
all. The slot reads as not valid from the load until the engine finishes. Loads of several slots
are served in slot-index order. Round keys and powers of H are kept in registers for both slots
of both directions, because every pipeline stage and multiplier selects its slot per block.

A re-initialization (``link.reinit``) clears every slot of the port in both directions, the
staged key words and salts, the look-ahead and the extended sequences. Keys also reset with the
core. Load the receive keys before the peer starts to send under them, since a data flit under
an invalid slot is dropped and counted as a tag error.

You may rewrite a transmit slot only while it is not selected and ``STATUS`` shows it free. A
slot is free when no data flit has been sent under it since the last re-initialization, when a
cumulative ACK from the peer (an ACK header on a CRC-good received flit) has passed the last
sequence sent under it, or when 256 later flits have been sent, which the replay window allows
only after that sequence has been acknowledged.

Verification
------------

The unit testbench ``tb_sec`` takes its expected ciphertexts and tags from the AESGCM class of
the Python ``cryptography`` package (``gen.py``) and checks the design against them. It runs
1,100 flits under slot 0 across the sequence wrap, 140 flits under slot 1 after a slot switch,
and 20 flits under a new key after a re-initialization, on transmit (with random
``tx_out_ready``) and receive together. On receive it corrupts one ciphertext bit and one tag
bit, loses two flits and delivers them later out of order, passes a null flit, and sends a data
flit before a key is loaded. A small pointer model of the reorder unit drives ``release_seq``,
``top_seq`` and ``hole_seq``.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Result
   * - Transmit, ``tx_in`` handshake to ``tx_out`` valid
     - 2 cycles
   * - Receive, ``rx_in`` to ``rx_out``, keystream ready
     - 4 cycles
   * - Receive with a backlog after a slot switch or a demand stream
     - up to 39 cycles in the testbench
   * - Flits checked
     - 1,260 transmit, 1,264 receive, 3 tag errors

The security register window and the IV, AAD and tag layout are part of the interface
specification (section Security).
