#!/usr/bin/env python3
"""Draw the RTL lines of the mutant check (the Test plan page, "Mutants").

Usage: draw.py [--rev REV] [--count N]

Reads every rtl/**/*.v file at git revision REV (default: the revision the committed draw was
made on, so the draw reproduces after the RTL has moved on), lists its candidate lines, shuffles
the list once with GNU shuf and prints the first N drawn lines (default 80), then the selection:
the first 15 control and the first 15 datapath lines in drawn order.

Candidate lines. Comments are removed first. A candidate is the first line of one statement of
logic: a continuous assignment (assign), a procedural assignment (target = or <=), a condition
(if, else if, case) or a case item (a constant or default followed by a colon). Not candidates:
declarations (wire, reg, integer, localparam, parameter, genvar, with or without an initial
value), module headers and port lists, instance connections (lines starting with a dot), for
loops, generate conditions (an if whose block is labelled g_*), the asynchronous reset test of a
register block (if (!rst_n)), assignments to lint sinks (*_unused), elaboration checks,
preprocessor lines and the technology branch of a wrapper (`ifdef BNF_ASAP7, which simulation
never builds).
The RTL holds no assertion code (the assertions are in bound checkers under dv/checkers).

Class. A condition, a case header and a case item without a statement are control. An
assignment is control when one of the underscore-separated words of its target's name (the
register or wire, without an index, a stage suffix _q, _d, _r, _n, _nxt or _next, and the unit's
prefix, the first word of a name of two or more) is in CONTROL_WORDS below: states, valids, readies, requests,
grants, enables, counters, pointers, credits, flags of a handshake or a sequence; every other
assignment is datapath (data, addresses, codes, messages, sums, fields carried along).

Shuffle. The candidates, as "file:line" in path and line order, go to
`shuf --random-source=STREAM`, where STREAM is a fixed byte stream: SHA-256 in counter mode of
SEED (block i is SHA-256 of SEED followed by the decimal i), 1 MiB long. shuf is GNU coreutils;
the draw of the table was made with coreutils 9.7.
"""
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile

SEED = b'basalt-nfc mutants 2026-12-19'
# the revision the committed draw (dv/mutants/mutants.tsv) was made on
DRAW_REV = '6cba687001e7c8aab160c37dc83120b6368b8f5c'
STREAM_BYTES = 1 << 20

CONTROL_WORDS = {
    'state', 'st', 'fsm', 'v', 'vld', 'valid', 'rdy', 'ready', 'req', 'reqs', 'gnt', 'grant',
    'ack', 'en', 'ena', 'enable', 'busy', 'done', 'cnt', 'count', 'ptr', 'credit', 'credits',
    'cred', 'full', 'empty', 'hold', 'stall', 'start', 'last', 'first', 'sel', 'pend', 'pending',
    'wait', 'ok', 'phase', 'abort', 'go', 'stop', 'run', 'live', 'idle', 'act', 'active', 'lock',
    'pop', 'push', 'fire', 'issue', 'kick', 'inbusy', 'timer', 'timeout', 'tick', 'avail',
    'alloc', 'free', 'ptrs', 'head', 'tail', 'next', 'nxt', 'step', 'iter', 'due', 'arm',
    'armed', 'flush', 'clr', 'clear', 'set', 'pick', 'win', 'tok', 'turn', 'rr', 'age', 'aged',
    'susp', 'resume', 'elig', 'drain', 'retry', 'guard', 'we', 'chain', 'pair', 'term', 'exit',
    'mode', 'wptr', 'rptr', 'level', 'fill', 'room', 'space',
}

DECL = re.compile(r'^\s*(wire|reg|integer|localparam|parameter|genvar|input|output|inout|'
                  r'function|endfunction|task|endtask|module|endmodule|generate|endgenerate|'
                  r'always|initial)\b')
ASSIGN = re.compile(r'^\s*assign\s+(\{?[A-Za-z_]\w*)')
PROC = re.compile(r'^\s*(?:\{\s*)?([A-Za-z_]\w*)(?:\s*\[[^\]=]*\](?:\s*\[[^\]=]*\])*)?'
                  r'[^=<>!]*?\s(<=|=)\s*[^=]')
COND = re.compile(r'^\s*(?:end\s+)?(?:else\s+)?if\s*\(|^\s*case[zx]?\s*\(')
CASE_ITEM = re.compile(r"^\s*(default|[A-Za-z0-9_']+(?:\s*,\s*[A-Za-z0-9_']+)*)\s*:(?!:)(.*)$")
RST_IF = re.compile(r'^\s*if\s*\(\s*!\s*rst_n\s*\)')
GEN_IF = re.compile(r'begin\s*:\s*g_\w*\s*$')


def strip_comments(lines):
    out = []
    in_block = False
    for line in lines:
        s = ''
        i = 0
        while i < len(line):
            if in_block:
                j = line.find('*/', i)
                if j < 0:
                    i = len(line)
                else:
                    in_block = False
                    i = j + 2
            else:
                j = line.find('/*', i)
                k = line.find('//', i)
                if k >= 0 and (j < 0 or k < j):
                    s += line[i:k]
                    break
                if j >= 0:
                    s += line[i:j]
                    in_block = True
                    i = j + 2
                else:
                    s += line[i:]
                    break
        out.append(s.rstrip())
    return out


def target_class(name):
    base = re.sub(r'_(q|d|r|n|nxt|next)$', '', name.lower())
    words = base.split('_')
    # the first word of a longer name is the unit's prefix (cx_, sp_, en_ ...), not a role
    words = set(words[1:] if len(words) > 1 else words)
    return 'control' if words & CONTROL_WORDS else 'datapath'


def candidates(path, text):
    lines = strip_comments(text.split('\n'))
    header = False
    asap7 = 0
    paren = 0
    result = []
    for n, s in enumerate(lines, 1):
        st = s.strip()
        if st.startswith('`ifdef BNF_ASAP7'):
            asap7 = 1
            continue
        if asap7 and (st.startswith('`else') or st.startswith('`endif')):
            asap7 = 0
            continue
        if asap7 or not st or st.startswith('`'):
            continue
        if re.match(r'^\s*module\b', s):
            header = not st.endswith(';')
            continue
        if header:
            if re.match(r'^\s*\);', s):
                header = False
            continue
        # a continuation line of a statement that started above is not a new statement
        cont = paren > 0
        paren += s.count('(') - s.count(')')
        if cont or DECL.match(s) or st.startswith('.') or re.match(r'^\s*for\s*\(', s):
            continue
        if st.startswith('begin') or st.startswith('end') and not COND.match(s):
            continue
        kind = None
        m = ASSIGN.match(s)
        if m:
            kind = target_class(m.group(1).lstrip('{'))
        elif COND.match(s):
            if GEN_IF.search(s) or RST_IF.match(s):
                continue
            kind = 'control'
        else:
            m = CASE_ITEM.match(s)
            if m and not m.group(1) in ('begin', 'end'):
                rest = m.group(2)
                pm = PROC.match(rest)
                kind = target_class(pm.group(1)) if pm else 'control'
            else:
                m = PROC.match(s)
                if m:
                    kind = target_class(m.group(1))
        if kind and not re.search(r'_unused\b', st.split('=')[0]):
            result.append((path, n, kind, st))
    return result


def git(*args):
    return subprocess.run(['git'] + list(args), check=True, capture_output=True,
                          text=True).stdout


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument('--rev', default=DRAW_REV)
    ap.add_argument('--count', type=int, default=80)
    a = ap.parse_args()
    files = sorted(f for f in git('ls-tree', '-r', '--name-only', a.rev, 'rtl').split()
                   if f.endswith('.v'))
    cands = []
    for f in files:
        cands += candidates(f, git('show', '%s:%s' % (a.rev, f)))
    index = {'%s:%d' % (c[0], c[1]): c for c in cands}
    with tempfile.NamedTemporaryFile() as stream:
        i = 0
        while stream.tell() < STREAM_BYTES:
            stream.write(hashlib.sha256(SEED + str(i).encode()).digest())
            i += 1
        stream.flush()
        drawn = subprocess.run(['shuf', '--random-source=' + stream.name],
                               input='\n'.join(index) + '\n', check=True, capture_output=True,
                               text=True).stdout.split()
    nctl = sum(1 for c in cands if c[2] == 'control')
    print('# %d candidate lines (%d control, %d datapath) in %d files at %s' %
          (len(cands), nctl, len(cands) - nctl, len(files), a.rev))
    print('# drawn order, first %d' % a.count)
    for k, key in enumerate(drawn[:a.count], 1):
        c = index[key]
        print('%3d %-40s %-8s %s' % (k, key, c[2], c[3]))
    print('# selection: first 15 control, first 15 datapath, in drawn order')
    take = {'control': 0, 'datapath': 0}
    for k, key in enumerate(drawn, 1):
        c = index[key]
        if take[c[2]] < 15:
            take[c[2]] += 1
            print('%3d %-40s %-8s %s' % (k, key, c[2], c[3]))
    if min(take.values()) < 15:
        sys.exit('draw.py: fewer than 15 lines of a class')


if __name__ == '__main__':
    main()
