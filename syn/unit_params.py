#!/usr/bin/env python3
"""Print the parameters of one synthesis top as "NAME value" pairs (syn/config.mk).

bnf_top: the configuration's values (rtl/include/bnf_cfg_<name>.vh). A unit (a module that
bnf_top instantiates): the parameter list of its first instance in rtl/top/bnf_top.v, each
`.P (expr)` with expr evaluated as bnf_top evaluates it: the configuration's values over
bnf_top's parameter defaults, then bnf_top's localparams (WORD_W, SLOT_W, CNT_W, ...) in their
order in the file. An expression this script cannot evaluate, or a name it cannot resolve, is
an error (exit 1), never passed on as text.

Usage: unit_params.py --cfg <cfg .vh> [--top <bnf_top.v>] <module>
"""

import argparse
import os
import re
import sys


class ParamError(Exception):
    pass


def clog2(x):
    if x < 0:
        raise ParamError(f"$clog2 of {x}")
    return max(0, (x - 1).bit_length())


TOKEN = re.compile(r"\s*(\$clog2|[A-Za-z_][A-Za-z0-9_]*|\d+|<<|>>|<=|>=|==|!=|&&|\|\||"
                   r"[-+*/%()<>!~&|^?:])")


def evaluate(text, env):
    """Value of a Verilog constant expression of integers, names of env and $clog2."""
    toks = []
    pos = 0
    text = text.strip()
    while pos < len(text):
        m = TOKEN.match(text, pos)
        if not m:
            raise ParamError(f"can't read '{text[pos:]}' in '{text}'")
        toks.append(m.group(1))
        pos = m.end()
    toks.append(None)
    i = [0]

    def peek():
        return toks[i[0]]

    def take(want=None):
        t = toks[i[0]]
        if want is not None and t != want:
            raise ParamError(f"expected '{want}' in '{text}'")
        i[0] += 1
        return t

    binary = [("||",), ("&&",), ("|",), ("^",), ("&",), ("==", "!="),
              ("<", "<=", ">", ">="), ("<<", ">>"), ("+", "-"), ("*", "/", "%")]

    def apply(op, a, b):
        if op in ("/", "%") and b == 0:
            raise ParamError(f"division by zero in '{text}'")
        return {"||": lambda: int(bool(a) or bool(b)), "&&": lambda: int(bool(a) and bool(b)),
                "|": lambda: a | b, "^": lambda: a ^ b, "&": lambda: a & b,
                "==": lambda: int(a == b), "!=": lambda: int(a != b),
                "<": lambda: int(a < b), "<=": lambda: int(a <= b),
                ">": lambda: int(a > b), ">=": lambda: int(a >= b),
                "<<": lambda: a << b, ">>": lambda: a >> b, "+": lambda: a + b,
                "-": lambda: a - b, "*": lambda: a * b,
                "/": lambda: int(a / b), "%": lambda: a - b * int(a / b)}[op]()

    def ternary():
        c = level(0)
        if peek() == "?":
            take("?")
            a = ternary()
            take(":")
            b = ternary()
            return a if c else b
        return c

    def level(n):
        if n == len(binary):
            return unary()
        v = level(n + 1)
        while peek() in binary[n]:
            op = take()
            v = apply(op, v, level(n + 1))
        return v

    def unary():
        t = peek()
        if t in ("-", "+", "!", "~"):
            take()
            v = unary()
            return {"-": -v, "+": v, "!": int(not v), "~": ~v}[t]
        if t == "(":
            take("(")
            v = ternary()
            take(")")
            return v
        if t == "$clog2":
            take()
            take("(")
            v = ternary()
            take(")")
            return clog2(v)
        if t is not None and t.isdigit():
            take()
            return int(t)
        if t is not None and re.match(r"[A-Za-z_]", t):
            take()
            if t not in env:
                raise ParamError(f"'{t}' in '{text}' is neither a parameter of the "
                                 "configuration nor a localparam of bnf_top")
            return env[t]
        raise ParamError(f"can't evaluate '{text}'")

    v = ternary()
    if peek() is not None:
        raise ParamError(f"can't evaluate '{text}' (stops at '{peek()}')")
    return v


def strip_comments(src):
    src = re.sub(r"/\*.*?\*/", " ", src, flags=re.S)
    return re.sub(r"//[^\n]*", "", src)


def read_cfg(path):
    pairs = []
    with open(path) as f:
        for line in f:
            m = re.match(r"^\s*localparam\s+integer\s+(\w+)\s*=\s*(\d+)\s*;", line)
            if m:
                pairs.append((m.group(1), int(m.group(2))))
    if not pairs:
        raise ParamError(f"no parameters in {path}")
    return pairs


def top_env(src, cfg):
    """bnf_top's parameters (configuration over defaults) and localparams, in file order."""
    env = {}
    head = re.search(r"\bmodule\s+bnf_top\s*#\s*\((.*?)\)\s*\(", src, flags=re.S)
    if not head:
        raise ParamError("no parameter list of bnf_top")
    for m in re.finditer(r"\bparameter\s+integer\s+(\w+)\s*=\s*([^,]+)", head.group(1)):
        env[m.group(1)] = evaluate(m.group(2), env)
    for name, value in cfg:
        if name not in env:
            raise ParamError(f"configuration parameter {name} is no parameter of bnf_top")
        env[name] = value
    for m in re.finditer(r"\blocalparam\s+integer\s+(\w+)\s*=\s*([^;]+);", src[head.end():]):
        env[m.group(1)] = evaluate(m.group(2), env)
    return env


def unit_params(src, env, unit):
    """(P, value) of the first instance of unit in bnf_top."""
    m = re.search(r"^\s*" + re.escape(unit) + r"\s*#\s*\(", src, flags=re.M)
    if not m:
        raise ParamError(f"bnf_top instantiates no {unit}")
    depth = 1
    j = m.end()
    while depth:
        if j >= len(src):
            raise ParamError(f"unterminated parameter list of {unit}")
        depth += {"(": 1, ")": -1}.get(src[j], 0)
        j += 1
    plist = src[m.end():j - 1]
    out = []
    for pm in re.finditer(r"\.\s*(\w+)\s*\(([^()]*(?:\([^()]*\)[^()]*)*)\)", plist):
        out.append((pm.group(1), evaluate(pm.group(2), env)))
    if not out:
        raise ParamError(f"no parameters in the instance of {unit}")
    return out


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--cfg", required=True)
    ap.add_argument("--top", default=os.path.join(
        os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "rtl/top/bnf_top.v"))
    ap.add_argument("unit")
    a = ap.parse_args()
    try:
        cfg = read_cfg(a.cfg)
        if a.unit == "bnf_top":
            pairs = cfg
        else:
            with open(a.top) as f:
                src = strip_comments(f.read())
            pairs = unit_params(src, top_env(src, cfg), a.unit)
    except (OSError, ParamError) as e:
        print(f"unit_params.py: {a.unit}: {e}", file=sys.stderr)
        return 1
    print(" ".join(f"{p} {v}" for p, v in pairs))
    return 0


if __name__ == "__main__":
    sys.exit(main())
