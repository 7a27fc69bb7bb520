#!/usr/bin/env python3
"""Cross-checks the C++ codec model against an independent NumPy implementation.

The NumPy functions below are written from the LDPC codec page ("Encoding", "Bit-flip decoding",
"Offset min-sum decoding", "Soft-read combiner") without reference to the C++ model. The
model is called through its DPI-C functions (ctypes on a shared library of
bnf_codec_model.cpp and bnf_model_dpi.cpp). For every resident code image the test compares,
bit for bit: encoded codewords, H*c checks of clean and corrupted words, bit-flip results (ok,
iterations, flips, output bits) and hard and soft min-sum results (ok, iterations, output
bits), at the default settings and at fixed-seed random register settings over their whole
ranges (small iteration limits keep the run short), plus the soft combiner table. The first
cases run at the model's reset values, compared with a NumPy run at the values of the LDPC
codec page, "Default settings". Random tiny codes (Z = 4 or 8) then reach the corner cases of the rules.

Usage: model_xcheck.py LIBRARY     prints TEST PASSED: model_xcheck or TEST FAILED: ...
"""

import ctypes
import os
import random
import re
import sys
import tempfile

import numpy as np

sys.dont_write_bytecode = True   # nothing written into the source tree
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_codes  # noqa: E402  (image parser and the generator's encoder)

CASES = os.path.join(gen_codes.REPO, gen_codes.CASES_REL)
WS_INFO, WS_CW, WS_RX, WS_OUT, WS_R0, WS_R1, WS_R2 = range(7)
LW = 0
BF_LAG = 4
P_MAX = 127
MAG_MAX = 31

def read_defaults():
    """The reset values of the LDPC codec page, section "Default settings" (its list-table)."""
    path = os.path.join(gen_codes.REPO, 'doc', 'codec.rst')
    with open(path) as f:
        text = f.read()
    sec = text.split('\nDefault settings\n', 1)[1].split('\nDecoding performance\n', 1)[0]
    vals = dict(re.findall(r'\* - ``([A-Z0-9_]+)``\n\s+- (\d+)', sec))
    cfg = {
        'bf_max_iter': vals['BF_MAX_ITER'],
        'bf_thr_w': [vals['BF_THR_W%d' % k] for k in range(3)],
        'bf_thr_t': [vals['BF_THR_T%d' % k] for k in range(4)],
        'ms_max_iter': vals['MS_MAX_ITER'],
        'ms_offset': vals['MS_OFFSET'],
        'ms_hard_mag': vals['MS_HARD_MAG'],
        'ms_soft_mag': [vals['MS_SOFT_MAG%d' % k] for k in range(4)],
        'soft_llr': [vals['SOFT_LLR%d' % k] for k in range(8)],
    }
    as_int = {}
    for k, v in cfg.items():
        as_int[k] = [int(x) for x in v] if isinstance(v, list) else int(v)
    return as_int


DEFAULTS = read_defaults()


class Model:
    """The C++ model through its DPI-C functions."""

    def __init__(self, path):
        lib = ctypes.CDLL(path)
        lib.bnf_m_ws_get.restype = ctypes.c_uint
        lib.bnf_m_ws_set.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_uint]
        lib.bnf_m_load_code.argtypes = [ctypes.c_int, ctypes.c_char_p]
        self.lib = lib
        self.cfg_written = False

    def set_cfg(self, cfg):
        # Until another setting is written the model keeps its reset values: the cases run
        # at the defaults before that check them against the specification's table.
        if cfg is DEFAULTS and not self.cfg_written:
            return
        self.cfg_written = True
        keys = [cfg['bf_max_iter']] + cfg['bf_thr_w'] + cfg['bf_thr_t'] + \
            [cfg['ms_max_iter'], cfg['ms_offset'], cfg['ms_hard_mag']] + cfg['ms_soft_mag'] + \
            cfg['soft_llr']
        for k, v in enumerate(keys):
            self.lib.bnf_m_set_cfg(k, v)

    def put_bits(self, ws, bits):
        self.lib.bnf_m_ws_clear(ws)
        words = np.packbits(np.asarray(bits, dtype=np.uint8), bitorder='little')
        words = np.concatenate([words, np.zeros(-len(words) % 4, dtype=np.uint8)])
        for k, w in enumerate(words.view('<u4')):
            self.lib.bnf_m_ws_set(ws, k, int(w))

    def get_bits(self, ws, n):
        words = np.array([self.lib.bnf_m_ws_get(ws, k) for k in range((n + 31) // 32)],
                         dtype='<u4')
        return np.unpackbits(words.view(np.uint8), bitorder='little')[:n]

    def get_llr(self, lw, n):
        return np.array([self.lib.bnf_m_lw_get(lw, k) for k in range(n)], dtype=np.int64)

    def put_llr(self, lw, llr):
        for k, v in enumerate(llr):
            self.lib.bnf_m_lw_set(lw, k, int(v))


def syndrome(code, bits):
    c = bits.reshape(code.n_b, code.z)
    s = np.zeros((code.m_b, code.z), dtype=np.uint8)
    for j in range(code.n_b):
        for (i, sh) in code.cols[j]:
            s[i] ^= np.roll(c[j], -sh)          # rot(c_j, s)
    return s


def bf_decode(code, cfg, bits):
    """Bit-flip rule of the specification; returns (ok, iterations, flips, bits)."""
    z = code.z
    c = bits.reshape(code.n_b, z).copy()
    s = syndrome(code, bits)
    passes = 0
    flips = 0
    while s.any():
        if passes == cfg['bf_max_iter']:
            break
        passes += 1
        w = int(s.sum())
        thr = cfg['bf_thr_t'][3]
        for k in range(3):
            if w >= cfg['bf_thr_w'][k]:
                thr = cfg['bf_thr_t'][k]
                break
        contrib = {}
        seen = s.copy()          # S': start of the pass plus updates older than BF_LAG columns
        for j in range(code.n_b):
            old = j - BF_LAG - 1
            if old >= 0:
                for (i, vec) in contrib.pop(old):
                    seen[i] ^= vec
            u = np.zeros(z, dtype=np.int64)
            for (i, sh) in code.cols[j]:
                u += np.roll(seen[i], sh)       # u_k += S'_i[(k - s) mod Z]
            f = (u >= min(thr, len(code.cols[j]))).astype(np.uint8)
            c[j] ^= f
            flips += int(f.sum())
            contrib[j] = [(i, np.roll(f, -sh)) for (i, sh) in code.cols[j]]
            for (i, vec) in contrib[j]:
                s[i] ^= vec                     # the full syndrome, every update applied
        for j in sorted(contrib):
            for (i, vec) in contrib[j]:
                seen[i] ^= vec
        assert np.array_equal(seen, s)
    return (not s.any()), passes, min(flips, 65535), c.reshape(-1)


def ms_decode(code, cfg, soft, llr):
    """Offset min-sum rule of the specification; returns (ok, iterations, hard decisions)."""
    z = code.z
    off = cfg['ms_offset']
    sign = (llr >> 2) & 1
    mag = np.array(cfg['ms_soft_mag'])[llr & 3] if soft else np.full(len(llr),
                                                                       cfg['ms_hard_mag'])
    p = np.where(sign == 1, -mag, mag).astype(np.int64).reshape(code.n_b, z)
    r = np.arange(z)
    layers = []
    for entries in code.rows:
        valid = [e for e in entries if e is not None]
        cols = np.array([e[0] for e in valid])
        pos = (r[None, :] + np.array([e[1] for e in valid])[:, None]) % z
        d = len(valid)
        layers.append({'cols': cols[:, None], 'pos': pos, 'e': np.arange(d)[:, None],
                       'min1': np.zeros(z, np.int64), 'min2': np.zeros(z, np.int64),
                       'idx': np.zeros(z, np.int64), 'rs': np.zeros((d, z), np.int64)})

    def decoded(lay):
        m = np.where(lay['e'] == lay['idx'][None, :], lay['min2'][None, :],
                     lay['min1'][None, :])
        m = np.maximum(m - off, 0)
        return np.where(lay['rs'] == 1, -m, m)

    for it in range(1, cfg['ms_max_iter'] + 1):
        ok = True
        for lay in layers:
            pe = p[lay['cols'], lay['pos']]
            q = np.clip(pe - decoded(lay), -P_MAX, P_MAX)
            hard = (pe < 0).astype(np.int64)
            if np.bitwise_xor.reduce(hard, axis=0).any():
                ok = False
            m = np.minimum(np.abs(q), MAG_MAX)
            idx = np.argmin(m, axis=0)                # first minimum: smallest e on a tie
            min1 = m[idx, r]
            m_other = m.copy()
            m_other[idx, r] = MAG_MAX + 1
            lay['min1'], lay['idx'] = min1, idx
            lay['min2'] = m_other.min(axis=0)
            sq = (q < 0).astype(np.int64)
            lay['rs'] = sq ^ np.bitwise_xor.reduce(sq, axis=0)[None, :]
            pn = np.clip(q + decoded(lay), -P_MAX, P_MAX)
            if ((pn < 0).astype(np.int64) != hard).any():
                ok = False
            p[lay['cols'], lay['pos']] = pn
        if ok:
            return True, it, (p.reshape(-1) < 0).astype(np.uint8)
    return False, cfg['ms_max_iter'], (p.reshape(-1) < 0).astype(np.uint8)


def random_cfg(rng):
    return {
        'bf_max_iter': rng.randint(1, 8),
        'bf_thr_w': sorted([rng.randint(0, 120) for _ in range(3)], reverse=True),
        'bf_thr_t': [rng.randint(1, 4) for _ in range(4)],
        'ms_max_iter': rng.randint(1, 8),
        'ms_offset': rng.randint(0, 7),
        'ms_hard_mag': rng.randint(0, 127),
        'ms_soft_mag': [rng.randint(0, 127) for _ in range(4)],
        'soft_llr': [rng.randint(0, 7) for _ in range(8)],
    }


def flip(bits, n, rng):
    out = bits.copy()
    for k in rng.sample(range(len(bits)), n):
        out[k] ^= 1
    return out


def check_code(m, name, params, rng, errors):
    code, _b, errs = gen_codes.parse_image(gen_codes.read_hex(os.path.join(CASES, name)),
                                           params)
    if errs:
        errors.append('%s: %s' % (name, errs[0]))
        return 0
    if m.lib.bnf_m_load_code(0, os.path.join(CASES, name).encode()) != 0:
        errors.append('%s: the model refuses the image' % name)
        return 0
    n = code.n_b * code.z
    checks = 0

    def expect(what, got, want):
        nonlocal checks
        checks += 1
        if not np.array_equal(np.asarray(got), np.asarray(want)):
            errors.append('%s: %s: model %s, expected %s' % (name, what, str(got)[:60],
                                                             str(want)[:60]))

    def codeword():
        info = np.array([rng.getrandbits(1) for _ in range(code.k_b * code.z)], np.uint8)
        m.put_bits(WS_INFO, info)
        m.lib.bnf_m_encode(0, WS_INFO, WS_CW)
        cw = gen_codes.encode(code, info)
        expect('encode', m.get_bits(WS_CW, n), cw)
        return cw

    fields = [m.lib.bnf_m_code_field(0, f) for f in range(6)]
    expect('code fields', fields, [code.z_log2, code.m_b, code.n_b, code.k_b,
                                   sum(len(c) for c in code.cols.values()),
                                   sum(len(lay) for lay in code.rows)])
    # Bit-flip and hard min-sum at the defaults, then at random register settings.
    plans = [(DEFAULTS, e) for e in (0, 1, 4, 20, 40, 90)] + \
        [(random_cfg(rng), rng.choice((1, 10, 30, 60, 150))) for _ in range(6)]
    for cfg, nerr in plans:
        m.set_cfg(cfg)
        cw = codeword()
        rx = flip(cw, nerr, rng)
        m.put_bits(WS_RX, rx)
        expect('check %d errors' % nerr, m.lib.bnf_m_check(0, WS_RX),
               int(not syndrome(code, rx).any()))
        it = ctypes.c_int()
        fl = ctypes.c_int()
        ok = m.lib.bnf_m_bf_decode(0, WS_RX, WS_OUT, ctypes.byref(it), ctypes.byref(fl))
        w_ok, w_it, w_fl, w_bits = bf_decode(code, cfg, rx)
        expect('bit-flip %d errors: ok, iter, flips' % nerr, [ok, it.value, fl.value],
               [int(w_ok), w_it, w_fl])
        expect('bit-flip %d errors: bits' % nerr, m.get_bits(WS_OUT, n), w_bits)
        m.lib.bnf_m_hard_llr(0, WS_RX, LW)
        llr = (rx.astype(np.int64) << 2)
        ok = m.lib.bnf_m_ms_decode(0, 0, LW, WS_OUT, ctypes.byref(it))
        w_ok, w_it, w_bits = ms_decode(code, cfg, False, llr)
        expect('hard min-sum %d errors: ok, iter' % nerr, [ok, it.value], [int(w_ok), w_it])
        expect('hard min-sum %d errors: bits' % nerr, m.get_bits(WS_OUT, n), w_bits)
    # Soft min-sum: the combiner on three random reads, then the decoder on its output.
    for k in range(6):
        cfg = DEFAULTS if k < 3 else random_cfg(rng)
        m.set_cfg(cfg)
        cw = codeword()
        reads = [flip(cw, rng.choice((20, 80, 200)), rng) for _ in range(3)]
        for ws, rd in zip((WS_R0, WS_R1, WS_R2), reads):
            m.put_bits(ws, rd)
        m.lib.bnf_m_combine(0, WS_R0, WS_R1, WS_R2, LW)
        t = reads[2].astype(np.int64) << 2 | reads[1].astype(np.int64) << 1 | reads[0]
        llr = np.array(cfg['soft_llr'])[t]
        expect('combine', m.get_llr(LW, n), llr)
        it = ctypes.c_int()
        ok = m.lib.bnf_m_ms_decode(0, 1, LW, WS_OUT, ctypes.byref(it))
        w_ok, w_it, w_bits = ms_decode(code, cfg, True, llr)
        expect('soft min-sum: ok, iter', [ok, it.value], [int(w_ok), w_it])
        expect('soft min-sum: bits', m.get_bits(WS_OUT, n), w_bits)
    # Soft inputs written directly: every 3-bit value, biased towards the codeword.
    m.set_cfg(DEFAULTS)
    cw = codeword()
    llr = np.array([(b ^ (rng.random() < 0.02)) << 2 | rng.randint(0, 3) for b in cw])
    m.put_llr(LW, llr)
    it = ctypes.c_int()
    ok = m.lib.bnf_m_ms_decode(0, 1, LW, WS_OUT, ctypes.byref(it))
    w_ok, w_it, w_bits = ms_decode(code, DEFAULTS, True, llr)
    expect('soft min-sum, direct LLRs: ok, iter', [ok, it.value], [int(w_ok), w_it])
    expect('soft min-sum, direct LLRs: bits', m.get_bits(WS_OUT, n), w_bits)
    return checks


def tiny_code(rng):
    """A small random code of the specified structure: Z = 4 or 8, M_b = 4..6, information
    columns of weight 1..4 (4-cycles allowed), each layer's edges in random order with random
    bubbles. Small codes reach corner cases (ties, saturation, sign changes, iteration limits)
    that the resident codes seldom do."""
    z_log2 = rng.choice((2, 3))
    z = 1 << z_log2
    m_b = rng.randint(4, 6)
    k_b = rng.randint(2, 6)
    cols = gen_codes.parity_circulants(k_b, m_b)
    for j in range(k_b):
        rows = sorted(rng.sample(range(m_b), rng.randint(1, min(4, m_b))))
        cols[j] = [(r, rng.randrange(z)) for r in rows]
    code = gen_codes.Code(z_log2, m_b, k_b + m_b, cols)
    code.rows = []
    for i in range(m_b):
        edges = code.layer_cols(i)
        rng.shuffle(edges)
        for _ in range(rng.randint(0, 2)):
            edges.insert(rng.randint(1, len(edges)), None)
        code.rows.append(edges)
    params = {'Z_MAX': z, 'BC_MAX': code.n_b, 'BR_MAX': m_b, 'CPC': 1}
    return code, gen_codes.code_image(code, params)


def check_tiny(m, rng, errors, path, n_codes, n_trials, defaults=False):
    """Random tiny codes and inputs, at random register settings or (defaults) at the model's
    reset values: C++ against NumPy. Tiny syndromes (up to 48 checks) cross every syndrome
    weight bound of the default table, and failing decodes run to the iteration limits."""
    checks = 0
    for c_idx in range(n_codes):
        code, words = tiny_code(rng)
        with open(path, 'w') as f:
            f.write(''.join('%08x\n' % w for w in words))
        if m.lib.bnf_m_load_code(1, path.encode()) != 0:
            errors.append('tiny code %d: the model refuses the image' % c_idx)
            continue
        n = code.n_b * code.z
        if defaults and c_idx == 0:
            # The whole SOFT_LLR table: bit n carries the triple t = n mod 8.
            for ws, sh in ((WS_R0, 0), (WS_R1, 1), (WS_R2, 2)):
                m.put_bits(ws, [(k >> sh) & 1 for k in range(n)])
            m.lib.bnf_m_combine(1, WS_R0, WS_R1, WS_R2, LW)
            checks += 1
            if m.get_llr(LW, 8).tolist() != DEFAULTS['soft_llr']:
                errors.append('reset SOFT_LLR table %s, expected %s'
                              % (m.get_llr(LW, 8).tolist(), DEFAULTS['soft_llr']))
        for t in range(n_trials):
            if defaults:
                cfg = DEFAULTS
                bits = np.array([rng.getrandbits(1) for _ in range(n)], np.uint8)
                w = int(syndrome(code, bits).sum())
                m.set_cfg(cfg)
                m.put_bits(WS_RX, bits)
                it = ctypes.c_int()
                fl = ctypes.c_int()
                got = [m.lib.bnf_m_bf_decode(1, WS_RX, WS_OUT, ctypes.byref(it),
                                             ctypes.byref(fl)), it.value, fl.value,
                       m.get_bits(WS_OUT, n).tolist()]
                w_ok, w_it, w_fl, w_bits = bf_decode(code, cfg, bits)
                checks += 1
                if got != [int(w_ok), w_it, w_fl, w_bits.tolist()]:
                    errors.append('reset values, tiny code %d trial %d (weight %d): bit-flip: '
                                  'model %s, expected %s' % (c_idx, t, w, got[:3],
                                                             [int(w_ok), w_it, w_fl]))
                for soft in (0, 1):
                    llr = np.array([rng.randint(0, 7) for _ in range(n)])
                    m.put_llr(LW, llr)
                    ok = m.lib.bnf_m_ms_decode(1, soft, LW, WS_OUT, ctypes.byref(it))
                    got = [ok, it.value, m.get_bits(WS_OUT, n).tolist()]
                    w_ok, w_it, w_bits = ms_decode(code, cfg, bool(soft), llr)
                    checks += 1
                    if got != [int(w_ok), w_it, w_bits.tolist()]:
                        errors.append('reset values, tiny code %d trial %d: min-sum: model %s, '
                                      'expected %s' % (c_idx, t, got[:2], [int(w_ok), w_it]))
                continue
            cfg = random_cfg(rng)
            cfg['bf_max_iter'] = rng.randint(1, 12)
            cfg['ms_max_iter'] = rng.randint(1, 12)
            if t % 2:
                cfg['ms_offset'] = rng.randint(0, 2)
                cfg['ms_hard_mag'] = rng.randint(0, 40)
                cfg['ms_soft_mag'] = [rng.randint(0, 12) for _ in range(4)]
            bits = np.array([rng.getrandbits(1) for _ in range(n)], np.uint8)
            w = int(syndrome(code, bits).sum())
            if t % 3 == 0:      # a syndrome-weight bound equal to the weight at ingest
                cfg['bf_thr_w'][rng.randrange(3)] = w
            m.set_cfg(cfg)
            m.put_bits(WS_RX, bits)
            it = ctypes.c_int()
            fl = ctypes.c_int()
            got = [m.lib.bnf_m_check(1, WS_RX),
                   m.lib.bnf_m_bf_decode(1, WS_RX, WS_OUT, ctypes.byref(it), ctypes.byref(fl))]
            got += [it.value, fl.value, m.get_bits(WS_OUT, n).tolist()]
            w_ok, w_it, w_fl, w_bits = bf_decode(code, cfg, bits)
            want = [int(w == 0), int(w_ok), w_it, w_fl, w_bits.tolist()]
            checks += 1
            if got != want:
                errors.append('tiny code %d trial %d: bit-flip: model %s, expected %s'
                              % (c_idx, t, got[:4], want[:4]))
            for soft in (0, 1):
                llr = np.array([rng.randint(0, 7) for _ in range(n)])
                m.put_llr(LW, llr)
                ok = m.lib.bnf_m_ms_decode(1, soft, LW, WS_OUT, ctypes.byref(it))
                got = [ok, it.value, m.get_bits(WS_OUT, n).tolist()]
                w_ok, w_it, w_bits = ms_decode(code, cfg, bool(soft), llr)
                checks += 1
                if got != [int(w_ok), w_it, w_bits.tolist()]:
                    errors.append('tiny code %d trial %d: %s min-sum: model %s, expected %s'
                                  % (c_idx, t, 'soft' if soft else 'hard', got[:2],
                                     [int(w_ok), w_it]))
    return checks


def main():
    if len(sys.argv) != 2:
        print('TEST FAILED: model_xcheck: usage: model_xcheck.py LIBRARY')
        return 1
    m = Model(sys.argv[1])
    rng = random.Random(0x58434B)
    errors = []
    total = 0
    with tempfile.TemporaryDirectory() as tmp:
        checks = check_tiny(m, rng, errors, os.path.join(tmp, 'tiny.hex'), 30, 10,
                            defaults=True)
        total += checks
        print('reset values on tiny random codes: %d comparisons, %s'
              % (checks, 'all equal' if not errors else '%d differ' % len(errors)))
    for cfg_name in sorted(gen_codes.RESIDENT):
        params = gen_codes.read_cfg(cfg_name)
        for idx in range(len(gen_codes.RESIDENT[cfg_name])):
            name = 'codes_%s_%d.hex' % (cfg_name, idx)
            n_err = len(errors)
            checks = check_code(m, name, params, rng, errors)
            total += checks
            print('%s: %d comparisons, %s' % (name, checks,
                                              'all equal' if len(errors) == n_err else
                                              '%d differ' % (len(errors) - n_err)))
    with tempfile.TemporaryDirectory() as tmp:
        n_err = len(errors)
        checks = check_tiny(m, rng, errors, os.path.join(tmp, 'tiny.hex'), 60, 20)
        total += checks
        print('tiny random codes: %d comparisons, %s' % (checks, 'all equal' if
                                                       len(errors) == n_err else
                                                       '%d differ' % (len(errors) - n_err)))
    for e in errors[:20]:
        print(e)
    if errors:
        print('TEST FAILED: model_xcheck: %s' % errors[0])
        return 1
    print('TEST PASSED: model_xcheck')
    return 0


if __name__ == '__main__':
    sys.exit(main())
