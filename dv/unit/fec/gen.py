#!/usr/bin/env python3
"""Interleaved RS(64,62) vectors for tb_fec, from reedsolo and galois."""

import os
import random
import sys

import galois
import numpy as np
import reedsolo

FLIT_BYTES = 256
NUM_CODEWORDS = 4
CODE_SYMBOLS = 64
DATA_SYMBOLS = 62
PARITY_OFFSET = 248
FLAG_FLAG_ONLY = 0x01
FLAG_UNCORRECTABLE = 0x01
FLAG_CORRECTED = 0x02
KIND_CLEAN = 0
KIND_SINGLE = 1
KIND_SPREAD = 2
KIND_BURST = 3
KIND_DOUBLE = 4
KIND_FLAG_ONLY = 5
KIND_NAMES = ["clean", "single", "spread", "burst", "double", "flag-only"]

GF = galois.GF(2**8, irreducible_poly=0x11D)
GALOIS_RS = galois.ReedSolomon(255, 253, field=GF, alpha=GF(2), c=0)
REEDSOLO_RS = reedsolo.RSCodec(nsym=2, fcr=0, prim=0x11D, generator=2, c_exp=8)


def codewords(flit):
    return [bytes(flit[j::NUM_CODEWORDS]) for j in range(NUM_CODEWORDS)]


def interleave(words):
    flit = bytearray(FLIT_BYTES)
    for j, word in enumerate(words):
        flit[j::NUM_CODEWORDS] = word
    return flit


# Words checked against galois in one batch at the end
ENCODED = []
DECODED = []
CHECKED = []


def encode_codeword(message):
    """Codeword from reedsolo, kept for the galois cross-check."""
    word = bytes(REEDSOLO_RS.encode(message))
    if len(word) != CODE_SYMBOLS:
        sys.exit(f"gen: reedsolo returned {len(word)} symbols")
    ENCODED.append((message, word))
    return word


def encode_flit(flit):
    """Flit with bytes 248..255 replaced by the parity of its four codewords."""
    words = [encode_codeword(word[:DATA_SYMBOLS]) for word in codewords(flit)]
    return interleave(words)


def decode_codeword(word):
    """Corrected codeword or None from reedsolo, kept for the cross-check."""
    try:
        result = bytes(REEDSOLO_RS.decode(word)[1])
    except reedsolo.ReedSolomonError:
        result = None
    DECODED.append((word, result))
    return result


def syndromes_zero(word):
    """True when the word is a codeword, from reedsolo, kept for the cross-check."""
    zero = REEDSOLO_RS.check(word)[0]
    CHECKED.append((word, zero))
    return zero


def cross_check():
    """Repeat every encoding, decoding and syndrome test with galois."""
    messages = GF(np.array([list(m) for m, _ in ENCODED], dtype=np.uint8))
    words = GALOIS_RS.encode(messages)
    for (message, word), other in zip(ENCODED, words):
        if bytes(other.tolist()) != word:
            sys.exit(f"gen: reedsolo and galois disagree on encoding {message.hex()}")
    print(f"gen: galois agrees on {len(ENCODED)} encodings")

    received = GF(np.array([list(w) for w, _ in DECODED], dtype=np.uint8))
    decoded, errors = GALOIS_RS.decode(received, errors=True)
    reencoded = GALOIS_RS.encode(decoded)
    for (word, result), other, count in zip(DECODED, reencoded, errors):
        other_word = bytes(other.tolist()) if count >= 0 else None
        if other_word != result:
            sys.exit(f"gen: reedsolo and galois disagree on decoding {word.hex()}")
    print(f"gen: galois agrees on {len(DECODED)} decodings")

    powers = GF(2) ** np.arange(CODE_SYMBOLS - 1, -1, -1)
    checked = GF(np.array([list(w) for w, _ in CHECKED], dtype=np.uint8))
    zero_sum = np.sum(checked, axis=1) == 0
    one_sum = np.sum(checked * powers, axis=1) == 0
    for (word, zero), s0, s1 in zip(CHECKED, zero_sum, one_sum):
        if bool(s0 and s1) != zero:
            sys.exit(f"gen: reedsolo and galois disagree on syndromes of {word.hex()}")
    print(f"gen: galois agrees on {len(CHECKED)} syndrome checks")


def decode_flit(received):
    """Expected decoder output flit and flags for normal mode."""
    fixed = [decode_codeword(word) for word in codewords(received)]
    if any(word is None for word in fixed):
        return bytearray(received), FLAG_UNCORRECTABLE
    flit = interleave(fixed)
    return flit, FLAG_CORRECTED if flit != received else 0


def flag_flit(received):
    """Expected decoder output flit and flags for flag-only mode."""
    clean = all(syndromes_zero(word) for word in codewords(received))
    return bytearray(received), 0 if clean else FLAG_UNCORRECTABLE


def random_codeword_flit(rng):
    flit = bytearray(rng.randrange(256) for _ in range(FLIT_BYTES))
    return encode_flit(flit)


def hit(flit, byte, rng):
    flit[byte] ^= rng.randrange(1, 256)


def line(flags, flit):
    """One vector word: flags in bits 2055:2048, flit byte i at bits 8i+7:8i."""
    return f"{flags:02x}{int.from_bytes(bytes(flit), 'little'):0512x}\n"


def write(outdir, name, rows):
    path = os.path.join(outdir, name)
    with open(path, "w", encoding="ascii") as handle:
        for flags, flit in rows:
            handle.write(line(flags, flit))
    print(f"gen: wrote {len(rows)} vectors to {path}")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: gen.py OUTDIR")
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = random.Random(20240612)

    # Encoder: random data, parity bytes of the input are garbage
    enc_in, enc_exp = [], []
    for index in range(400):
        flit = bytearray(rng.randrange(256) for _ in range(FLIT_BYTES))
        if index == 0:
            flit = bytearray(FLIT_BYTES)
        elif index == 1:
            flit = bytearray([0xFF] * FLIT_BYTES)
        enc_in.append((0, flit))
        enc_exp.append((0, encode_flit(flit)))

    # Decoder, normal mode
    cases = []
    for _ in range(20):
        cases.append((KIND_CLEAN, random_codeword_flit(rng)))
    for j in range(NUM_CODEWORDS):
        for k in range(CODE_SYMBOLS):
            flit = random_codeword_flit(rng)
            hit(flit, NUM_CODEWORDS * k + j, rng)
            cases.append((KIND_SINGLE, flit))
    for _ in range(60):
        flit = random_codeword_flit(rng)
        for j in range(NUM_CODEWORDS):
            hit(flit, NUM_CODEWORDS * rng.randrange(CODE_SYMBOLS) + j, rng)
        cases.append((KIND_SPREAD, flit))
    for offset in range(FLIT_BYTES - NUM_CODEWORDS + 1):
        flit = random_codeword_flit(rng)
        for byte in range(offset, offset + NUM_CODEWORDS):
            hit(flit, byte, rng)
        cases.append((KIND_BURST, flit))
    for _ in range(500):
        flit = random_codeword_flit(rng)
        j = rng.randrange(NUM_CODEWORDS)
        for k in rng.sample(range(CODE_SYMBOLS), 2):
            hit(flit, NUM_CODEWORDS * k + j, rng)
        for other in range(NUM_CODEWORDS):
            if other != j and rng.randrange(3) == 0:
                hit(flit, NUM_CODEWORDS * rng.randrange(CODE_SYMBOLS) + other, rng)
        cases.append((KIND_DOUBLE, flit))
    rng.shuffle(cases)

    dec_in, dec_exp = [], []
    tally = {}
    for kind, flit in cases:
        expected, flags = decode_flit(flit)
        if kind in (KIND_SINGLE, KIND_SPREAD, KIND_BURST) and flags != FLAG_CORRECTED:
            sys.exit(f"gen: reference failed to correct a {KIND_NAMES[kind]} case")
        if kind == KIND_CLEAN and flags != 0:
            sys.exit("gen: reference flagged a clean flit")
        dec_in.append((0, flit))
        dec_exp.append(((kind << 4) | flags, expected))
        key = (KIND_NAMES[kind], flags)
        tally[key] = tally.get(key, 0) + 1

    # Decoder, flag-only mode, placed last
    for index in range(120):
        flit = random_codeword_flit(rng)
        if index % 4 == 1:
            hit(flit, rng.randrange(FLIT_BYTES), rng)
        elif index % 4 == 2:
            offset = rng.randrange(FLIT_BYTES - NUM_CODEWORDS + 1)
            for byte in range(offset, offset + NUM_CODEWORDS):
                hit(flit, byte, rng)
        elif index % 4 == 3:
            j = rng.randrange(NUM_CODEWORDS)
            for k in rng.sample(range(CODE_SYMBOLS), 2):
                hit(flit, NUM_CODEWORDS * k + j, rng)
        expected, flags = flag_flit(flit)
        dec_in.append((FLAG_FLAG_ONLY, flit))
        dec_exp.append(((KIND_FLAG_ONLY << 4) | flags, expected))
        key = (KIND_NAMES[KIND_FLAG_ONLY], flags)
        tally[key] = tally.get(key, 0) + 1
    for (name, flags), count in sorted(tally.items()):
        print(f"gen: decoder {name:9s} expected flags {flags}: {count}")

    # Encoder into decoder, with correctable hits between them
    chain_in, chain_err, chain_exp = [], [], []
    for _ in range(300):
        flit = bytearray(rng.randrange(256) for _ in range(FLIT_BYTES))
        encoded = encode_flit(flit)
        error = bytearray(FLIT_BYTES)
        kind = rng.randrange(3)
        if kind == 1:
            for j in range(NUM_CODEWORDS):
                if rng.randrange(2):
                    error[NUM_CODEWORDS * rng.randrange(CODE_SYMBOLS) + j] = rng.randrange(1, 256)
        elif kind == 2:
            length = rng.randrange(1, NUM_CODEWORDS + 1)
            offset = rng.randrange(FLIT_BYTES - length + 1)
            for byte in range(offset, offset + length):
                error[byte] = rng.randrange(1, 256)
        received = bytearray(a ^ b for a, b in zip(encoded, error))
        expected, flags = decode_flit(received)
        if expected != encoded:
            sys.exit("gen: reference did not restore a chain flit")
        chain_in.append((0, flit))
        chain_err.append((0, error))
        chain_exp.append((flags, expected))

    cross_check()
    write(outdir, "enc_in.hex", enc_in)
    write(outdir, "enc_exp.hex", enc_exp)
    write(outdir, "dec_in.hex", dec_in)
    write(outdir, "dec_exp.hex", dec_exp)
    write(outdir, "chain_in.hex", chain_in)
    write(outdir, "chain_err.hex", chain_err)
    write(outdir, "chain_exp.hex", chain_exp)
    with open(os.path.join(outdir, "counts.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{len(enc_in)} {len(dec_in)} {len(chain_in)}\n")


if __name__ == "__main__":
    main()
