#!/usr/bin/env python3
"""CRC-64/XZ vectors for tb_crc."""

import os
import random
import sys

POLY_REFLECTED = 0xC96C5795D7870F42
CHECK_VALUE = 0x995DC9BBDF1939FA
FLIT_BYTES = 256
CRC_OFFSET = 240
CRC_BYTES = 8
HEADER_BYTES = 6
FLAG_GOOD = 1
FLAG_ERROR = 2
FLAG_BAD = 1


def reflect64(value):
    return int(f"{value:064b}"[::-1], 2)


def crc64_xz(data):
    """Bitwise reflected CRC-64/XZ, one bit at a time."""
    register = 0xFFFFFFFFFFFFFFFF
    for byte in data:
        for bit in range(8):
            feedback = (register ^ (byte >> bit)) & 1
            register >>= 1
            if feedback:
                register ^= POLY_REFLECTED
    return register ^ 0xFFFFFFFFFFFFFFFF


def with_crc(flit):
    crc = crc64_xz(flit[:CRC_OFFSET])
    out = bytearray(flit)
    out[CRC_OFFSET:CRC_OFFSET + CRC_BYTES] = crc.to_bytes(CRC_BYTES, "little")
    return out


def crc_ok(flit):
    return crc64_xz(flit[:CRC_OFFSET]) == int.from_bytes(
        flit[CRC_OFFSET:CRC_OFFSET + CRC_BYTES], "little")


def random_flit(rng):
    return bytearray(rng.randrange(256) for _ in range(FLIT_BYTES))


def line(flags, flit):
    """One vector word: flags in bits 2055:2048, flit byte i at bits 8i+7:8i."""
    return f"{flags:02x}{int.from_bytes(bytes(flit), 'little'):0512x}\n"


def write(outdir, name, rows):
    path = os.path.join(outdir, name)
    with open(path, "w", encoding="ascii") as handle:
        for flags, flit in rows:
            handle.write(line(flags, flit))
    print(f"gen: wrote {len(rows)} vectors to {path}")


def check_rows(flits, bads):
    rows_in, rows_exp = [], []
    for flit, bad in zip(flits, bads):
        good = crc_ok(flit)
        flags = (FLAG_GOOD if good and not bad else 0) | (FLAG_ERROR if not good and not bad else 0)
        rows_in.append((FLAG_BAD if bad else 0, flit))
        rows_exp.append((flags, flit))
    return rows_in, rows_exp


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: gen.py OUTDIR")
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)

    # Check the reference model against the published check value
    check = crc64_xz(b"123456789")
    if check != CHECK_VALUE:
        sys.exit(f"gen: reference CRC-64/XZ gives {check:016x}, expected {CHECK_VALUE:016x}")
    if reflect64(0x42F0E1EBA9EA3693) != POLY_REFLECTED:
        sys.exit("gen: reflected polynomial does not match ECMA-182")
    print(f"gen: reference CRC-64/XZ check value {check:016x} matches")

    rng = random.Random(20240611)

    # Generator: random flits, CRC bytes overwritten
    gen_in, gen_exp = [], []
    for index in range(600):
        flit = random_flit(rng)
        if index == 0:
            flit = bytearray(FLIT_BYTES)
        elif index == 1:
            flit = bytearray([0xFF] * FLIT_BYTES)
        gen_in.append((0, flit))
        gen_exp.append((0, with_crc(flit)))

    # Checker: good flits, every single-bit flip over bytes 0..255, random
    # corruptions and forced FEC failures
    flits, bads = [], []
    for _ in range(200):
        flits.append(with_crc(random_flit(rng)))
        bads.append(False)
    for bit in range(FLIT_BYTES * 8):
        flit = with_crc(random_flit(rng))
        flit[bit // 8] ^= 1 << (bit % 8)
        flits.append(flit)
        bads.append(False)
    for _ in range(300):
        flit = with_crc(random_flit(rng))
        count = rng.randrange(2, 64)
        for _ in range(count):
            position = rng.randrange(CRC_OFFSET + CRC_BYTES)
            flit[position] ^= rng.randrange(1, 256)
        flits.append(flit)
        bads.append(False)
    for _ in range(200):
        flit = with_crc(random_flit(rng))
        if rng.randrange(2):
            flit[rng.randrange(CRC_OFFSET + CRC_BYTES)] ^= 1 << rng.randrange(8)
        flits.append(flit)
        bads.append(True)
    order = list(range(len(flits)))
    rng.shuffle(order)
    check_in, check_exp = check_rows([flits[i] for i in order], [bads[i] for i in order])

    # Generator into checker, some flits hit between the two
    chain_in, chain_flip, chain_exp = [], [], []
    for _ in range(400):
        flit = random_flit(rng)
        flip = bytearray(FLIT_BYTES)
        kind = rng.randrange(4)
        if kind == 1:
            bit = rng.randrange((CRC_OFFSET + CRC_BYTES) * 8)
            flip[bit // 8] = 1 << (bit % 8)
        elif kind == 2:
            for _ in range(rng.randrange(1, 16)):
                flip[rng.randrange(FLIT_BYTES)] ^= rng.randrange(256)
        received = bytearray(a ^ b for a, b in zip(with_crc(flit), flip))
        good = crc_ok(received)
        chain_in.append((0, flit))
        chain_flip.append((0, flip))
        chain_exp.append((FLAG_GOOD if good else FLAG_ERROR, received))

    write(outdir, "gen_in.hex", gen_in)
    write(outdir, "gen_exp.hex", gen_exp)
    write(outdir, "check_in.hex", check_in)
    write(outdir, "check_exp.hex", check_exp)
    write(outdir, "chain_in.hex", chain_in)
    write(outdir, "chain_flip.hex", chain_flip)
    write(outdir, "chain_exp.hex", chain_exp)
    with open(os.path.join(outdir, "counts.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{len(gen_in)} {len(check_in)} {len(chain_in)}\n")
    good_count = sum(1 for flags, _ in check_exp if flags & FLAG_GOOD)
    print(f"gen: checker set has {good_count} good and {len(check_exp) - good_count} failing flits")


if __name__ == "__main__":
    main()
