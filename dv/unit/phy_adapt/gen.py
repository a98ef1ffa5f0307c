#!/usr/bin/env python3
"""Training word CRC-32 table for tb_phy_adapt, computed with zlib."""

import sys
import zlib
from pathlib import Path

PATTERN = 0xD3A5_6C1E_2B97_F048
LANES = 4
FLAG_VALUES = 128
INDEX_VALUES = 256


def covered_bytes(lane, index, flags):
    """Bytes 0 to 27 of a training word."""
    word = bytearray(28)
    word[0:8] = PATTERN.to_bytes(8, "little")
    word[8:16] = PATTERN.to_bytes(8, "little")
    word[16] = lane
    word[17] = index
    word[18] = flags
    return bytes(word)


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    lines = []
    for lane in range(LANES):
        for flags in range(FLAG_VALUES):
            for index in range(INDEX_VALUES):
                lines.append(f"{zlib.crc32(covered_bytes(lane, index, flags)):08x}")
    (out / "train_crc.hex").write_text("\n".join(lines) + "\n")
    print(f"gen: wrote {len(lines)} training word CRCs to {out / 'train_crc.hex'}")


if __name__ == "__main__":
    main()
