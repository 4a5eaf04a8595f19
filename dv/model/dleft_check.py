#!/usr/bin/env python3
"""Replay the reference model's insert log and check every placement.

The log is written by gz_model.write_insert_log(): one line per event,
"TABLE clear" or "TABLE insert KEY_HEX INDEX" (INDEX -1 for a failed insert),
with TABLE 1 for the dictionary, 2 for transitions and 3 for the directory.
This is a second implementation of the hash and placement rules of the
interface specification (Identifiers and tables), kept apart from the
SystemVerilog model so that a slip in either shows up as a mismatch.
"""

import sys

MASK64 = (1 << 64) - 1

# table: (key bits for the hash, set index bits, stash slots)
GEOMETRY = {1: (64, 6, 16), 2: (22, 8, 32), 3: (44, 7, 16)}
BANKS = 4
WAYS = 4


def splitmix64(x):
    z = (x + 0x9E3779B97F4A7C15) & MASK64
    z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
    z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & MASK64
    return z ^ (z >> 31)


class Table:
    def __init__(self, table_id):
        self.key_bits, self.set_bits, self.stash = GEOMETRY[table_id]
        width = (1 << self.key_bits) - 1
        self.masks = [[splitmix64(table_id * 4096 + b * 256 + i) & width
                       for i in range(self.set_bits)] for b in range(BANKS)]
        self.clear()

    def clear(self):
        sets = 1 << self.set_bits
        self.fill = [[0] * sets for _ in range(BANKS)]
        self.stash_used = 0
        self.keys = {}

    def set_of(self, bank, key):
        index = 0
        for i, mask in enumerate(self.masks[bank]):
            index |= (bin(key & mask).count("1") & 1) << i
        return index

    def insert(self, key):
        sets = 1 << self.set_bits
        candidates = [(self.fill[b][self.set_of(b, key)], b) for b in range(BANKS)]
        fill, bank = min(candidates)
        if fill < WAYS:
            set_index = self.set_of(bank, key)
            self.fill[bank][set_index] += 1
            index = bank * sets * WAYS + set_index * WAYS + fill
        elif self.stash_used < self.stash:
            index = BANKS * sets * WAYS + self.stash_used
            self.stash_used += 1
        else:
            return -1
        self.keys[key] = index
        return index


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: dleft_check.py INSERT_LOG")
    tables = {}
    inserts = 0
    errors = 0
    with open(sys.argv[1]) as log:
        for number, line in enumerate(log, 1):
            words = line.split()
            if not words:
                continue
            table_id = int(words[0])
            table = tables.setdefault(table_id, Table(table_id))
            if words[1:] == ["clear"]:
                table.clear()
                continue
            if len(words) != 4 or words[1] != "insert":
                sys.exit(f"line {number}: cannot parse {line.strip()!r}")
            key = int(words[2], 16)
            # the directory takes a second entry for a signature collision
            if key in table.keys and table_id != 3:
                print(f"line {number}: table {table_id} key {key:x} inserted twice")
                errors += 1
                continue
            expected = table.insert(key)
            inserts += 1
            if expected != int(words[3]):
                errors += 1
                if errors <= 20:
                    print(f"line {number}: table {table_id} key {key:x}: "
                          f"model index {words[3]}, expected {expected}")
    print(f"{inserts} inserts checked, {errors} mismatches")
    sys.exit(1 if errors or inserts == 0 else 0)


if __name__ == "__main__":
    main()
