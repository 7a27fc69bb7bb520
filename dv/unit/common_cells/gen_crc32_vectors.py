#!/usr/bin/env python3
"""Write CRC-32 test vectors for the bnf_crc32 unit test, expected values from zlib.crc32.

Output format (whitespace-separated hexadecimal and decimal tokens):
    <number of messages>
    <length in bytes> <crc32 in hex> <byte 0> <byte 1> ...   (one message per line)
The messages are fixed by the seed: the check string "123456789", empty and short messages,
messages around the 16-byte word, one 2,080-byte sector, and random lengths up to 600 bytes.
"""
import argparse
import random
import zlib


def messages(seed):
    rng = random.Random(seed)
    msgs = [b"123456789", b"", b"\x00", b"\xff\xff\xff\xff", bytes(64)]
    for length in (1, 2, 3, 4, 5, 7, 8, 9, 15, 16, 17, 31, 32, 33, 255, 256, 257, 2080):
        msgs.append(bytes(rng.randrange(256) for _ in range(length)))
    for _ in range(60):
        length = rng.randrange(601)
        msgs.append(bytes(rng.randrange(256) for _ in range(length)))
    return msgs


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="vector file to write")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    msgs = messages(args.seed)
    assert zlib.crc32(b"123456789") == 0xCBF43926
    with open(args.out, "w", encoding="ascii") as f:
        f.write(f"{len(msgs)}\n")
        for m in msgs:
            f.write(f"{len(m)} {zlib.crc32(m):08x}")
            f.write("".join(f" {b:02x}" for b in m))
            f.write("\n")


if __name__ == "__main__":
    main()
