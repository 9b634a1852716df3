#!/usr/bin/env python3
"""Write CRC-32 test vectors for klt_crc32 from zlib."""

import argparse
import pathlib
import random
import zlib

WORD_BYTES = 16


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--streams", type=int, default=60)
    parser.add_argument("--output", default="build/vectors/common/crc32.txt")
    args = parser.parse_args()
    print(f"CRC-32 vectors, seed {args.seed}, {args.streams} streams")
    rng = random.Random(args.seed)
    path = pathlib.Path(args.output)
    path.parent.mkdir(parents=True, exist_ok=True)

    lines = []
    total_bytes = 0
    for stream in range(args.streams):
        # Rows of a plane, each ending on a possibly partial word
        rows = rng.randint(1, 6)
        crc = 0
        first = True
        for _ in range(rows):
            length = rng.choice([rng.randint(1, 48), rng.randint(1, 600), 16 * rng.randint(1, 8)])
            row = bytes(rng.getrandbits(8) for _ in range(length))
            for offset in range(0, length, WORD_BYTES):
                chunk = row[offset:offset + WORD_BYTES]
                crc = zlib.crc32(chunk, crc)
                word = int.from_bytes(chunk, "little")
                lines.append(f"{int(first)} {len(chunk)} {word:032x} {crc:08x}")
                first = False
            total_bytes += length
    path.write_text("\n".join(lines) + "\n")
    print(f"wrote {len(lines)} words ({total_bytes} bytes) to {path}")


if __name__ == "__main__":
    main()
