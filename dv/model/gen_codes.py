#!/usr/bin/env python3
"""Resident LDPC codes of Basalt-NFC: build, verify and write the code-table images.

Builds the resident codes of every configuration as the LDPC codec page ("Code structure",
"Resident codes", "Code-table image") defines them, from a fixed seed, and writes one image per
code to dv/tests/cases/codes_<cfg>_<n>.hex. Each image is checked before it is written, and
--check checks the committed images again:

- structure: header fields, column-major and row-major lists describing the same circulants,
  the parity part exactly as specified, lanes and bubbles of the row-major list;
- girth of at least six: no two block columns share two block rows a, b with
  s(a, j1) - s(a, j2) + s(b, j2) - s(b, j1) = 0 mod Z (information and parity part);
- full rank of the parity part of H over GF(2) (galois);
- H * c = 0 over GF(2) (galois) for random codewords encoded by the recurrence of the LDPC
  codec page.

BCH-enabled codes (the Outer BCH code page, "Code-table field"): one per configuration, not
resident, with the 2,096-byte information part of the outer BCH code's sector layout and the
configuration's codeword length and block-column limit, its strength bch_t = T_MAX in header
word 2 [19:16]; written to dv/tests/cases/codes_<cfg>_bch.hex and checked as the others are.

Usage: python3 dv/model/gen_codes.py           write the images
       python3 dv/model/gen_codes.py --check   regenerate into a temporary folder, compare with
                                               the committed images, re-run all checks
Information columns have weight 4 where a layer's edge limit (ROW_W_MAX = 64) allows it; a
code whose layers cannot hold 4 circulants per information column gets the fewest weight-3
columns that fit (enterprise code 3, M_b = 8). Shifts come from a seeded random search that
rejects every shift creating a 4-cycle. Each layer's entries are ordered so that block columns
shared with the next layer come first and those shared with the previous layer last (the
min-sum decoder then writes a shared posterior early and reads it late).
"""

import argparse
import os
import re
import sys
import tempfile

import numpy as np
import galois

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES_REL = os.path.join('dv', 'tests', 'cases')
COMMAND = 'python3 dv/model/gen_codes.py'

INFO_BITS = 16640          # 2,080-byte information part of every resident code
BCH_INFO_BITS = 16768      # 2,096-byte information part of a BCH-enabled code
ROW_W_MAX = 64             # edges per layer, the min-sum idx field is 6 bits
INFO_COL_WEIGHT = 4        # circulants per information column, at most
COL_BASE = 16              # first column-major entry of the image
SEED = 0x42534C54          # generator seed; each code derives its own stream from it
N_HC_WORDS = 8             # random codewords per code for the H * c check

# M_b of each resident code, code index order (the LDPC codec page, "Resident codes").
CFG_NAMES = {'enterprise': 'enterprise-8ch', 'boot': 'boot-2ch'}
RESIDENT = {
    'enterprise': [14, 12, 10, 8],
    'boot': [56, 48],
}
# BCH-enabled code of each configuration: (M_b, bch_t); N_b stays that of code 0 (the
# configuration's codeword length), bch_t is the configuration's T_MAX.
BCH_CODE = {
    'enterprise': (13, 8),
    'boot': (52, 4),
}
BCH_IDX = 4                # stream index of the BCH-enabled code in the generator's seeds

MASK64 = (1 << 64) - 1


class Rng:
    """SplitMix64: a fixed, library-independent random stream (reproducible everywhere)."""

    def __init__(self, seed):
        self.state = seed & MASK64

    def next64(self):
        self.state = (self.state + 0x9E3779B97F4A7C15) & MASK64
        z = self.state
        z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
        z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & MASK64
        return z ^ (z >> 31)

    def below(self, n):
        return self.next64() % n


def read_cfg(cfg):
    """Parameters of a configuration from its localparam include file."""
    path = os.path.join(REPO, 'rtl', 'include', 'bnf_cfg_%s.vh' % cfg)
    params = {}
    pat = re.compile(r'^\s*localparam\s+integer\s+(\w+)\s*=\s*(\d+)\s*;')
    with open(path) as f:
        for line in f:
            m = pat.match(line)
            if m:
                params[m.group(1)] = int(m.group(2))
    for key in ('Z_MAX', 'BC_MAX', 'BR_MAX', 'CPC', 'NUM_CODES', 'BCH_T_MAX'):
        if key not in params:
            raise SystemExit('gen_codes: %s missing in %s' % (key, path))
    return params


def image_layout(params):
    """Word addresses of the image: (ROW_BASE, CTAB_COL_MAX, CTAB_ROW_MAX, image length)."""
    col_max = 4 * params['BC_MAX']
    row_max = col_max + 2 * params['BR_MAX']
    row_base = COL_BASE + col_max
    return row_base, col_max, row_max, row_base + row_max


def parity_circulants(k_b, m_b):
    """Parity part of the LDPC codec page: {column: [(row, shift), ...]}."""
    r_mid = m_b // 2
    par = {k_b: [(0, 1), (r_mid, 0), (m_b - 1, 1)]}
    for t in range(1, m_b):
        par[k_b + t] = [(t - 1, 0), (t, 0)]
    return par


class Code:
    """One code: cols maps every block column to its circulants [(row, shift)] by row."""

    def __init__(self, z_log2, m_b, n_b, cols, bch_t=0):
        self.bch_t = bch_t
        self.z_log2 = z_log2
        self.z = 1 << z_log2
        self.m_b = m_b
        self.n_b = n_b
        self.k_b = n_b - m_b
        self.cols = cols
        self.rows = None       # row-major entries per layer: [(col, shift) or None]

    def layer_cols(self, i):
        return [(j, s) for j in range(self.n_b) for (r, s) in self.cols[j] if r == i]


def lane_of(col, cpc):
    return col & 1 if cpc == 2 else 0


def build_code(params, cfg_idx, code_idx, m_b, info_bits=INFO_BITS, bch_t=0):
    """Rows and shifts of one code, then the row-major lane order."""
    z = params['Z_MAX']
    z_log2 = z.bit_length() - 1
    cpc = params['CPC']
    k_b = info_bits // z
    n_b = k_b + m_b
    rng = Rng(SEED + (cfg_idx << 8) + code_idx)
    cols = {}
    cols.update(parity_circulants(k_b, m_b))
    n_lanes = 2 if cpc == 2 else 1
    cap = ROW_W_MAX // n_lanes
    # Edges per row and lane (with CPC = 2 the lane is the block column parity), parity included.
    cnt = [[0] * m_b for _ in range(n_lanes)]
    for j, circ in cols.items():
        for (r, _s) in circ:
            cnt[lane_of(j, cpc)][r] += 1
    # Column weights: 4 unless a lane's layers cannot hold them; the weight-3 columns that are
    # needed are spread evenly over the lane's columns.
    weight = {}
    for lane in range(n_lanes):
        lane_cols = [j for j in range(k_b) if lane_of(j, cpc) == lane]
        n = len(lane_cols)
        budget = sum(cap - c for c in cnt[lane])
        n4 = max(0, min(n, budget - 3 * n))
        if 3 * n > budget:
            raise SystemExit('gen_codes: M_b = %d cannot hold the information columns' % m_b)
        n3 = n - n4
        for q, j in enumerate(lane_cols):
            weight[j] = 3 if (q * n3) // n != ((q + 1) * n3) // n else INFO_COL_WEIGHT
    # Row choice: most remaining room in the lane first, then the least used row pairs.
    pair_cnt = np.zeros((m_b, m_b), dtype=np.int64)
    for j in range(k_b):
        lane = lane_of(j, cpc)
        chosen = []
        for _ in range(weight[j]):
            best = None
            for r in range(m_b):
                if r in chosen:
                    continue
                room = cap - cnt[lane][r]
                if room <= 0:
                    continue
                pairs = sum(int(pair_cnt[r][c]) for c in chosen)
                # With two lanes, prefer rows where this lane lags the other: a layer whose
                # lanes differ by d entries carries d bubbles.
                lag = cnt[lane][r] - cnt[1 - lane][r] if n_lanes == 2 else 0
                key = (-room, lag, pairs, rng.below(1 << 20))
                if best is None or key < best[0]:
                    best = (key, r)
            if best is None:
                raise SystemExit('gen_codes: no room for column %d' % j)
            chosen.append(best[1])
            cnt[lane][best[1]] += 1
        for a in chosen:
            for b in chosen:
                if a != b:
                    pair_cnt[a][b] += 1
        cols[j] = sorted((r, 0) for r in chosen)
    # Shifts: for every row pair, the differences s(a) - s(b) of the columns holding both rows
    # must be distinct (no 4-cycle); parity columns are fixed and placed first.
    used = {}
    for j in range(k_b, n_b):
        record_diffs(used, cols[j], z)
    for j in range(k_b):
        rows = [r for (r, _s) in cols[j]]
        for _attempt in range(10000):
            shifts = [rng.below(z)]
            ok = True
            for t in range(1, len(rows)):
                cand = []
                for s in range(z):
                    if all(((shifts[q] - s) % z) not in used.get((rows[q], rows[t]), ())
                           for q in range(t)):
                        cand.append(s)
                if not cand:
                    ok = False
                    break
                shifts.append(cand[rng.below(len(cand))])
            if ok:
                break
        else:
            raise SystemExit('gen_codes: no 4-cycle-free shifts for column %d' % j)
        cols[j] = list(zip(rows, shifts))
        record_diffs(used, cols[j], z)
    code = Code(z_log2, m_b, n_b, cols, bch_t)
    code.rows = order_layers(code, cpc)
    return code


def record_diffs(used, circ, z):
    for qa in range(len(circ)):
        for qb in range(qa + 1, len(circ)):
            (a, sa), (b, sb) = circ[qa], circ[qb]
            used.setdefault((a, b), set()).add((sa - sb) % z)


def order_layers(code, cpc):
    """Row-major entries per layer in lane order; None is a bubble."""
    sets = [set(j for (j, _s) in code.layer_cols(i)) for i in range(code.m_b)]
    layers = []
    for i in range(code.m_b):
        prev_set = sets[(i - 1) % code.m_b]
        next_set = sets[(i + 1) % code.m_b]

        def key(entry):
            j = entry[0]
            return (int(j in prev_set) - int(j in next_set), j)

        edges = sorted(code.layer_cols(i), key=key)
        if cpc == 2:
            lane0 = [e for e in edges if e[0] % 2 == 0]
            lane1 = [e for e in edges if e[0] % 2 == 1]
            entries = []
            for p in range(max(len(lane0), len(lane1))):
                entries.append(lane0[p] if p < len(lane0) else None)
                entries.append(lane1[p] if p < len(lane1) else None)
        else:
            entries = edges
        layers.append(entries)
    return layers


def code_image(code, params):
    """The image words of the LDPC codec page "Code-table image"."""
    row_base, col_max, row_max, length = image_layout(params)
    words = [0] * length
    col_entries = []
    for j in range(code.n_b):
        circ = code.cols[j]
        for q, (r, s) in enumerate(circ):
            last = 1 if q == len(circ) - 1 else 0
            col_entries.append(s | (r << 8) | (j << 14) | (last << 31))
    row_entries = []
    for entries in code.rows:
        for q, e in enumerate(entries):
            last = 1 if q == len(entries) - 1 else 0
            if e is None:
                row_entries.append(last << 31)
            else:
                row_entries.append(e[1] | (e[0] << 8) | (1 << 30) | (last << 31))
    if len(col_entries) > col_max or len(row_entries) > row_max:
        raise SystemExit('gen_codes: code does not fit the image')
    words[0] = code.z_log2 | (code.m_b << 8) | (code.n_b << 16)
    words[1] = code.k_b | (len(col_entries) << 16)
    words[2] = len(row_entries) | (code.bch_t << 16)
    words[COL_BASE:COL_BASE + len(col_entries)] = col_entries
    words[row_base:row_base + len(row_entries)] = row_entries
    return words


def hex_text(cfg, idx, code, words, params):
    rate = code.k_b / code.n_b
    n_edges = sum(len(c) for c in code.cols.values())
    n_row = words[2] & 0xFFF
    what = 'code %d' % idx if code.bch_t == 0 else 'BCH-enabled code, bch_t = %d' % code.bch_t
    lines = [
        '// Generated test input: LDPC code-table image, do not edit.',
        '// Written by: %s' % COMMAND,
        '// Configuration %s, %s: Z = %d, M_b = %d, N_b = %d, K_b = %d, rate %.3f.'
        % (CFG_NAMES[cfg], what, code.z, code.m_b, code.n_b, code.k_b, rate),
        '// %d circulants (n_col), %d row-major entries (n_row), bubbles: %d;'
        % (n_edges, n_row, n_row - n_edges),
        '// one 32-bit word per line, word address 0 first (the LDPC codec page, '
        '"Code-table image").',
    ]
    lines += ['%08x' % w for w in words]
    return '\n'.join(lines) + '\n'


def read_hex(path):
    words = []
    with open(path) as f:
        for line in f:
            line = line.strip()
            if not line or line.startswith('//'):
                continue
            words.append(int(line, 16))
    return words


def parse_image(words, params):
    """Decode and check the structure of an image; returns (code, bubbles, errors)."""
    errs = []
    row_base, col_max, row_max, length = image_layout(params)
    if len(words) != length:
        return None, 0, ['image has %d words, expected %d' % (len(words), length)]
    z_log2 = words[0] & 0xF
    m_b = (words[0] >> 8) & 0xFF
    n_b = (words[0] >> 16) & 0x3FF
    k_b = words[1] & 0x3FF
    n_col = (words[1] >> 16) & 0xFFF
    n_row = words[2] & 0xFFF
    bch_t = (words[2] >> 16) & 0xF
    if (words[0] >> 26 or (words[0] >> 4) & 0xF or words[1] & 0xF000FC00
            or words[2] & 0xFFF0F000):
        errs.append('header reserved bits set')
    if bch_t > params['BCH_T_MAX']:
        errs.append('bch_t %d above the configuration\'s T_MAX' % bch_t)
    if bch_t and (n_b - m_b) << z_log2 != BCH_INFO_BITS:
        errs.append('a BCH-enabled code needs %d information bits' % BCH_INFO_BITS)
    if any(words[3:COL_BASE]):
        errs.append('reserved words 3..15 not zero')
    if (1 << z_log2) > params['Z_MAX'] or n_b > params['BC_MAX'] or m_b > params['BR_MAX']:
        errs.append('header exceeds the configuration')
    if m_b < 4 or k_b != n_b - m_b:
        errs.append('header k_b/m_b/n_b inconsistent')
    if n_col > col_max or n_row > row_max:
        errs.append('entry counts exceed the image')
        return None, 0, errs
    if any(words[COL_BASE + n_col:row_base]) or any(words[row_base + n_row:]):
        errs.append('unused entries not zero')
    z = 1 << z_log2
    cols = {j: [] for j in range(n_b)}
    prev = (-1, -1)
    for q in range(n_col):
        w = words[COL_BASE + q]
        s, r, j, last = w & 0xFF, (w >> 8) & 0x3F, (w >> 14) & 0x3FF, w >> 31
        if (w >> 24) & 0x7F:
            errs.append('column entry %d reserved bits set' % q)
        if (j, r) <= prev or j >= n_b or r >= m_b or s >= z:
            errs.append('column entry %d out of order or range' % q)
            continue
        nxt = COL_BASE + q + 1
        next_col = (words[nxt] >> 14) & 0x3FF if q + 1 < n_col else -1
        if last != (1 if next_col != j else 0):
            errs.append('column entry %d last flag wrong' % q)
        prev = (j, r)
        cols[j].append((r, s))
    par = parity_circulants(k_b, m_b)
    for j in range(n_b):
        if j >= k_b:
            if cols[j] != par[j]:
                errs.append('parity column %d differs from the specification' % j)
        elif not 1 <= len(cols[j]) <= INFO_COL_WEIGHT:
            errs.append('information column %d has weight %d' % (j, len(cols[j])))
    code = Code(z_log2, m_b, n_b, cols, bch_t)
    cpc = params['CPC']
    layers = []
    entries = []
    for q in range(n_row):
        w = words[row_base + q]
        valid, last = (w >> 30) & 1, w >> 31
        if (w >> 18) & 0xFFF:
            errs.append('row entry %d reserved bits set' % q)
        if valid:
            entries.append(((w >> 8) & 0x3FF, w & 0xFF))
        else:
            if w & 0x3FFFFFFF:
                errs.append('bubble %d carries a column or shift' % q)
            entries.append(None)
        if last:
            layers.append(entries)
            entries = []
    if entries:
        errs.append('row-major list does not end with a last entry')
    if len(layers) != m_b:
        errs.append('row-major list has %d layers, expected %d' % (len(layers), m_b))
        return code, 0, errs
    bubbles = 0
    for i, ent in enumerate(layers):
        valid = [e for e in ent if e is not None]
        bubbles += len(ent) - len(valid)
        if len(valid) > ROW_W_MAX:
            errs.append('layer %d has %d edges' % (i, len(valid)))
        if cpc == 2:
            if len(ent) % 2:
                errs.append('layer %d has an odd number of entries' % i)
            for q, e in enumerate(ent):
                if e is not None and e[0] % 2 != q % 2:
                    errs.append('layer %d entry %d in the wrong lane' % (i, q))
            for p in range(0, len(ent) - 1, 2):
                if ent[p] is None and ent[p + 1] is None:
                    errs.append('layer %d pair %d holds two bubbles' % (i, p // 2))
        elif len(valid) != len(ent):
            errs.append('layer %d has a bubble with one lane' % i)
        if sorted(valid) != sorted(code.layer_cols(i)):
            errs.append('layer %d differs from the column-major list' % i)
    code.rows = layers
    return code, bubbles, errs


def girth_errors(code):
    """Every 4-cycle: two block columns sharing rows a, b with equal shift differences."""
    errs = []
    seen = {}
    for j in range(code.n_b):
        circ = code.cols[j]
        for qa in range(len(circ)):
            for qb in range(qa + 1, len(circ)):
                (a, sa), (b, sb) = circ[qa], circ[qb]
                key = (a, b, (sa - sb) % code.z)
                if key in seen:
                    errs.append('4-cycle: columns %d and %d, rows %d and %d'
                                % (seen[key], j, a, b))
                else:
                    seen[key] = j
    return errs


def dense_h(code):
    """H as a 0/1 array, circulant (i, j, s): check i*Z + r involves bit j*Z + (r + s) mod Z."""
    z = code.z
    h = np.zeros((code.m_b * z, code.n_b * z), dtype=np.uint8)
    r = np.arange(z)
    for j in range(code.n_b):
        for (i, s) in code.cols[j]:
            h[i * z + r, j * z + (r + s) % z] = 1
    return h


def encode(code, info):
    """the LDPC codec page "Encoding": the recurrence over the dual-diagonal parity part."""
    z = code.z
    u = info.reshape(code.k_b, z)
    lam = np.zeros((code.m_b, z), dtype=np.uint8)
    for j in range(code.k_b):
        for (i, s) in code.cols[j]:
            lam[i] ^= np.roll(u[j], -s)       # rot(v, s)[r] = v[(r + s) mod Z]
    r_mid = code.m_b // 2
    p = np.zeros((code.m_b, z), dtype=np.uint8)
    p[0] = np.bitwise_xor.reduce(lam, axis=0)
    p[1] = lam[0] ^ np.roll(p[0], -1)
    for t in range(1, code.m_b - 1):
        p[t + 1] = lam[t] ^ p[t]
        if t == r_mid:
            p[t + 1] ^= p[0]
    return np.concatenate([info, p.reshape(-1)])


def algebra_errors(code, seed):
    """galois GF(2): full rank of the parity part, H * c = 0 for encoded random codewords."""
    errs = []
    gf2 = galois.GF(2)
    h = dense_h(code)
    n_par = code.m_b * code.z
    rank = np.linalg.matrix_rank(gf2(h[:, code.k_b * code.z:]))
    if rank != n_par:
        errs.append('parity part has rank %d of %d' % (rank, n_par))
    rng = Rng(seed)
    words = []
    for _ in range(N_HC_WORDS):
        info = np.array([rng.below(2) for _ in range(code.k_b * code.z)], dtype=np.uint8)
        words.append(encode(code, info))
    cw = gf2(np.stack(words, axis=1))
    syn = gf2(h) @ cw
    if np.count_nonzero(syn):
        errs.append('H * c != 0 for an encoded codeword')
    return errs


def verify(words, params, seed):
    code, bubbles, errs = parse_image(words, params)
    if code is not None and not errs:
        errs += girth_errors(code)
        errs += algebra_errors(code, seed)
    return code, bubbles, errs


def generate(out_dir, quiet=False):
    """Build every resident code, check it and write its image; returns False on an error."""
    ok = True
    for cfg_idx, cfg in enumerate(sorted(RESIDENT)):
        params = read_cfg(cfg)
        if len(RESIDENT[cfg]) != params['NUM_CODES']:
            raise SystemExit('gen_codes: NUM_CODES of %s differs from the resident codes' % cfg)
        for idx, m_b in enumerate(RESIDENT[cfg]):
            code = build_code(params, cfg_idx, idx, m_b)
            words = code_image(code, params)
            _c, bubbles, errs = verify(words, params, SEED ^ (cfg_idx << 8) ^ idx)
            name = 'codes_%s_%d.hex' % (cfg, idx)
            for e in errs:
                print('%s: %s' % (name, e))
            ok = ok and not errs
            with open(os.path.join(out_dir, name), 'w') as f:
                f.write(hex_text(cfg, idx, code, words, params))
            if not quiet:
                print_summary(name, code, bubbles, errs)
        m_b, bch_t = BCH_CODE[cfg]
        n_b = INFO_BITS // params['Z_MAX'] + RESIDENT[cfg][0]
        code = build_code(params, cfg_idx, BCH_IDX, m_b, BCH_INFO_BITS, bch_t)
        if code.n_b != n_b or code.n_b > params['BC_MAX'] or bch_t != params['BCH_T_MAX']:
            raise SystemExit('gen_codes: the BCH-enabled code of %s does not fit' % cfg)
        words = code_image(code, params)
        _c, bubbles, errs = verify(words, params, SEED ^ (cfg_idx << 8) ^ BCH_IDX)
        name = bch_name(cfg)
        for e in errs:
            print('%s: %s' % (name, e))
        ok = ok and not errs
        with open(os.path.join(out_dir, name), 'w') as f:
            f.write(hex_text(cfg, BCH_IDX, code, words, params))
        if not quiet:
            print_summary(name, code, bubbles, errs)
    return ok


def bch_name(cfg):
    return 'codes_%s_bch.hex' % cfg


def print_summary(name, code, bubbles, errs):
    weights = [len(code.cols[j]) for j in range(code.k_b)]
    lw = [sum(1 for e in lay if e is not None) for lay in code.rows]
    print('%s: Z=%d M_b=%d N_b=%d bch_t=%d, %d weight-3 info columns, layer edges %d..%d,'
          ' bubbles: %d, girth >= 6, parity part full rank, H*c = 0: %s'
          % (name, code.z, code.m_b, code.n_b, code.bch_t, weights.count(3), min(lw), max(lw),
             bubbles, 'yes' if not errs else 'NO'))


def check():
    """Regenerate into a temporary folder, compare with the committed images, re-verify them."""
    why = []
    with tempfile.TemporaryDirectory() as tmp:
        if not generate(tmp, quiet=True):
            why.append('regenerated codes fail their checks')
        for cfg_idx, cfg in enumerate(sorted(RESIDENT)):
            params = read_cfg(cfg)
            names = ['codes_%s_%d.hex' % (cfg, idx) for idx in range(len(RESIDENT[cfg]))]
            for idx, name in enumerate(names + [bch_name(cfg)]):
                path = os.path.join(REPO, CASES_REL, name)
                if not os.path.exists(path):
                    why.append('%s missing' % name)
                    continue
                with open(path) as f_a, open(os.path.join(tmp, name)) as f_b:
                    if f_a.read() != f_b.read():
                        why.append('%s differs from the regenerated image' % name)
                _c, bubbles, errs = verify(read_hex(path), params, SEED ^ 0x5A5A ^ idx)
                for e in errs:
                    print('%s: %s' % (name, e))
                    why.append('%s: %s' % (name, e))
                print('%s: matches, girth >= 6, parity part full rank, H*c = 0 on %d '
                      'codewords, bubbles: %d' % (name, N_HC_WORDS, bubbles) if not errs else
                      '%s: FAILED' % name)
    if why:
        print('TEST FAILED: codes_check: %s' % why[0])
        return 1
    print('TEST PASSED: codes_check')
    return 0


def main():
    ap = argparse.ArgumentParser(description=__doc__.split('\n')[0])
    ap.add_argument('--check', action='store_true',
                    help='compare the committed images with a fresh build and re-check them')
    args = ap.parse_args()
    if args.check:
        return check()
    out_dir = os.path.join(REPO, CASES_REL)
    os.makedirs(out_dir, exist_ok=True)
    return 0 if generate(out_dir) else 1


if __name__ == '__main__':
    sys.exit(main())
