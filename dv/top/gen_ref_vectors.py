#!/usr/bin/env python3
"""Reduction, CRC and AES-GCM reference vectors for the top-level testbench."""

import ctypes
import os
import random
import subprocess
import sys

import ml_dtypes
import numpy as np
import softfloatpy as sf
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
CORNERS = os.path.join(ROOT, "dv", "tests", "cases", "red_corner_operands.txt")
FMTS = {"fp32": 0, "bf16": 1, "int32": 2}
OPS = ("sum", "min", "max")
NAN32 = 0x7FC00000
NAN16 = 0x7FC0
SEED = 20240611


def build_dpi(outdir):
    """Compile the DPI reference as a shared library and load it."""
    lib = os.path.join(outdir, "lmg_ref_dpi.so")
    sources = [os.path.join(HERE, "lmg_ref_dpi.c"), os.path.join(HERE, "lmg_ref_aes.c")]
    subprocess.run(["gcc", "-O2", "-shared", "-fPIC", "-DLMG_REF_STANDALONE", "-o", lib, *sources,
                    "-lm"], check=True)
    dll = ctypes.CDLL(lib)
    dll.lmg_ref_op32.restype = ctypes.c_uint32
    dll.lmg_ref_op32.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_uint32, ctypes.c_uint32]
    dll.lmg_ref_crc64_bytes.restype = ctypes.c_uint64
    dll.lmg_ref_crc64_bytes.argtypes = [ctypes.c_char_p, ctypes.c_int]
    dll.lmg_ref_aes256_block.restype = None
    dll.lmg_ref_aes256_block.argtypes = [ctypes.c_char_p, ctypes.c_char_p, ctypes.c_char_p]
    dll.lmg_ref_gcm_seal_bytes.restype = None
    dll.lmg_ref_gcm_seal_bytes.argtypes = [ctypes.c_char_p, ctypes.c_char_p, ctypes.c_char_p,
                                           ctypes.c_int, ctypes.c_char_p, ctypes.c_int,
                                           ctypes.c_char_p, ctypes.c_char_p]
    return dll


def le_hex(data):
    """Bytes as one hex number with byte 0 lowest, as the testbench packs them."""
    return bytes(reversed(data)).hex() if data else "0"


def dpi_aes_block(dll, key, block):
    out = ctypes.create_string_buffer(16)
    dll.lmg_ref_aes256_block(key, block, out)
    return out.raw


def dpi_gcm_seal(dll, key, iv, aad, plain):
    ct = ctypes.create_string_buffer(max(len(plain), 1))
    tag = ctypes.create_string_buffer(16)
    dll.lmg_ref_gcm_seal_bytes(key, iv, aad, len(aad), plain, len(plain), ct, tag)
    return ct.raw[:len(plain)], tag.raw


def seal_flit(rng, key, salt, ext_seq, key_slot):
    """A data flit sealed by the flit protection rules, and its plaintext copy."""
    header = bytearray(rng.getrandbits(8) for _ in range(6))
    header[1] = (header[1] & 0xF3) | 0x04 | (key_slot << 3)
    desc = bytes(rng.getrandbits(8) for _ in range(10))
    plain = bytes(rng.getrandbits(8) for _ in range(208))
    iv = salt + ext_seq.to_bytes(8, "big")
    aad = ext_seq.to_bytes(8, "big") + bytes([key_slot]) + desc
    sealed = AESGCM(key).encrypt(iv, plain, aad)
    tail = bytes(rng.getrandbits(8) for _ in range(16))
    flit = bytes(header) + desc + sealed[:208] + sealed[208:] + tail
    clear = bytes(header) + desc + plain + sealed[208:] + tail
    return flit, clear


def aes_vectors(dll, rng, lines):
    """AES-256 and GCM from the DPI code against the cryptography package."""
    mismatches = 0
    key = bytes(range(32))
    block = bytes.fromhex("00112233445566778899aabbccddeeff")
    if dpi_aes_block(dll, key, block).hex() != "8ea2b7ca516745bfeafc49904b496089":
        print("MISMATCH AES-256 known answer")
        mismatches += 1
    for _ in range(64):
        key = rng.randbytes(32)
        block = rng.randbytes(16)
        ecb = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
        if dpi_aes_block(dll, key, block) != ecb.update(block) + ecb.finalize():
            mismatches += 1
    gcm_cases = 320
    for index in range(gcm_cases):
        key = rng.randbytes(32)
        iv = rng.randbytes(12)
        aad = rng.randbytes(rng.choice([0, 1, 15, 16, 17, 19, rng.randint(0, 64)]))
        plain = rng.randbytes(rng.choice([0, 1, 16, 31, 208, 256, rng.randint(0, 256)]))
        sealed = AESGCM(key).encrypt(iv, plain, aad)
        ct, tag = dpi_gcm_seal(dll, key, iv, aad, plain)
        if ct + tag != sealed:
            mismatches += 1
            if mismatches <= 20:
                print(f"MISMATCH gcm case {index}: aad {len(aad)} plain {len(plain)} bytes")
        lines.append("G {} {} {} {} {} {} {} {}".format(
            le_hex(key), le_hex(iv), len(aad), le_hex(aad), len(plain), le_hex(plain),
            le_hex(sealed[:len(plain)]), le_hex(sealed[len(plain):])))
    flit_cases = 48
    for index in range(flit_cases):
        key = rng.randbytes(32)
        salt = rng.randbytes(4)
        ext_seq = rng.choice([0, 1, 1023, 1024, rng.getrandbits(20), rng.getrandbits(64)])
        key_slot = rng.randint(0, 1)
        flit, clear = seal_flit(rng, key, salt, ext_seq, key_slot)
        good = 1
        if index % 4 == 3:
            flipped = bytearray(flit)
            flipped[rng.choice([6, 15, 16, 100, 223, 224, 239])] ^= 1 << rng.randrange(8)
            flit = bytes(flipped)
            good = 0
        lines.append("F {} {} {:x} {} {} {} {}".format(le_hex(key), le_hex(salt), ext_seq, key_slot,
                                                       le_hex(flit), le_hex(clear), good))
    print(f"gen_ref_vectors: AES-256 block checks 65, {gcm_cases} GCM vectors, {flit_cases} "
          f"sealed flits, {mismatches} mismatches")
    return mismatches


def is_nan_bits(value, width):
    if width == 32:
        return (value & 0x7F800000) == 0x7F800000 and (value & 0x7FFFFF) != 0
    return (value & 0x7F80) == 0x7F80 and (value & 0x7F) != 0


def minmax_2019(a_bits, b_bits, want_max, width):
    """IEEE 754-2019 minimum/maximum on bit patterns, NaN canonical."""
    if is_nan_bits(a_bits, width) or is_nan_bits(b_bits, width):
        return NAN32 if width == 32 else NAN16
    if width == 32:
        fa = np.uint32(a_bits).view(np.float32)
        fb = np.uint32(b_bits).view(np.float32)
    else:
        fa = np.uint16(a_bits).view(ml_dtypes.bfloat16).astype(np.float32)
        fb = np.uint16(b_bits).view(ml_dtypes.bfloat16).astype(np.float32)
    pick = np.maximum(fa, fb) if want_max else np.minimum(fa, fb)
    if fa == fb:
        return (a_bits & b_bits) if want_max else (a_bits | b_bits)
    return a_bits if pick == fa else b_bits


def numpy_fp32_sum(a_bits, b_bits):
    with np.errstate(all="ignore"):
        r = np.uint32(a_bits).view(np.float32) + np.uint32(b_bits).view(np.float32)
    r_bits = int(np.float32(r).view(np.uint32))
    return NAN32 if is_nan_bits(r_bits, 32) else r_bits


def mldtypes_bf16_sum(a_bits, b_bits):
    with np.errstate(all="ignore"):
        a = np.array([a_bits], dtype=np.uint16).view(ml_dtypes.bfloat16)
        b = np.array([b_bits], dtype=np.uint16).view(ml_dtypes.bfloat16)
        r = (a + b).view(np.uint16)[0]
    r = int(r)
    return NAN16 if is_nan_bits(r, 16) else r


def softfloat_fp32_sum(a_bits, b_bits):
    x = sf.Float32.from_bytes(a_bits.to_bytes(4, "big"))
    y = sf.Float32.from_bytes(b_bits.to_bytes(4, "big"))
    r = int.from_bytes(sf.f32_add(x, y).to_bytes(), "big")
    return NAN32 if is_nan_bits(r, 32) else r


def softfloat_bf16_sum(a_bits, b_bits):
    x = sf.bf16_to_f32(sf.BFloat16.from_bytes(a_bits.to_bytes(2, "big")))
    y = sf.bf16_to_f32(sf.BFloat16.from_bytes(b_bits.to_bytes(2, "big")))
    r = int.from_bytes(sf.f32_to_bf16(sf.f32_add(x, y)).to_bytes(), "big")
    return NAN16 if is_nan_bits(r, 16) else r


def int32_op(op, a, b):
    sa = np.array([a], dtype=np.uint32).view(np.int32)
    sb = np.array([b], dtype=np.uint32).view(np.int32)
    with np.errstate(all="ignore"):
        if op == 0:
            r = sa + sb
        elif op == 1:
            r = np.minimum(sa, sb)
        else:
            r = np.maximum(sa, sb)
    return int(r.view(np.uint32)[0])


def word_op(tool, fmt, op, a, b):
    """One step of the rank fold with an independent tool."""
    if fmt == 2:
        return int32_op(op, a, b)
    if fmt == 0:
        if op:
            return minmax_2019(a, b, op == 2, 32)
        return numpy_fp32_sum(a, b) if tool == "numpy" else softfloat_fp32_sum(a, b)
    out = 0
    for half in (0, 1):
        x = (a >> (16 * half)) & 0xFFFF
        y = (b >> (16 * half)) & 0xFFFF
        if op:
            r = minmax_2019(x, y, op == 2, 16)
        elif tool == "numpy":
            r = mldtypes_bf16_sum(x, y)
        else:
            r = softfloat_bf16_sum(x, y)
        out |= r << (16 * half)
    return out


def fold(step, fmt, op, words):
    acc = words[0]
    for w in words[1:]:
        acc = step(fmt, op, acc, w)
    return acc


def random_fp32(rng):
    kind = rng.random()
    if kind < 0.7:
        return (rng.getrandbits(1) << 31) | (rng.randint(100, 160) << 23) | rng.getrandbits(23)
    if kind < 0.85:
        return (rng.getrandbits(1) << 31) | rng.getrandbits(23)
    return rng.getrandbits(32)


def random_bf16(rng):
    kind = rng.random()
    if kind < 0.7:
        return (rng.getrandbits(1) << 15) | (rng.randint(100, 160) << 7) | rng.getrandbits(7)
    if kind < 0.85:
        return (rng.getrandbits(1) << 15) | rng.getrandbits(7)
    return rng.getrandbits(16)


def random_word(rng, fmt, corners):
    if rng.random() < 0.2:
        return rng.choice(corners[fmt])
    if fmt == 0:
        return random_fp32(rng)
    if fmt == 1:
        return random_bf16(rng) | (random_bf16(rng) << 16)
    return rng.getrandbits(32)


def crc64_xz(data):
    """Bitwise CRC-64/XZ, independent of the table in the DPI code."""
    crc = 0xFFFFFFFFFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ 0xC96C5795D7870F42 if crc & 1 else crc >> 1
    return crc ^ 0xFFFFFFFFFFFFFFFF


def load_corners():
    corners = {0: [], 1: [], 2: []}
    with open(CORNERS, encoding="ascii") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fmt, word = line.split()
            corners[FMTS[fmt]].append(int(word, 16))
    return corners


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: gen_ref_vectors.py OUTDIR")
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = random.Random(SEED)
    dll = build_dpi(outdir)
    corners = load_corners()
    print(f"gen_ref_vectors: corners fp32 {len(corners[0])} bf16 {len(corners[1])} "
          f"int32 {len(corners[2])}")

    # Build operand sets: every corner pair, then random sets of 2 to 4 ranks
    cases = []
    for fmt in (0, 1, 2):
        for op in (0, 1, 2):
            for a in corners[fmt]:
                for b in corners[fmt]:
                    cases.append((fmt, op, [a, b]))
            for _ in range(200):
                ranks = rng.randint(2, 4)
                cases.append((fmt, op, [random_word(rng, fmt, corners) for _ in range(ranks)]))

    # Compare the DPI fold with NumPy/ml_dtypes and softfloat, rank by rank
    def dpi_step(fmt, op, a, b):
        return dll.lmg_ref_op32(fmt, op, a, b)

    mismatches = 0
    lines = []
    for fmt, op, words in cases:
        expect_dpi = fold(dpi_step, fmt, op, words)
        expect_np = fold(lambda f, o, a, b: word_op("numpy", f, o, a, b), fmt, op, words)
        expect_sf = fold(lambda f, o, a, b: word_op("softfloat", f, o, a, b), fmt, op, words)
        if not expect_dpi == expect_np == expect_sf:
            mismatches += 1
            if mismatches <= 20:
                print(f"MISMATCH fmt {fmt} op {OPS[op]} ranks {[hex(w) for w in words]}: "
                      f"dpi {expect_dpi:08x} numpy {expect_np:08x} softfloat {expect_sf:08x}")
        padded = words + [0] * (4 - len(words))
        lines.append("R {} {} {} {} {:08x}".format(fmt, op, len(words),
                                                   " ".join(f"{w:08x}" for w in padded),
                                                   expect_np))
    print(f"gen_ref_vectors: {len(cases)} reduction vectors, {mismatches} mismatches")

    # CRC-64/XZ check value, then random flits good and corrupted
    check = crc64_xz(b"123456789")
    dpi_check = dll.lmg_ref_crc64_bytes(b"123456789", 9)
    if check != 0x995DC9BBDF1939FA or dpi_check != check:
        print(f"MISMATCH crc check value python {check:016x} dpi {dpi_check:016x}")
        mismatches += 1
    for index in range(32):
        body = bytes(rng.getrandbits(8) for _ in range(240))
        crc = crc64_xz(body)
        flit = bytearray(body + crc.to_bytes(8, "little") + bytes(rng.getrandbits(8)
                                                                  for _ in range(8)))
        good = 1
        if index % 2:
            flit[rng.randrange(248)] ^= 1 << rng.randrange(8)
            good = 0
        lines.append("C {} {}".format(bytes(reversed(flit)).hex(), good))
    print("gen_ref_vectors: 32 CRC vectors")
    mismatches += aes_vectors(dll, rng, lines)

    path = os.path.join(outdir, "ref_vectors.txt")
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"gen_ref_vectors: wrote {path}")
    if mismatches:
        sys.exit(f"gen_ref_vectors: FAIL, {mismatches} mismatches")
    print("gen_ref_vectors: PASS")


if __name__ == "__main__":
    main()
