#!/usr/bin/env python3
"""Recompute the tokens and signature of every transaction the model stored.

The log is written by gz_model.write_txn_log(), one line per directory entry:
"entry INDEX depth M signature HEX symbols R|C ID*LENGTH ... tokens HEX ...".
The compression and signature rules are those of the interface specification
(Transactions, Compressor), written here a second time apart from the
SystemVerilog model.
"""

import sys

SIG_BITS = 44
SIG_MASK = (1 << SIG_BITS) - 1
MASK64 = (1 << 64) - 1
MAX_REPEATS = 2047


def splitmix64(x):
    z = (x + 0x9E3779B97F4A7C15) & MASK64
    z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
    z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & MASK64
    return z ^ (z >> 31)


KEYS = [splitmix64(0x4000 + i) for i in range(26)]


def signature(symbols):
    h = 0
    for ident, length in symbols:
        x = (length - 1) * 2048 + ident
        f = KEYS[25]
        for i in range(25):
            if x >> i & 1:
                f ^= KEYS[i]
        rotated = ((h << 5) | (h >> (SIG_BITS - 5))) & SIG_MASK
        h = (rotated + (f & SIG_MASK)) & SIG_MASK
    return h


def literal(symbol):
    ident, length = symbol
    tokens = [ident]
    if length > 1:
        tokens.append(0x4000 | (length - 1))
    return tokens


def block(depth, repeats):
    return 0x8000 | (depth - 1) << 11 | repeats


def compress(symbols, max_depth):
    """Token list of a closed transaction, region by region."""
    out = []
    region = []          # (symbol, token count) of the literals of the region
    block_depth = 0      # zero in literal mode
    repeats = 0
    partial = []
    history = []
    for symbol in symbols:
        history.append(symbol)
        if block_depth:
            if symbol == history[-1 - block_depth]:
                partial.append(symbol)
                if len(partial) == block_depth:
                    partial = []
                    repeats += 1
                    out[-1] = block(block_depth, repeats)
                    if repeats == MAX_REPEATS:
                        block_depth = 0
                        region = []
                continue
            for held in partial:
                out += literal(held)
            partial = []
            block_depth = 0
            out += literal(symbol)
            region = [(symbol, len(literal(symbol)))]
            continue
        out += literal(symbol)
        region.append((symbol, len(literal(symbol))))
        for depth in range(2, max_depth + 1):
            if len(region) < 2 * depth:
                continue
            tail = [s for s, _ in region[-2 * depth:]]
            if tail[depth:] == tail[:depth]:
                for _ in range(depth):
                    _, count = region.pop()
                    del out[-count:]
                out.append(block(depth, 1))
                block_depth = depth
                repeats = 1
                partial = []
                break
    for held in partial:
        out += literal(held)
    return out


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: txn_check.py TXN_LOG")
    entries = 0
    errors = 0
    with open(sys.argv[1]) as log:
        for number, line in enumerate(log, 1):
            words = line.split()
            if not words:
                continue
            try:
                depth = int(words[words.index("depth") + 1])
                sig = int(words[words.index("signature") + 1], 16)
                start = words.index("symbols") + 2
                end = words.index("tokens")
                symbols = [tuple(int(v) for v in w.split("*")) for w in words[start:end]]
                tokens = [int(w, 16) for w in words[end + 1:]]
            except (ValueError, IndexError):
                sys.exit(f"line {number}: cannot parse {line.strip()!r}")
            entries += 1
            expected_tokens = compress(symbols, depth)
            if tokens != expected_tokens:
                errors += 1
                print(f"line {number}: tokens {' '.join(f'{t:04x}' for t in tokens)}, "
                      f"expected {' '.join(f'{t:04x}' for t in expected_tokens)}")
            if sig != signature(symbols):
                errors += 1
                print(f"line {number}: signature {sig:011x}, expected {signature(symbols):011x}")
    print(f"{entries} transactions checked, {errors} mismatches")
    sys.exit(1 if errors or entries == 0 else 0)


if __name__ == "__main__":
    main()
