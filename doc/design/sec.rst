Security unit
=============

``lmg_sec`` adds AES-256-GCM to one port in the security build. On transmit it sits between
``lmg_tx_pack`` and ``lmg_replay``, so the replay RAM keeps ciphertext and a replayed flit
reuses no counter. On receive it has two parts: GHASH beside the CRC check, and decryption with
the tag check at the in-order output of ``lmg_rx_order``, between the reorder RAM and the
unpacker. The reorder RAM therefore keeps ciphertext, as the replay RAM does. Only data
flits are encrypted. Header ACK, NAK, credit and resync fields change on replay, so they stay
outside the tag and are protected by the CRC alone. The AES rounds follow the iterative
one-round AES of *Cryptographic Implementations for FPGA* (section on AES), unrolled here into
one round per pipeline stage. GHASH uses the parallel polynomial-basis multiplier of the same
document (section on GF(2^m) arithmetic).

Each direction has eight 14-stage AES-256 pipelines (16 blocks per flit slot) and eight
GF(2^128) multipliers. A flit needs 14 blocks, E(J0) and 13 counter blocks, and 16 GHASH blocks.
Keystream depends only on the key, the salt and the extended sequence, so it is generated ahead
and the data path adds one XOR. On receive it is generated strictly in release order, so no
flit waits for keystream except after a key-slot change or a re-initialization, and nothing is
queued.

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
   * - ``rtl/lmg_sec_tx.sv``
     - Transmit path
   * - ``rtl/lmg_sec_rx_hash.sv``
     - Receive GHASH beside the CRC check, folded into the tag slot
   * - ``rtl/lmg_sec_rx.sv``
     - In-order stage: keystream in release order, stream banks, tag check, decryption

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
   * - ``rx_half``
     - in
     - ``lmg_half_t``
     - FEC-corrected half flits, as the CRC check takes them
   * - ``rx_in``
     - in
     - ``lmg_rx_flit_t``
     - Whole flit from the CRC check, three cycles after its second half
   * - ``rx_out``
     - out
     - ``lmg_rx_flit_t``
     - Flit to ``lmg_rx_order`` with slot 13 replaced by the tag XOR S, ``good`` cleared for a
       data flit under a key slot that is not valid
   * - ``stage_valid``, ``stage_body``
     - in
     - ``logic``, ``lmg_body_t``
     - Ciphertext flit presented by the reorder unit in release order
   * - ``stage_ready``
     - out
     - ``logic [1:0]``
     - Bit k: keystream for the next sequence under key slot k is ready
   * - ``verdict_pass``
     - out
     - ``logic``
     - Tag result of the flit presented in the cycle before
   * - ``plain_valid``, ``plain_body``
     - out
     - ``logic``, ``lmg_body_t``
     - Decrypted flit to the unpacker, only after a pass
   * - ``next_valid``, ``next_slot``
     - in
     - ``logic``
     - Key slot of the flit at the reorder read pointer, when known
   * - ``peek_seq``, ``peek_held``, ``peek_slot``
     - out, in, in
     - ``logic [7:0]``, ``logic``, ``logic``
     - Key slot of a held flit, for the keystream prediction
   * - ``held_slots``
     - in
     - ``logic [1:0]``
     - Bit k: the reorder RAM holds a flit under key slot k
   * - ``release_seq``
     - in
     - ``logic [9:0]``
     - Reorder release pointer, checked against the extended release by an assertion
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
     - Pulse per data flit dropped for a bad tag or an invalid key slot; two events in one
       cycle give two pulses

Transmit
--------

The transmit path keeps a 64-bit extended sequence that starts at 0 after reset or
re-initialization and counts every data flit taken, so the sequence wrap is counted. The
keystream generator runs up to ten flits ahead of it under the selected slot and parks finished
streams in a two-entry queue. When that queue is full the whole AES array stalls, which keeps
the look-ahead storage at two streams. A slot switch, a transmit key load or a
re-initialization throws the look-ahead away and starts it again. The ready that the queue
gives the generator leaves out this flush, because the re-initialization input would otherwise
reach the enable of every pipeline stage late in the cycle. A stream of the flushed epoch that
meets a full queue therefore waits one cycle and is dropped then.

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

GHASH runs on arrival, beside the CRC check. ``lmg_sec_rx_hash`` takes the FEC-corrected half
flits that ``lmg_crc`` checks. The first half gives the first hash pass (the second AAD block
and ciphertext slots 0 to 6) and the second half the second pass (the first AAD block, slots 7
to 12 and the length block). The extended sequence for the AAD is rebuilt from the 10-bit
sequence and the extended release point (see below). The hash S is ready one cycle after the
second half, and the CRC check hands over the flit two cycles later. The unit then replaces slot
13 with the tag XOR S, so the reorder RAM keeps its width and the in-order check reduces to
slot 13 = E(K, J0). A data flit under a key slot that was not valid at its first half or is not
valid when it leaves is dropped there (``good`` cleared) and counted as a tag error.

The in-order stage, ``lmg_sec_rx``, keeps the extended release point ``E(release)`` (64 bits),
which steps with every pass, and generates keystream (E(J0) and 13 counter blocks) for
``E(release)``, ``E(release) + 1`` and on, in that order and up to 43 flits ahead. Finished
streams are kept in a stream store of 32 entries, a ring in which entry i holds the stream for
``E(release) + i``. When the store is full the whole AES array stalls, so the
pipeline stages themselves hold the rest of the look-ahead. Keystream depends only on the
salt, the extended sequence and the key slot, so the store fills while the reorder head waits
on a hole. At a channel delay of 16 cycles and a flit error rate of 1e-2 the reorder head
waits 50 to 60 cycles per destroyed flit (the probe of ``make top-run-goodput``), so 25 to 30
flits queue behind a hole, and 32 stored streams let that backlog drain at one flit per cycle.
The store is described under Stream banks below. Each request carries the key slot that its
flit is expected to use: the slot of the held flit at that sequence when the reorder RAM
holds one (``peek``), otherwise the slot of the latest good data flit to arrive. When the flit
at the read pointer names another slot than its stream while no flit is under check, the stage
flushes the store and the pipelines and restarts at the release point under the right slot.
A flush keeps the entries of the flits under check. This costs about one
AES pipeline latency, once per rotation. A load of a receive key, which is allowed only for a
slot that no flit uses (see Keys), and a re-initialization flush in the same way.

``stage_ready`` bit k is set when the stream for the next sequence under slot k is stored,
behind the entries of the flits under check. The reorder unit presents a flit only then, and
can present one in every cycle. In the presentation cycle the stage compares slot 13 with
E(J0) and XORs the 13 data slots with the keystream, and in the next cycle it returns the
verdict and, after a pass only, the plaintext to the unpacker. So at most two flits are under
check, one presented and one in its verdict cycle. The head stream is dropped only on a pass,
so after a failure it is still there for the replay of the same sequence. A failure pulses
``tag_error`` and nothing of the flit reaches the unpacker. The flit presented in the cycle of
a failed verdict is withdrawn by the reorder unit (``out_valid`` falls), so the stage never
sees it, and it is presented again after the replay of the failed flit.

.. list-table::
   :header-rows: 1

   * - Choice
     - Reason
   * - GHASH at arrival, folded into slot 13
     - No RAM area for S, no added arrival latency (the hash is ready before the CRC result),
       and the in-order check is one 128-bit compare, so the in-order rate is limited only by
       keystream
   * - Verdict one cycle after the presentation, presentations back to back
     - The compare and the XOR fit in the cycle after the RAM read. The unpacker takes a whole
       flit per cycle, so a backlog drains at one flit per cycle. A failed verdict withdraws
       only the one presentation behind it, and the reorder unit holds that flit again
   * - Keystream in release order only
     - Flits reach the stage in sequence order, so one ordered look-ahead serves every flit,
       replays included. Decrypting on arrival would need keystream for any sequence in the
       256-flit window and a queue for the flits that wait for it
   * - A failed flit is NAKed again directly, not by moving the NAK frontier back
     - Moving the frontier back would NAK every hole between release and the frontier a second
       time, against the rule that each hole is NAKed once

The keystream generator issues eight counter blocks per cycle with no gap between streams. A
stream is 14 blocks, so a stream that ends inside a cycle leaves its lanes to the first blocks
of the next one, and four streams issue in seven cycles. Each lane takes the key slot of its own
stream. Sustained, the in-order stage can take 8/7 of the line rate (one flit every 1.75
cycles), and in a burst it takes one flit per cycle until the stream store is empty. A backlog
of B flits behind a hole is cleared at full rate when the store holds at least 6B/7 streams,
because the generator refills it at 4/7 of a stream per cycle while the drain takes one.

The lane assignment (the stream being issued, its block offset and the next request) is
registered before the counter blocks are formed. A request is accepted in the cycle in which
the requesting side decides on a flush, and on receive that decision comes late in the cycle
from ``stage_valid`` and the link, while the pipeline inputs must settle early for the whitening
and the first rounds. The register adds one cycle to the keystream latency and one stream to
the look-ahead. The ready of the stream store is formed without the flush for the same reason,
so a stream of the flushed epoch that meets a full store waits one cycle and is dropped then.

Stream banks
~~~~~~~~~~~~

Each stream is 1,792 bits (14 blocks). The streams lie in two one-port RAMs of 16 entries
behind ``lmg_ram_1p``, split by the parity of the ring index, which follows the parity of the
extended sequence. The key slot of each entry is kept in a 32-bit register beside them, so
``stage_ready`` and the mismatch check never wait on a RAM. The extended sequence of an entry
is not stored, because it follows from its place in the ring. With ``LMG_ASAP7_MACROS`` each
bank maps onto seven ``fakeram7_64x256`` macros, of which the store uses 16 of 64 rows. That
is 14 macros per port and 56 in the tile, in place of 59,424 flops per port.

A flit is presented in the cycle after ``stage_ready``, and it uses the stream that was offered
in that cycle. The offered entry is the one behind the flits under check, and it is known a
cycle ahead because ``stage_valid`` and the verdict both come from registers. The stage
therefore reads the offered entry in every cycle in which it offers one, and the stream is at
the bank output when the flit is presented, so the receive latency is that of the flop store.
A bank gives its word in the cycle after the read only, so the stage copies the word of every
read into a stream register (1,792 flops) and presents it from there in later cycles. It
records which entry the register holds and does not read that entry again. A pushed stream
clears the record for its own entry. While the reorder head waits on a hole, the offer stays on
one entry and costs no bank cycles. The stream is taken straight from the bank in the cycle
after a read and from the register otherwise, so the path from the bank to the tag compare
gains one select.

A finished stream goes to its bank directly unless that bank is read in the same cycle. In
that case it waits one cycle in a defer register, as in the reorder RAM. The offer moves by at
most one entry per cycle and a new stream lies at least two entries beyond it, so in the next
cycle the offer either stays, which needs no read, or reads the other bank. The deferred
stream is therefore always written in the next cycle and is never the entry offered, and the
banks never stall the generator. A flush leaves the banks as they are. Entries past the flits
under check are written again before they are offered.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Bank of the offered entry
     - Other bank
   * - Offer not in the stream register
     - Read, and a new stream for this bank goes to the defer register
     - Deferred stream, else a new stream
   * - Offer in the stream register, or no offer
     - Deferred stream, else a new stream
     - Deferred stream, else a new stream

A flit at release that meets an empty reorder RAM passes the reorder unit and the in-order
stage in two cycles after the CRC check, one more than in a build without security. The
top-level figures of the security build are in the table.

.. list-table::
   :header-rows: 1

   * - Measurement (``make top-run-latency TOP_CFG=sec``, ``make top-run-nak_latency TOP_CFG=sec``)
     - Result
     - Target
   * - Message to lanes
     - 12 to 13 cycles over 96 messages
     - at most 14
   * - Lanes to in-order delivery
     - 16 to 20 cycles over 96 messages
     - at most 22
   * - NAK received to replayed flit on the lanes
     - 19 cycles, worst of 20 NAKs
     - at most 24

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

A ``LOAD`` of a slot that a flit may still need is refused with PSLVERR and has no effect. A
transmit slot is refused while it is selected with a valid key, or while ``STATUS`` shows it
not free. A slot is free when no data flit has been sent under it since the last
re-initialization, when a cumulative ACK from the peer (an ACK header on a CRC-good received
flit) has passed the last sequence sent under it, or when 256 later flits have been sent, which
the replay window allows only after that sequence has been acknowledged. A receive slot is
refused while it is in use: a flit under it is between its first half and the reorder unit, is
held in the reorder RAM (a count per slot in ``lmg_rx_reorder``), is presented or under check,
or is the last flit released since the re-initialization. No search is needed for any of
these. The last-released rule keeps the slot of the current traffic, and of every hole before a
rotation point, loaded, because release stops at the first hole.

Verification
------------

The unit testbench ``tb_sec`` takes its expected ciphertexts, tags and E(K, J0) from the AESGCM
class of the Python ``cryptography`` package (``gen.py``) and checks the design against them.
E(K, J0) is the package's tag of an empty message without AAD. The testbench drives the receive
side as the port does: half flits into the hash, the flit three cycles later as the CRC check
output, through the real ``lmg_rx_reorder`` to the in-order stage. Every delivered flit must
carry the package's plaintext of the next extended sequence. Slot 13 of every data flit that
``rx_out`` passes to the reorder unit with a valid key must hold E(K, J0) of its extended
sequence, with the flipped bit where the tag was corrupted. Flits with a flipped ciphertext bit
are left out of that check, because the flip changes S. It
runs 1,100 flits under slot 0 across the sequence wrap, 140 flits under slot 1 after a slot
switch in both directions, 20 flits under a new key after a re-initialization, and 20 more
under slot 0 with another key after a second re-initialization, on transmit (with random
``tx_out_ready``) and receive together. Before the second re-initialization both look-ahead
queues must hold a stream under slot 0, so that only the re-initialization can throw it away.
On receive it corrupts one ciphertext bit and one tag bit of flits that the reorder unit then
presents, and checks that each fails at the in-order point, is NAKed again and is delivered
once from its replay. After the release point has passed the sequence wrap, it sends a flit
from before the wrap again, which the hash must place in the previous wrap and the reorder unit
must drop as a duplicate. It sends a null flit and a data flit before a key is loaded. It checks
PSLVERR and no effect for five refused loads (a selected transmit slot, a transmit slot that is
not free, and receive slots that hold the last flit released) and that a receive slot no longer
in use loads again. The staged salts must read back as loaded before the first
re-initialization and as zero after it. The receive path must defer at least one stream
behind a bank read and serve at least one offer from a held bank output, and assertions in
``lmg_sec_rx`` compare every presented stream with a copy of the stream that was stored. A
flit that the transmit path does not take within 2,000 cycles ends the test.

.. list-table::
   :header-rows: 1

   * - Measurement (``make build/unit_sec/Vtb_sec``, run with its vectors)
     - Result
   * - Transmit, ``tx_in`` handshake to ``tx_out`` valid
     - 2 cycles
   * - Receive, first half to plaintext at the unpacker, in order at full rate
     - 6 cycles (every flit of the 1,100 under slot 0)
   * - Receive with holes, failures and the slot switch
     - up to 480 cycles in the testbench, which waits for the NAK before it replays
   * - Flits checked
     - 1,280 transmit, 1,280 receive, 1,284 tag slots to the reorder unit, 3 tag errors, 5
       refused loads
   * - Stream banks
     - 38 streams deferred behind a bank read, 3,638 offer cycles served from a held bank
       output

The security register window and the IV, AAD and tag layout are part of the interface
specification (section Security).
