#!/usr/bin/env python3
"""Compares two commit traces in Spike's --log-commits format, line by line.

Usage: spike_compare.py [--tohost=ADDR] [--context=N] EXPECTED ACTUAL

EXPECTED is usually Spike's log, ACTUAL the RTL's retire trace (+trace) or the reference
model's (ib_model_run --trace). Lines of Spike's boot ROM (PC 0x1000..0x1fff) are dropped.
Each trace ends after its first store to the tohost word (given by --tohost); without
--tohost the whole traces are compared. Per line the privilege level, the PC, the instruction
bits, the register write (x0 and CSR fields c<num>_<name> are ignored) and every store's
address and data are compared. Load addresses are not compared (the RTL
trace prints them for loads only, Spike also for AMOs). Prints the first mismatch with the
lines before it and exits 1; exits 0 when both traces match.
"""
import re
import sys

LINE = re.compile(r"core\s+\d+:\s+(\d)\s+0x([0-9a-fA-F]+)\s+\(0x([0-9a-fA-F]+)\)(.*)")
BOOT_ROM = range(0x1000, 0x2000)


def parse(path, tohost):
    """Returns the list of (line number, text, key) of one trace."""
    out = []
    with open(path, errors="replace") as f:
        for num, text in enumerate(f, 1):
            m = LINE.match(text.strip())
            if not m:
                continue
            priv, pc, raw, rest = int(m[1]), int(m[2], 16), int(m[3], 16), m[4].split()
            if pc in BOOT_ROM:
                continue
            reg, stores, i = None, [], 0
            while i < len(rest):
                tok = rest[i]
                if tok == "mem" and i + 1 < len(rest):
                    addr = int(rest[i + 1], 16)
                    if i + 2 < len(rest) and rest[i + 2].startswith("0x"):
                        data = rest[i + 2]
                        stores.append((addr, len(data) - 2, int(data, 16)))
                        i += 3
                    else:
                        i += 2
                    continue
                if re.fullmatch(r"x\d+", tok) and i + 1 < len(rest):
                    if tok != "x0":
                        reg = (int(tok[1:]), int(rest[i + 1], 16))
                    i += 2
                    continue
                i += 2 if i + 1 < len(rest) and rest[i + 1].startswith("0x") else 1
            out.append((num, text.rstrip(), (priv, pc, raw, reg, tuple(stores))))
            if tohost is not None and any(a & ~3 == tohost for a, _, _ in stores):
                break
    return out


def main(argv):
    tohost, context, files = None, 5, []
    for arg in argv[1:]:
        if arg.startswith("--tohost="):
            tohost = int(arg.split("=", 1)[1], 0) & ~3
        elif arg.startswith("--context="):
            context = int(arg.split("=", 1)[1])
        elif arg.startswith("--"):
            print(f"spike_compare: unknown option {arg}", file=sys.stderr)
            return 2
        else:
            files.append(arg)
    if len(files) != 2:
        print(__doc__.strip().splitlines()[2], file=sys.stderr)
        return 2
    exp, act = parse(files[0], tohost), parse(files[1], tohost)
    for i in range(max(len(exp), len(act))):
        e = exp[i][2] if i < len(exp) else None
        a = act[i][2] if i < len(act) else None
        if e == a:
            continue
        print(f"mismatch at instruction {i + 1} "
              f"({len(exp)} in {files[0]}, {len(act)} in {files[1]})")
        for j in range(max(0, i - context), i):
            print(f"  same       {exp[j][1]}")
        for name, trace, path in (("expected", exp, files[0]), ("actual", act, files[1])):
            if i < len(trace):
                print(f"  {name:<10} {trace[i][1]}   ({path}:{trace[i][0]})")
            else:
                print(f"  {name:<10} (trace ended)   ({path})")
        return 1
    if tohost is not None and not (exp and any(s[0] & ~3 == tohost for s in exp[-1][2][4])):
        print(f"no store to tohost 0x{tohost:08x} in {files[0]}")
        return 1
    print(f"match: {len(exp)} instructions")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
