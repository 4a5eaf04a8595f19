#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/table.csv and run each against its test."""

import argparse
import concurrent.futures
import csv
import difflib
import io
import os
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/table.csv"
BUILD = ROOT / "build/mutants"
TESTS = "dv/tests/tests.txt"
SOURCES = re.compile(r"rtl/(common/)?gz_\w+(?<!_pkg)\.sv")
COLUMNS = ["id", "file", "line", "unit", "kind", "operator", "old", "new", "test", "status"]
COPY = ["rtl", "dv", "scripts", "sw"]
MAX_WAIVED = 2

HEADER = """\
# Mutant table, written by scripts/mutants.py draw. Every row is a deliberate
# test bug: its one-line fault is applied to a copy of the tree under
# build/mutants/ and run against the test named in the row, never switched on
# in the product. Later draws only add rows. A row leaves the table only when
# its mutant does not build or its line is gone.
# kind is control for a condition, a case item or a valid, ready, pointer,
# count or state register, else datapath. Reset values of data registers are
# not drawn.
# A mutant is killed when its test reports TEST FAILED, an $error or a failed
# assertion (the cycle watchdogs included). A build error or a wall-clock
# time-out is no kill.
# status is drawn, killed, survived, no build, line gone, timeout, no verdict
# or base fails (the test fails without the mutant). A survivor may read
# "equivalent: REASON" once proved, or "waived: REASON" (two rows at most).
"""

# UNITS
UNITS = [
    (r"rtl/gz_trig\.sv", "trig"),
    (r"rtl/gz_ctrl\.sv", "ctrl"),
    (r"rtl/gz_regs\w*\.sv", "regs"),
    (r"rtl/gz_(comp\w*|idle)\.sv", "comp"),
    (r"rtl/gz_(match\w*|txn)\.sv", "match"),
    (r"rtl/gz_trans\w*\.sv", "trans"),
    (r"rtl/gz_dict\w*\.sv", "dict"),
    (r"rtl/gz_probe\.sv", "probe"),
    (r"rtl/gz_trace\.sv", "trace"),
    (r"rtl/gz_sweep\.sv", "sweep"),
    (r"rtl/gz_ela\.sv", "top"),
    (r"rtl/common/gz_\w+\.sv", "common"),
]

# Preferred tests, by file then by unit; the first listed one whose file list has the file wins.
TEST_CHOICE = {
    "rtl/gz_txn.sv": ["match_txn_smoke"],
    "rtl/gz_match_engine.sv": ["match_collide_s1"],
    "rtl/gz_match_coll.sv": ["match_collide_s1"],
    "rtl/gz_match_dir.sv": ["match_same_set_s1"],
    "rtl/gz_match_pool.sv": ["match_fill_s1"],
    "rtl/gz_match_ring.sv": ["match_drops_s1"],
    "rtl/common/gz_delay.sv": ["trig_unit"],
    "rtl/common/gz_rf_1r1w.sv": ["trig_unit"],
    "rtl/common/gz_fifo.sv": ["match_jobq_s1"],
    "rtl/common/gz_ram_1p.sv": ["match_fill_s1"],
    "rtl/common/gz_dleft_choose.sv": ["dict_unit_fill", "match_collide_s1"],
    "rtl/common/gz_dleft_stash.sv": ["dict_unit_stash"],
    "rtl/common/gz_rst_sync.sv": ["top_reset_s1"],
    "trig": ["trig_unit"],
    "ctrl": ["trig_unit"],
    "regs": ["regs_unit"],
    "comp": ["comp_random_s1"],
    "match": ["match_repeat_s1"],
    "trans": ["trans_unit_random"],
    "dict": ["dict_unit_chatter"],
    "probe": ["dict_unit_probe"],
    "trace": ["top_trace_wrap_s1"],
    "sweep": ["top_sweep_live_s1"],
    "top": ["top_random_s1"],
}

# GUZHENG-LAT
# Each block keeps its own table, tests and build folder; --block lat selects gz_lat's.
LAT_UNITS = [
    (r"rtl/lat/gz_lat_port\.sv", "port"),
    (r"rtl/lat/gz_lat_(table|untracked)\w*\.sv", "table"),
    (r"rtl/lat/gz_lat_scan\w*\.sv", "scan"),
    (r"rtl/lat/gz_lat_(stats|hist)\w*\.sv", "stats"),
    (r"rtl/lat/gz_lat_(trig|evfifo)\w*\.sv", "trig"),
    (r"rtl/lat/gz_lat_regs\w*\.sv", "regs"),
    (r"rtl/lat/gz_lat\.sv", "top"),
]

LAT_TEST_CHOICE = {
    "rtl/lat/gz_lat_untracked.sv": ["table_untracked"],
    "rtl/lat/gz_lat_hist.sv": ["hist_mix_s1"],
    "rtl/lat/gz_lat_evfifo.sv": ["trig_full"],
    "port": ["port_unit"],
    "table": ["table_random_s1"],
    "scan": ["scan_random_s1"],
    "stats": ["stats_random_s1"],
    "trig": ["trig_random_s1"],
    "regs": ["regs_unit"],
    "top": ["top_random_s1"],
}


# TRACE FUNNEL
FUNNEL_UNITS = [
    (r"rtl/funnel/gz_funnel_in\.sv", "in"),
    (r"rtl/funnel/gz_funnel_arb\.sv", "arb"),
    (r"rtl/funnel/gz_funnel_(cti|trq)\w*\.sv", "cti"),
    (r"rtl/funnel/gz_funnel_cap\w*\.sv", "cap"),
    (r"rtl/funnel/gz_funnel_buf\w*\.sv", "buf"),
    (r"rtl/funnel/gz_funnel_regs\w*\.sv", "regs"),
    (r"rtl/funnel/gz_funnel\.sv", "top"),
]

FUNNEL_TEST_CHOICE = {
    "in": ["in_unit"],
    "arb": ["arb_unit"],
    "cti": ["cti_all_16"],
    "cap": ["cap_random_s1"],
    "buf": ["buf_random_s1"],
    "regs": ["regs_unit"],
    "top": ["top_random_s1"],
}


def select_block(block):
    global TABLE, BUILD, TESTS, SOURCES, UNITS, TEST_CHOICE
    if block == "funnel":
        TABLE = ROOT / "dv/funnel/mutants/table.csv"
        BUILD = ROOT / "build/funnel-mutants"
        TESTS = "dv/funnel/tests/tests.txt"
        SOURCES = re.compile(r"rtl/funnel/gz_funnel\w*(?<!_pkg)\.sv")
        UNITS = FUNNEL_UNITS
        TEST_CHOICE = FUNNEL_TEST_CHOICE
    if block == "lat":
        TABLE = ROOT / "dv/lat/mutants/table.csv"
        BUILD = ROOT / "build/lat-mutants"
        TESTS = "dv/lat/tests/tests.txt"
        SOURCES = re.compile(r"rtl/lat/gz_lat\w*(?<!_pkg)\.sv")
        UNITS = LAT_UNITS
        TEST_CHOICE = LAT_TEST_CHOICE

CONTROL_PART = re.compile(
    r"state|valid|ready|vld|rdy|ptr|count|cnt|level|full|empty|busy|done|req|ack|push|pop|"
    r"drop|fire|start|stop|arm|pend|grant|last|first|wrap|stall|hold|free|merge|trig|"
    r"cancel|clear|idle|phase|issue|flush|evict|wait|tick|head|tail|active|halt|outstanding|"
    r"inflight|credit|abandon|late|lost|write|left|error"
)
ONE_BIT = re.compile(
    r"valid|ready|full|empty|busy|done|req|ack|push|pop|drop|fire|go|take|hit|miss|err|pending|"
    r"first|last|wrap|ok"
)
CONTROL_WORD = re.compile(
    r"en|we|re|go|take|sel|err|run|hit|miss|load|step|kick|inc|dec|ok|st|gnt|pos"
)


def unit_of(path):
    for pattern, unit in UNITS:
        if re.fullmatch(pattern, path):
            return unit
    return None


# LINE PARSING
def close_of(text, start):
    """Index of the bracket closing the one at start, or -1."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] in "([{":
            depth += 1
        elif text[index] in ")]}":
            depth -= 1
            if depth == 0:
                return index
    return -1


def depths(text):
    """Bracket depth before each character."""
    out, depth = [], 0
    for char in text:
        if char in ")]}":
            depth -= 1
        out.append(depth)
        if char in "([{":
            depth += 1
    return out


def assignment_at(text):
    """Index and length of the assignment operator at depth 0, or None."""
    level = depths(text)
    for index, char in enumerate(text):
        if level[index] or char not in "<=":
            continue
        if text.startswith("<=", index):
            return index, 2
        if char == "=" and text[index - 1] not in "=!<>" and text[index + 1:index + 2] != "=":
            return index, 1
    return None


def region_of(text):
    """(kind hint, start, end, target name) of the part of a line a fault may change."""
    match = re.match(r"(end\s+else\s+|else\s+)?if\s*\(", text)
    if match:
        end = close_of(text, match.end() - 1)
        return ("cond", match.end(), end, "") if end > 0 else None
    match = re.match(r"(default|[A-Z][\w']*(\s*,\s*[A-Z][\w']*)*)\s*:(?!:)\s*", text)
    if match and not text[match.end():].startswith("begin"):
        inner = region_of(text[match.end():])
        if inner and inner[0] == "assign":
            return ("case", inner[1] + match.end(), inner[2] + match.end(), inner[3])
        return None
    if not text.endswith(";") or re.match(r"(for|return|typedef|localparam|parameter)\b", text):
        return None
    body = text[len("assign "):] if text.startswith("assign ") else text
    found = assignment_at(body)
    if not found:
        return None
    offset = len(text) - len(body)
    target = body[:found[0]].strip()
    if not re.fullmatch(r"[\w.\[\]:+\- ]+", target) or re.match(r"(logic|bit|int)\b", target):
        return None
    return ("assign", offset + found[0] + found[1], len(text) - 1, target)


def name_words(target):
    return target.split("[")[0].split(".")[-1].lower().split("_")


def single_bits(text):
    """Names declared as one-bit logic, ports included."""
    names = set()
    for line in text.splitlines():
        line = line.split("//", 1)[0].strip()
        match = re.match(r"((input|output)\s+)?logic(?!\s*\[)\s+(.*?)[;,]?$", line)
        if match:
            names.update(re.findall(r"(\w+)(?:\s*\[[^\]]*\])*\s*(?:,|$)", match.group(3)))
    return names


def classify(hint, target, line, bits):
    if hint in ("cond", "case"):
        return "control"
    base = target.split("[")[0]
    if base in bits or re.search(re.escape(base) + r" [+-] \S*1\b", line):
        return "control"
    words = name_words(target)
    control = any(CONTROL_PART.search(word) or CONTROL_WORD.fullmatch(word) for word in words)
    return "control" if control else "datapath"


# OPERATORS
def binary(text, index, width):
    """True if the operator at index is binary, as formatted with spaces."""
    before = text[:index].rstrip()
    spaced = text[index + width:index + width + 1] == " "
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'") and spaced


def swaps(text, start, end, pairs, check_binary=False):
    sites = []
    pattern = "|".join(re.escape(a) for a, _ in sorted(pairs, key=lambda p: -len(p[0])))
    for match in re.finditer(pattern, text[start:end]):
        index = start + match.start()
        token = match.group()
        prev, after = text[index - 1:index], text[index + len(token):index + len(token) + 1]
        if prev in "=!<>&|+-" or after in "=&|>+-":
            continue
        if check_binary and not binary(text, index, len(token)):
            continue
        sites.append((index, len(token), dict(pairs)[token]))
    return sites


def sites_eq(text, start, end, rng, hint, target):
    return swaps(text, start, end, [("==", "!="), ("!=", "==")])


def sites_compare(text, start, end, rng, hint, target):
    out = []
    for match in re.finditer(r"<=|>=|<|>", text[start:end]):
        index = start + match.start()
        token = match.group()
        after = text[index + len(token):index + len(token) + 1]
        if text[index - 1:index] in "<>-=" or after in "<>=":
            continue
        if binary(text, index, len(token)):
            out.append((index, len(token), {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[token]))
    return out


def sites_logic(text, start, end, rng, hint, target):
    return swaps(text, start, end, [("&&", "||"), ("||", "&&"), ("&", "|"), ("|", "&")], True)


def sites_arith(text, start, end, rng, hint, target):
    level = depths(text)
    out = []
    for site in swaps(text, start, end, [("+", "-"), ("-", "+")], True):
        opener = text.rfind("[", 0, site[0])
        inside = opener >= 0 and level[site[0]] > level[opener]
        if not inside or ":" not in text[opener:close_of(text, opener)]:
            out.append(site)
    return out


LITERAL = re.compile(
    r"(?<![\w'])(\d+)?'([sS]?)([bdhBDH])([0-9a-fA-F_]+)"
    r"|(?<![\w'])'([01])(?![\w'])"
    r"|(?<![\w'])(\d+)(?![\w'.])"
)


def sites_const(text, start, end, rng, hint, target):
    out = []
    widths = [(i, close_of(text, i + 6)) for i in range(len(text)) if text.startswith("$clog2(", i)]
    for match in LITERAL.finditer(text, start, end):
        if any(first < match.start() < last for first, last in widths):
            continue
        if match.group(5):
            new = "'1" if match.group(5) == "0" else "'0"
        elif match.group(6):
            opener = text.rfind("[", 0, match.start())
            if opener >= 0 and close_of(text, opener) > match.start():
                continue
            value = int(match.group(6))
            new = str(value + 1 if value == 0 or rng.random() < 0.5 else 0)
        else:
            width, signed, base, digits = match.group(1, 2, 3, 4)
            radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
            value = int(digits.replace("_", ""), radix)
            value = value + 1 if value == 0 or rng.random() < 0.5 else 0
            if width:
                value %= 1 << int(width)
            digits = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[radix]
            new = f"{width or ''}'{signed}{base}{digits}"
        out.append((match.start(), match.end() - match.start(), new))
    return out


def sites_index(text, start, end, rng, hint, target):
    out = []
    for match in re.finditer(r"\[(\d+)\]", text[start:end]):
        value = int(match.group(1))
        new = value + 1 if value == 0 or rng.random() < 0.5 else value - 1
        out.append((start + match.start(1), len(match.group(1)), str(new)))
    return out


def groups(text, start, end):
    """Spans of the region and of every bracketed group inside it."""
    spans = [(start, end)]
    for index in range(start, end):
        if text[index] == "(":
            close = close_of(text, index)
            if 0 < close <= end:
                spans.append((index + 1, close))
    return spans


def top_level(text, start, end, tokens):
    """Positions of tokens at the group's own depth."""
    level = depths(text)
    base = level[start] if start < len(level) else 0
    found = []
    for match in re.finditer("|".join(re.escape(t) for t in tokens), text[start:end]):
        index = start + match.start()
        if level[index] == base:
            found.append((index, match.group()))
    return found


def sites_drop(text, start, end, rng, hint, target):
    out = []
    for first, last in groups(text, start, end):
        if top_level(text, first, last, ["?"]):
            continue
        ops = [(i, t) for i, t in top_level(text, first, last, [" && ", " || "])]
        if not ops:
            ops = [(i, t) for i, t in top_level(text, first, last, [" & ", " | "])]
        if len({t for _, t in ops}) != 1:
            continue
        bounds = [first] + [i for i, _ in ops] + [last]
        term = rng.randrange(len(ops) + 1)
        width = len(ops[0][1])
        if term == 0:
            cut = (first, ops[0][0] + width)
        else:
            cut = (ops[term - 1][0], bounds[term + 1])
        keep = text[first:cut[0]] + text[cut[1]:last]
        if text[first] == " " and not keep.startswith(" "):
            keep = " " + keep
        out.append((first, last - first, keep))
    return out


def sites_mux(text, start, end, rng, hint, target):
    out = []
    for first, last in groups(text, start, end):
        asks = top_level(text, first, last, ["?"])
        colons = [
            (i, t) for i, t in top_level(text, first, last, [":"]) if "::" not in text[i - 1:i + 2]
        ]
        if len(asks) == 1 and len(colons) == 1 and asks[0][0] < colons[0][0]:
            ask, colon = asks[0][0], colons[0][0]
            left, right = text[ask + 1:colon].strip(), text[colon + 1:last].strip()
            new = f"{text[first:ask].rstrip()} ? {right} : {left}"
            out.append((first, last - first, new))
    return out


def sites_invert(text, start, end, rng, hint, target):
    inner = text[start:end].strip()
    if LITERAL.fullmatch(inner):
        return []
    if re.fullmatch(r"!\s*[\w.\[\]:+\-']+", inner):
        plain = inner[1:].strip()
        return [(start, end - start, plain if hint == "cond" else " " + plain)]
    words = [word for word in name_words(target) if not re.fullmatch(r"[qdoi]|\d+", word)]
    logical = re.search(r"&&|\|\||==|!=| [<>]=? |^\|", inner) and "?" not in inner
    one_bit = words and ONE_BIT.fullmatch(words[-1]) and not re.fullmatch(r"[A-Z]\w*", inner)
    if hint != "cond" and not logical and not one_bit:
        return []
    return [(start, end - start, f"!({inner})" if hint == "cond" else f" !({inner})")]


OPERATORS = {
    "invert-condition": sites_invert,
    "swap-eq-ne": sites_eq,
    "swap-lt-le": sites_compare,
    "swap-and-or": sites_logic,
    "swap-plus-minus": sites_arith,
    "change-constant": sites_const,
    "drop-term": sites_drop,
    "swap-mux-arms": sites_mux,
    "shift-index": sites_index,
}


def candidates(path, text):
    """(line, stripped text, kind, region) of every line a fault may go on."""
    out = []
    bits = single_bits(text)
    skip = False
    reset = 0  # begin/end depth inside a reset branch
    for number, raw in enumerate(text.splitlines(), 1):
        line = raw.split("//", 1)[0].strip()
        if line.startswith("`ifndef SYNTHESIS"):
            skip = True
        if line.startswith("`endif"):
            skip = False
        in_reset = reset > 0
        for word in re.findall(r"\b(begin|end)\b", line) if reset else []:
            reset = max(0, reset + (1 if word == "begin" else -1))
            if not reset:
                break
        if re.match(r"if \(!rst_ni\) begin", line):
            reset = 1
        if skip or not line or line.startswith(("`", "$", ".", "assert", "cover")):
            continue
        if re.search(r"\(\s*!?\s*rst_ni\s*\)|\bbegin\s*:", line):
            continue
        region = region_of(line)
        if not region:
            continue
        kind = classify(region[0], region[3], line, bits)
        # A data register's reset value is not part of the function, so it is not drawn.
        if not (in_reset and kind == "datapath"):
            out.append((number, line, kind, region))
    return out


def mutate(line, region, rng):
    """(operator, new text) for one line, or None."""
    hint, start, end, target = region
    names = list(OPERATORS)
    rng.shuffle(names)
    for name in names:
        sites = OPERATORS[name](line, start, end, rng, hint, target)
        if sites:
            index, width, new = rng.choice(sites)
            text = line[:index] + new + line[index + width:]
            if text != line:
                return name, re.sub(r"\s+;$", ";", text)
    return None


# TABLE
def read_table():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(io.StringIO("\n".join(lines))))


def write_table(rows, note=None):
    header = HEADER.replace("build/mutants/", f"{BUILD.relative_to(ROOT).as_posix()}/")
    text = TABLE.read_text() if TABLE.exists() else header
    comments = [line for line in text.splitlines() if line.startswith("#")] + [note] * bool(note)
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    out = io.StringIO()
    writer = csv.DictWriter(out, COLUMNS, lineterminator="\n")
    writer.writeheader()
    writer.writerows(rows)
    TABLE.write_text("\n".join(comments) + "\n" + out.getvalue())


def listed_tests(root=ROOT):
    """Test name to file list, from tests.txt."""
    tests = {}
    for line in (root / TESTS).read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) >= 4:
            tests[words[0]] = words[3]
    return tests


def builds(root, filelist, path):
    """True if the file list, or a list it includes, names path."""
    words = re.sub(r"//[^\n]*", "", (root / filelist).read_text()).split()
    for index, word in enumerate(words):
        included = index and words[index - 1] in ("-f", "-F")
        if word == path or (included and builds(root, word, path)):
            return True
    return False


def sources():
    """Unit RTL as committed where git has it, so that the table matches a commit."""
    tracked = (ROOT / ".git").exists()

    def git(*words):
        command = ["git", *words]
        return subprocess.run(command, cwd=ROOT, capture_output=True, text=True, check=True).stdout

    if tracked:
        listed = git("ls-tree", "-r", "--name-only", "HEAD", "rtl").split()
    else:
        listed = [str(path.relative_to(ROOT)) for path in ROOT.glob("rtl/**/*.sv")]
    units = sorted(path for path in listed if SOURCES.fullmatch(path))
    if tracked:
        return {path: git("show", f"HEAD:{path}") for path in units}
    return {path: (ROOT / path).read_text() for path in units}


# DRAW
def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    tests = listed_tests()
    pool = {"control": [], "datapath": []}
    found = {}
    for path, text in sources().items():
        for number, line, kind, region in candidates(path, text):
            if (path, str(number)) not in taken and mutate(line, region, random.Random(0)):
                pool[kind].append(f"{path}:{number}")
                found[f"{path}:{number}"] = (line, kind, region)

    BUILD.mkdir(parents=True, exist_ok=True)
    stream = BUILD / f"random_source.{args.seed}"
    stream.write_bytes(random.Random(args.seed).randbytes(1 << 20))
    picked = []
    for kind, count in (("control", args.count // 2), ("datapath", args.count - args.count // 2)):
        shuf = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={stream}"],
            input="\n".join(pool[kind]) + "\n", capture_output=True, text=True, check=True,
        )
        picked += shuf.stdout.split()
        if len(shuf.stdout.split()) < count:
            print(f"warning: only {len(pool[kind])} {kind} lines left to draw")

    number = max([int(row["id"][1:]) for row in rows] + [0])
    for key in picked:
        path, line_number = key.rsplit(":", 1)
        line, kind, region = found[key]
        operator, new = mutate(line, region, random.Random(f"{args.seed}:{key}"))
        unit = unit_of(path)
        choice = TEST_CHOICE.get(path) or TEST_CHOICE[unit]
        fits = [name for name in choice if name in tests and builds(ROOT, tests[name], path)]
        test = (fits or choice)[0]
        number += 1
        name = f"m{number:02d}"
        fields = [name, path, line_number, unit, kind, operator, line, new, test]
        rows.append(dict(zip(COLUMNS, fields)))
        rows[-1]["status"] = "drawn"
        print(f"{name} {unit:7s} {kind:8s} {path}:{line_number} {operator}: {line}  ->  {new}")

    head = subprocess.run(["git", "rev-parse", "HEAD"], cwd=ROOT, capture_output=True, text=True)
    first = number - len(picked) + 1
    note = f"# Draw with seed {args.seed} at commit {head.stdout.strip() or 'unknown'}: "
    write_table(rows, note + f"m{first:02d} to m{number:02d}." if picked else None)
    print(f"{len(picked)} rows added to {TABLE.relative_to(ROOT)} (seed {args.seed})")
    return 0


# RUN
def drawn_at(row_id):
    """Commit a row was drawn at, from the table's draw lines."""
    for line in TABLE.read_text().splitlines():
        match = re.match(r"# Draw with seed \d+ at commit (\w+): m(\d+) to m(\d+)\.", line)
        if match and int(match.group(2)) <= int(row_id[1:]) <= int(match.group(3)):
            return match.group(1)
    return None


def code(line):
    """A line without its comment, with spacing ignored."""
    return " ".join(line.split("//", 1)[0].split())


def locate(row, lines, commit):
    """Index of the row's line in lines, following edits made since the draw, or None."""
    plain = [code(line) for line in lines]
    old = code(row["old"])
    index = int(row["line"]) - 1
    if index < len(plain) and plain[index] == old:
        return index
    if not commit:
        return None
    command = ["git", "show", f"{commit}:{row['file']}"]
    shown = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if shown.returncode:
        return None
    drawn = [code(line) for line in shown.stdout.splitlines()]
    matcher = difflib.SequenceMatcher(None, drawn, plain, autojunk=False)
    for tag, first, last, other, _ in matcher.get_opcodes():
        if tag == "equal" and first <= index < last and plain[other + index - first] == old:
            return other + index - first
    return None


def copy_tree(folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for name in COPY:
        if (ROOT / name).exists():
            ignore = shutil.ignore_patterns("__pycache__")
            shutil.copytree(ROOT / name, folder / name, ignore=ignore)


def run_test(folder, test, jobs, timeout):
    """Run one test in a copy; return (status, detail)."""
    listing = folder / TESTS
    keep = [line for line in listing.read_text().splitlines() if line.split()[:1] == [test]]
    if not keep:
        return "no verdict", f"{test} is not in {TESTS}"
    listing.write_text(keep[0] + "\n")
    (listing.parent / "known_issues.txt").write_text("")
    result = subprocess.run(
        [sys.executable, "scripts/run_tests.py", "--tests", TESTS, "-j", str(jobs),
         "--timeout", str(timeout)],
        cwd=folder, capture_output=True, text=True,
    )
    (folder / "run_tests.out").write_text(result.stdout + result.stderr)
    for objects in folder.glob("build/test/*/*/obj"):
        shutil.rmtree(objects)
    log = folder / "build/test/logs" / f"{test}.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    if "BUILD FAILED" in result.stdout:
        return "no build", result.stdout.split("BUILD FAILED", 1)[1].splitlines()[0].strip()
    if f"PASS {test}" in result.stdout:
        return "passed", ""
    if "wall-clock limit" in text:
        return "timeout", f"wall-clock limit of {timeout} s"
    kill = re.compile(r"TEST FAILED|%Error|%Fatal|(?i:assertion failed|\berror\s*:)")
    for line in text.splitlines()[1:]:
        if kill.search(line):
            return "failed", line.strip()[:160]
    return "no verdict", (result.stdout.strip().splitlines() or ["no output"])[-1]


def run(args):
    rows = read_table()
    if not rows:
        print(f"error: {TABLE.relative_to(ROOT)} has no rows")
        return 1
    waived = [row for row in rows if row["status"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        print(f"error: {len(waived)} rows are waived, at most {MAX_WAIVED} may be")
        return 1
    units = set((args.units or "").replace(",", " ").split())
    unknown = set((args.only or "").split(",")) - {row["id"] for row in rows} - {""}
    if unknown:
        print(f"error: no row {' '.join(sorted(unknown))} in the table")
        return 1
    selected = [
        row for row in rows
        if (not units or row["unit"] in units)
        and (not args.only or row["id"] in args.only.split(","))
    ]
    if not selected or not (units or args.only):
        print("error: no mutant selected (give --units or --only)")
        return 1

    # BASELINE
    jobs = max(1, args.jobs // args.parallel)
    base = {}

    def baseline(test):
        folder = BUILD / "base" / test
        copy_tree(folder)
        return test, run_test(folder, test, jobs, args.timeout)

    with concurrent.futures.ThreadPoolExecutor(args.parallel) as pool:
        for test, (status, detail) in pool.map(baseline, sorted({row["test"] for row in selected})):
            base[test] = status == "passed"
            print(f"baseline {test}: {status} {detail}".rstrip(), flush=True)

    # MUTANTS
    def one(row):
        if not base[row["test"]]:
            return row, "base fails", f"{row['test']} fails without the mutant"
        folder = BUILD / row["id"]
        copy_tree(folder)
        filelist = listed_tests(folder).get(row["test"])
        if not filelist or not builds(folder, filelist, row["file"]):
            return row, "no verdict", f"{row['test']} does not build {row['file']}"
        path = folder / row["file"]
        lines = path.read_text().splitlines(keepends=True) if path.exists() else []
        index = locate(row, lines, drawn_at(row["id"]))
        if index is None:
            return row, "line gone", f"{row['file']}:{row['line']} no longer reads as drawn"
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        path.write_text("".join(lines))
        status, detail = run_test(folder, row["test"], jobs, args.timeout)
        return row, {"passed": "survived", "failed": "killed"}.get(status, status), detail

    counts = {"killed": 0, "survived": 0, "not run": 0}
    survivors, blocking, results = [], [], [["id", "status", "detail"]]
    with concurrent.futures.ThreadPoolExecutor(args.parallel) as pool:
        for row, status, detail in pool.map(one, selected):
            excused = row["status"].startswith(("waived:", "equivalent:"))
            where = f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['test']}"
            print(f"{where}: {status} {detail}".rstrip(), flush=True)
            results.append([row["id"], status, detail])
            if status == "survived":
                counts["survived"] += 1
                survivors.append(row)
                if not excused:
                    blocking.append(row["id"])
            elif status == "killed":
                counts["killed"] += 1
            else:
                counts["not run"] += 1
                if status not in ("line gone", "no build"):
                    blocking.append(row["id"])
            if not excused or status != "survived":
                row["status"] = status

    with open(BUILD / "results.csv", "w", newline="") as out:
        csv.writer(out, lineterminator="\n").writerows(results)
    if args.record:
        write_table(rows)
    print(f"{counts['killed']} killed, {counts['survived']} survived, {counts['not run']} not run")
    for row in survivors:
        where = f"{row['id']} {row['file']}:{row['line']} ({row['test']})"
        print(f"survivor {where}: {row['old']}  ->  {row['new']}")
    if blocking:
        print("failing on: " + " ".join(blocking))
    return 1 if blocking else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=["ela", "lat", "funnel"], default="ela")
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw", help="add rows to the table")
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--seed", type=int, required=True)
    running = commands.add_parser("run", help="run the rows of some units or ids")
    running.add_argument("--units", help="comma-separated units, as in the table's unit column")
    running.add_argument("--only", metavar="ID", help="comma-separated row ids")
    running.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    running.add_argument("--parallel", type=int, default=4, help="mutants run at once")
    running.add_argument("--timeout", type=int, default=600, help="wall-clock limit per test in s")
    running.add_argument("--record", action="store_true", help="write the results into the table")
    args = parser.parse_args()
    select_block(args.block)
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
