#!/usr/bin/env python3
"""AES-256-GCM flit vectors for the lmg_sec unit testbench.

Writes keys.hex (key and salt per key set) and records.hex (one flit per line) into the
directory given as the first argument. Ciphertext, tags and E(K, J0) come from the AESGCM class
of the cryptography package. E(K, J0) is the tag of an empty message with no AAD, because GHASH
of an all-zero length block is zero.
"""

import os
import random
import sys

from cryptography.hazmat.primitives.ciphers.aead import AESGCM

SEED = 20240611
DATA_SLOTS = 13
SLOT_BYTES = 16
DESC_BYTES = 10

# Record ranges: (key set, key slot, first extended sequence, count)
PLAN = [
    (0, 0, 0, 1100),
    (1, 1, 1100, 140),
    (2, 0, 0, 20),
]

# Drawn after the records above, so that their vectors stay as they were
LATE_PLAN = [
    (3, 0, 0, 20),
]


def aad_bytes(ext, slot, desc):
    return ext.to_bytes(8, "big") + bytes([slot]) + desc


def random_desc(rng):
    value = 0
    for index in range(DATA_SLOTS):
        valid = rng.randrange(2)
        vc = rng.randrange(4)
        som = rng.randrange(2)
        eom = rng.randrange(2)
        field = valid | (vc << 1) | (som << 3) | (eom << 4)
        value |= field << (5 * index)
    return value.to_bytes(DESC_BYTES, "little")


def new_key(rng):
    return bytes(rng.randrange(256) for _ in range(32)), rng.randrange(1 << 32)


def make_records(rng, keys, plan):
    lines = []
    for key_set, slot, first, number in plan:
        key, salt = keys[key_set]
        cipher = AESGCM(key)
        for ext in range(first, first + number):
            desc = random_desc(rng)
            plain = bytes(rng.randrange(256) for _ in range(DATA_SLOTS * SLOT_BYTES))
            nonce = salt.to_bytes(4, "big") + ext.to_bytes(8, "big")
            sealed = cipher.encrypt(nonce, plain, aad_bytes(ext, slot, desc))
            ciphertext, tag = sealed[:-16], sealed[-16:]
            tag_mask = cipher.encrypt(nonce, b"", None)
            value = slot
            value |= ext << 8
            value |= int.from_bytes(desc, "little") << 72
            value |= int.from_bytes(plain, "little") << 152
            value |= int.from_bytes(ciphertext, "little") << (152 + 1664)
            value |= int.from_bytes(tag, "little") << (152 + 2 * 1664)
            value |= int.from_bytes(tag_mask, "little") << (152 + 2 * 1664 + 128)
            lines.append(f"{value:0934x}\n")
    return lines


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    rng = random.Random(SEED)

    # Draw the keys and records
    keys = [new_key(rng) for _ in range(3)]
    lines = make_records(rng, keys, PLAN)
    keys.append(new_key(rng))
    lines += make_records(rng, keys, LATE_PLAN)

    # Write the key sets and records
    with open(os.path.join(out_dir, "keys.hex"), "w") as handle:
        for key, salt in keys:
            handle.write(f"{key.hex()}{salt:08x}\n")
    print(f"gen: {len(keys)} key sets")
    with open(os.path.join(out_dir, "records.hex"), "w") as handle:
        handle.writelines(lines)
    print(f"gen: {len(lines)} flit records written to {out_dir}")


if __name__ == "__main__":
    main()
