#!/usr/bin/env python3
"""Training word CRC-32 values for tb_phy_adapt, computed with zlib."""

import random
import sys
import zlib
from pathlib import Path

PATTERN = 0xD3A5_6C1E_2B97_F048
LANES = 4
INDEX_VALUES = 256
FLAG_BITS = 16
SAMPLES = 256


def covered_bytes(lane, index, flags):
    """Bytes 0 to 27 of a training word, flags holding bytes 18 and 19."""
    word = bytearray(28)
    word[0:8] = PATTERN.to_bytes(8, "little")
    word[8:16] = PATTERN.to_bytes(8, "little")
    word[16] = lane
    word[17] = index
    word[18] = flags & 0xFF
    word[19] = flags >> 8
    return bytes(word)


def crc(lane, index, flags):
    return zlib.crc32(covered_bytes(lane, index, flags))


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)

    # Write the CRC of every lane and index with zero flags, then the change that each flag
    # bit makes. Over words of one length the CRC of a XOR b is crc(a) ^ crc(b) ^ crc(0).
    lines = []
    for lane in range(LANES):
        for index in range(INDEX_VALUES):
            lines.append(f"{crc(lane, index, 0):08x}")
    for bit in range(FLAG_BITS):
        lines.append(f"{crc(0, 0, 1 << bit) ^ crc(0, 0, 0):08x}")
    (out / "train_crc.hex").write_text("\n".join(lines) + "\n")
    print(f"gen: wrote {len(lines)} training word CRC terms to {out / 'train_crc.hex'}")

    # Write whole-word samples, lane, index, flags and CRC, for the testbench to check its sums
    draw = random.Random(1)
    samples = []
    for _ in range(SAMPLES):
        lane = draw.randrange(LANES)
        index = draw.randrange(INDEX_VALUES)
        flags = draw.randrange(1 << FLAG_BITS)
        samples.append(f"{lane:02x}{index:02x}{flags:04x}{crc(lane, index, flags):08x}")
    (out / "train_crc_samples.hex").write_text("\n".join(samples) + "\n")
    print(f"gen: wrote {len(samples)} whole-word CRC samples to {out / 'train_crc_samples.hex'}")


if __name__ == "__main__":
    main()
