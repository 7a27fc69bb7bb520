#!/usr/bin/env python3
"""Checks the model's CRC-32, randomizer and error injector through its DPI-C functions.

The model (bnf_codec_model.cpp and bnf_model_dpi.cpp, built as a shared library) is called
through ctypes, exactly as a testbench calls it:
- bnf_m_crc32 against zlib.crc32 on fixed-seed random data of many lengths, including the
  2,076-byte sector-plus-metadata span of the LDPC codec page, and the standard check value;
- bnf_m_randomize against an independent Python PRBS written from the LDPC codec page ("Randomizer":
  x^23 + x^18 + 1, output s[22], shift left with s[22] ^ s[17]), for several seeds including
  zero (replaced by 1) and seeds with bits above bit 22, on zero and random data, with bit
  counts that end inside a word (the bits after nbits must stay untouched);
- bnf_m_rand_errors flips exactly nerr distinct bits, all below nbits.

Usage: crc_zlib_test.py LIBRARY     prints TEST PASSED: crc_zlib or TEST FAILED: crc_zlib: ...
"""

import ctypes
import random
import sys
import zlib

WS_WORDS = 1024
MASK23 = (1 << 23) - 1


def prbs_bits(seed, n):
    """The randomizer sequence, written from the specification."""
    s = seed & MASK23
    if s == 0:
        s = 1
    out = []
    for _ in range(n):
        out.append((s >> 22) & 1)
        s = ((s << 1) | (((s >> 22) ^ (s >> 17)) & 1)) & MASK23
    return out


class Model:
    def __init__(self, path):
        lib = ctypes.CDLL(path)
        lib.bnf_m_ws_get.restype = ctypes.c_uint
        lib.bnf_m_ws_set.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_uint]
        lib.bnf_m_crc32.restype = ctypes.c_uint
        self.lib = lib

    def put(self, ws, words):
        self.lib.bnf_m_ws_clear(ws)
        for k, w in enumerate(words):
            self.lib.bnf_m_ws_set(ws, k, w)

    def get(self, ws, n_words=WS_WORDS):
        return [self.lib.bnf_m_ws_get(ws, k) for k in range(n_words)]


def bytes_to_words(data):
    data = data + bytes(-len(data) % 4)
    return [int.from_bytes(data[k:k + 4], 'little') for k in range(0, len(data), 4)]


def words_to_bits(words, n):
    return [(words[k >> 5] >> (k & 31)) & 1 for k in range(n)]


def main():
    if len(sys.argv) != 2:
        print('TEST FAILED: crc_zlib: usage: crc_zlib_test.py LIBRARY')
        return 1
    m = Model(sys.argv[1])
    rng = random.Random(0x43524333)
    errors = []
    n_checks = 0

    # CRC-32 against zlib.
    cases = [b'', b'123456789'] + [bytes(rng.getrandbits(8) for _ in range(n))
                                   for n in (1, 2, 3, 4, 5, 7, 31, 64, 255, 1000, 2076, 2080,
                                             4096)]
    cases += [bytes([0xFF]) * 2076, bytes(2076)]
    for data in cases:
        m.put(0, bytes_to_words(data))
        got = m.lib.bnf_m_crc32(0, len(data))
        want = zlib.crc32(data) & 0xFFFFFFFF
        n_checks += 1
        if got != want:
            errors.append('crc32 of %d bytes: model %08x, zlib %08x' % (len(data), got, want))
    if zlib.crc32(b'123456789') != 0xCBF43926:
        errors.append('zlib check value differs')

    # Randomizer against the Python PRBS.
    seeds = [0, 1, 2, 0x7FFFFF, 0x400000, 0x2AAAAA, 0x800001, 0x12345678, rng.getrandbits(23),
             rng.getrandbits(23)]
    for seed in seeds:
        for nbits in (1, 23, 100, 18432, 32768):
            for data in ('zero', 'random'):
                words = [0] * WS_WORDS if data == 'zero' else \
                    [rng.getrandbits(32) for _ in range(WS_WORDS)]
                m.put(1, words)
                m.lib.bnf_m_randomize(1, nbits, seed)
                got = m.get(1)
                seq = prbs_bits(seed, nbits)
                want = list(words)
                for k, b in enumerate(seq):
                    want[k >> 5] ^= b << (k & 31)
                n_checks += 1
                if got != want:
                    first = next(k for k in range(WS_WORDS) if got[k] != want[k])
                    errors.append('randomize seed %x nbits %d (%s data): word %d model %08x, '
                                  'expected %08x' % (seed, nbits, data, first, got[first],
                                                     want[first]))
    # The first 23 outputs are the seed from bit 22 down (a property of this LFSR form).
    seed = 0x5A3C71
    n_checks += 1
    if prbs_bits(seed, 23) != [(seed >> (22 - k)) & 1 for k in range(23)]:
        errors.append('Python PRBS does not start with its seed')

    # Error injector: exactly nerr distinct bits, all below nbits.
    for nbits, nerr, seed in ((18432, 20, 1), (18432, 60, 2), (17, 17, 3), (1000, 0, 4),
                              (32768, 300, 5)):
        words = [rng.getrandbits(32) for _ in range(WS_WORDS)]
        m.put(2, words)
        m.lib.bnf_m_rand_errors(2, nbits, nerr, seed)
        got = m.get(2)
        diff = [a ^ b for a, b in zip(got, words)]
        flipped = sum(bin(d).count('1') for d in diff)
        above = any(words_to_bits(diff, WS_WORDS * 32)[nbits:])
        n_checks += 1
        if flipped != nerr or above:
            errors.append('rand_errors nbits %d nerr %d: %d bits flipped%s'
                          % (nbits, nerr, flipped, ', some above nbits' if above else ''))

    for e in errors:
        print(e)
    if errors:
        print('TEST FAILED: crc_zlib: %s' % errors[0])
        return 1
    print('%d checks of CRC-32, randomizer and error injector' % n_checks)
    print('TEST PASSED: crc_zlib')
    return 0


if __name__ == '__main__':
    sys.exit(main())
