#!/usr/bin/env python3
"""Draws the mutant lines with shuf and writes or extends dv/mutants/mutants.tsv."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

UNITS = ["mac", "edit", "time", "parse", "fdb", "psfp", "frer", "sched", "buf", "qm", "csr",
         "common"]
TABLE = Path("dv/mutants/mutants.tsv")
HEADER = ("# Deliberate test bugs. Each row is planted only in a copy of the tree under "
          "build/mutants/<id>/, never in rtl/. Written by dv/mutants/draw.py, status by "
          "dv/mutants/run.sh --record.")
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status"]

# Unit test of each unit, and of each file where it differs
DEFAULT_TEST = {
    "mac": "mac_top", "edit": "edit", "time": "time_phc", "parse": "parse_sid",
    "fdb": "fdb_learn", "psfp": "psfp_sdu", "frer": "frer_seqgen", "sched": "sched_select",
    "buf": "buf_path", "qm": "qm_queues", "csr": "csr_axil", "common": "cdc_fifo",
}
FILE_TEST = {
    "bf_mac_rx.sv": "mac_rx", "bf_mac_rx_core.sv": "mac_rx", "bf_mac_port.sv": "mac_rx",
    "bf_mac_tx.sv": "mac_tx", "bf_mac_tx_core.sv": "mac_tx",
    "bf_mac_host_rx.sv": "mac_host", "bf_mac_host_tx.sv": "mac_host",
    "bf_mac_merge_rx.sv": "mac_preempt", "bf_mac_merge_tx.sv": "mac_preempt",
    "bf_mac_verify.sv": "mac_preempt",
    "bf_time_map.sv": "time_map", "bf_time_txts.sv": "time_map", "bf_time_pps.sv": "time_pps",
    "bf_parse_extract.sv": "parse_extract", "bf_qm_refcount.sv": "qm_refcount",
    "bf_arb_2level.sv": "arb", "bf_rr_arb.sv": "arb", "bf_crc32_d64.sv": "crc",
    "bf_fifo.sv": "fifo", "bf_sync_word.sv": "mac_rx", "bf_ram_1p.sv": "ram", "bf_ram_1r1w.sv": "ram",
    "bf_gate_*.sv": "sched_gate", "bf_sched_port.sv": "sched_port",
    "bf_sched_ats.sv": "sched_ats", "bf_psfp_meter.sv": "psfp_meter",
    "bf_psfp_gates.sv": "psfp_gate", "bf_psfp_gate_*.sv": "psfp_gate",
    "bf_frer*.sv": "frer_recovery",
    "bf_ram_tile*.sv": "ram_tiles",
}


def test_of(unit, name):
    for pattern, test in FILE_TEST.items():
        if fnmatch.fnmatchcase(name, pattern):
            return test
    return DEFAULT_TEST[unit]

# Lines that are never drawn
SKIP_START = re.compile(
    r"^(//|/\*|\*|`|module\b|endmodule\b|package\b|endpackage\b|import\b|interface\b|"
    r"logic\b|wire\b|reg\b|bit\b|int\b|integer\b|input\b|output\b|inout\b|parameter\b|"
    r"localparam\b|typedef\b|genvar\b|function\b|endfunction\b|task\b|endtask\b|for\b|"
    r"initial\b|final\b|assert\b|assume\b|cover\b|property\b|sequence\b|bind\b|"
    r"always\w*\b|generate\b|endgenerate\b|return\b|\)|#\(|[A-Z]\w*\s*,?$)")
SKIP_ANY = re.compile(
    r"\$(display|error|fatal|warning|info|finish|stop)|\bassert\b|\.[A-Z]\w*\s*\(")
# Continuation lines of these statements are skipped as well
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|input|output|inout|parameter|localparam|typedef|genvar|"
    r"function|task)\b")
TYPE_DECL = re.compile(r"^\w+_[te]\s+\w+(\s*\[[^\]]*\])*\s*[;,]")

# Assignment targets that count as control
CONTROL_NAME = re.compile(
    r"(valid|ready|vld|rdy|state|_st$|enable|_en$|^en_|ptr|pointer|addr|index|head|tail|"
    r"count|level|busy|full|empty|req|grant|gnt|ack|start|done|last|first|sop|eop|push|pop|"
    r"drop|stall|hold|sel|select|issue|fetch|release|admit|write|read|wr_|rd_|_wr|_rd|"
    r"active|pending|open|close|hit|match|fire|tick|timeout|phase|mode|init|sweep|err|irq|"
    r"allowed|_ok$|^ok_|accept|bypass|^we$|^re$|stomp|block|owed|late|truncat|flag|mark|"
    r"clear|clr|reset|rst)", re.I)


def find_cast_plus(text, pos):
    # The + or - of a width cast such as (W + 1)'(x) is left alone
    close = text.find(")", pos)
    opening = text.find("(", pos)
    return close >= 0 and (opening < 0 or opening > close) and text[close + 1:close + 2] == "'"


def depth_at(text, pos):
    depth = 0
    for ch in text[:pos]:
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
    return depth


def balanced(text):
    return depth_at(text, len(text)) == 0


def first(pattern, text, keep=lambda m: True):
    for match in re.finditer(pattern, text):
        if keep(match):
            return match
    return None


def op_eq_ne(text):
    match = first(r"(?<![=!<>])(==|!=)(?!=)", text)
    if match:
        swap = "!=" if match.group(1) == "==" else "=="
        return text[:match.start()] + swap + text[match.end():]
    return None


def op_lt_le(text):
    def keep(match):
        if match.group(1) == "<=":
            return depth_at(text, match.start()) > 0
        return True
    match = first(r"(?<=\s)(<=|>=|<|>)(?=\s)", text, keep)
    if match:
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
        return text[:match.start()] + swap + text[match.end():]
    return None


def op_and_or(text):
    match = first(r"(&&|\|\|)", text)
    if match:
        swap = "||" if match.group(1) == "&&" else "&&"
        return text[:match.start()] + swap + text[match.end():]
    return None


def op_plus_minus(text):
    match = first(r"(?<=\w|\)|\]) ([+-]) (?=[\w('])", text,
                  lambda m: not find_cast_plus(text, m.end()))
    if match:
        swap = " - " if match.group(1) == "+" else " + "
        return text[:match.start()] + swap + text[match.end():]
    return None


def op_bit_and_or(text):
    match = first(r"(?<=\w|\)|\]) ([&|^]) (?=[\w(~!'{])", text)
    if match:
        swap = {"&": " | ", "|": " & ", "^": " & "}[match.group(1)]
        return text[:match.start()] + swap + text[match.end():]
    return None


def op_const_flip(text):
    match = first(r"(?<!\d)1'b([01])(?![01_])", text)
    if match:
        swap = "1'b0" if match.group(1) == "1" else "1'b1"
        return text[:match.start()] + swap + text[match.end():]
    return None


def op_drop_not(text):
    match = first(r"(~|!)(?![=&|^])(?=[\w(])", text)
    if match:
        return text[:match.start()] + text[match.end():]
    return None


def op_if_invert(text):
    match = re.match(r"^((?:end else )?if) \((.*)\)( begin)?$", text)
    if match and balanced(match.group(2)):
        return f"{match.group(1)} (!({match.group(2)})){match.group(3) or ''}"
    return None


def op_bit_index(text):
    match = first(r"\[(\d+)\]", text)
    if match:
        index = int(match.group(1))
        swap = index - 1 if index > 0 else 1
        return text[:match.start()] + f"[{swap}]" + text[match.end():]
    return None


# The fixed operator list, in this order
OPERATORS = [
    ("eq_ne", op_eq_ne),
    ("lt_le", op_lt_le),
    ("and_or", op_and_or),
    ("plus_minus", op_plus_minus),
    ("bit_and_or", op_bit_and_or),
    ("const_flip", op_const_flip),
    ("drop_not", op_drop_not),
    ("if_invert", op_if_invert),
    ("bit_index", op_bit_index),
]


def one_bit_names(lines):
    names = set()
    for raw in lines:
        decl = re.match(r"^\s*(?:(?:input|output)\s+)?(?:logic|bit|reg|wire)\s+(?!\[|signed)"
                        r"([\w\s,\[\]]+?)\s*[;,)]?\s*$", raw)
        if decl:
            for item in decl.group(1).split(","):
                name = re.match(r"\s*(\w+)", item)
                if name:
                    names.add(name.group(1))
    return names


def kind_of(text, previous, flags):
    if re.match(r"^(end else )?if \(|^case", text) or re.search(r"\s\?(\s|$)", text):
        return "control"
    if previous and re.match(r"^(end else )?if \(", previous):
        return "control"
    for line in (text, previous):
        if not line:
            continue
        field = re.match(r"^\.?(\w+)(?::\s+|\s*\()", line)
        if field and not re.search(r"\s<?=\s", line):
            return "control" if CONTROL_NAME.search(field.group(1)) else "data"
        line = re.sub(r"^(?:[\w', ]+):\s+(?=\S)", "", line)
        target = re.match(r"^(?:assign\s+)?([\w.\[\]{}, ]+?)\s*<?=\s", line)
        if target:
            lvalue = re.sub(r"\[[^\]]*\]", "", target.group(1))
            parts = re.findall(r"\w+", lvalue)
            if any(CONTROL_NAME.search(part) for part in parts) or parts[0] in flags:
                return "control"
            return "data"
    return "data"


def candidates(path):
    rows = []
    lines = path.read_text().splitlines()
    flags = one_bit_names(lines)
    in_block_comment = False
    pre_depth = 0
    statement = ""
    for number, raw in enumerate(lines, start=1):
        text = raw.strip()
        if in_block_comment:
            in_block_comment = "*/" not in text
            continue
        if text.startswith("/*") and "*/" not in text:
            in_block_comment = True
            continue
        if re.match(r"^`(ifdef|ifndef)\b", text):
            pre_depth += 1
            continue
        if re.match(r"^`endif\b", text):
            pre_depth -= 1
            continue
        code = re.sub(r"\s*//.*$", "", text)
        tail = text[len(code):]
        previous = statement
        if re.search(r"(;|begin|\bend|endcase|else|:)$", code) or code == "":
            statement = ""
        elif not statement:
            statement = code
        if pre_depth or not code:
            continue
        if SKIP_START.match(code) or SKIP_ANY.search(code) or TYPE_DECL.match(code):
            continue
        if previous and DECLARATION.match(previous):
            continue
        if elaboration_only(code):
            continue
        ops = [(name, fn(code)) for name, fn in OPERATORS]
        ops = [(name, new) for name, new in ops if new and new != code and not holds(new)]
        if not ops:
            continue
        name, new = ops[number % len(ops)]
        rows.append((number, kind_of(code, previous, flags), text, new + tail, name))
    return rows


def elaboration_only(code):
    # Generate conditions and labelled generate blocks depend on parameters only
    if re.search(r"begin\s*:\s*g", code):
        return True
    condition = re.match(r"^(?:end else )?if \((.*)\)", code)
    if condition:
        names = re.findall(r"(?<!['\w])[A-Za-z_]\w*", condition.group(1))
        return bool(names) and all(name[0].isupper() or name.startswith("$") for name in names)
    return False


def holds(code):
    # A register assigned its own value is not a one-operator fault
    match = re.match(r"^([\w.\[\]]+)\s*<?=\s*(.*);$", code)
    return bool(match) and match.group(1) == match.group(2).strip()


def code_lines(path):
    return sum(1 for line in path.read_text().splitlines()
               if line.strip() and not line.strip().startswith("//"))


def quotas(weights, total):
    # Largest remainder with at least one mutant per unit
    spare = total - len(weights)
    whole = sum(weights.values())
    exact = {unit: spare * weight / whole for unit, weight in weights.items()}
    share = {unit: 1 + int(value) for unit, value in exact.items()}
    order = sorted(weights,
                   key=lambda unit: (-(exact[unit] - int(exact[unit])), UNITS.index(unit)))
    for unit in order[:total - sum(share.values())]:
        share[unit] += 1
    return share


def split_kinds(share):
    split = {}
    odd_turn = 0
    for unit in UNITS:
        if unit not in share:
            continue
        control = data = share[unit] // 2
        if share[unit] % 2:
            if odd_turn % 2 == 0:
                control += 1
            else:
                data += 1
            odd_turn += 1
        split[unit] = {"control": control, "data": data}
    return split


def shuf(items, count, seed):
    with tempfile.NamedTemporaryFile("w", delete=False) as source:
        source.write(f"{seed}\n" * 262144)
    try:
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="".join(f"{item}\n" for item in items),
                                capture_output=True, text=True, check=True)
    finally:
        os.unlink(source.name)
    return [int(line) for line in result.stdout.split()]


def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t"):
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="7", help="line repeated as shuf's random source")
    parser.add_argument("--total", type=int, default=30)
    parser.add_argument("--add", action="store_true", help="append rows to the existing table")
    parser.add_argument("--files", nargs="+", metavar="PATTERN",
                        help="draw only from files whose name matches, per test instead of per unit")
    parser.add_argument("--per-kind", type=int, default=1,
                        help="with --files, rows of each kind per test")
    parser.add_argument("--dry-run", action="store_true")
    args = parser.parse_args()

    if TABLE.exists() and not args.add:
        sys.exit("draw: the table exists, later draws only add rows (use --add)")
    existing = read_table() if TABLE.exists() else []
    taken = {(row["file"], row["old"]) for row in existing}

    pool = {}
    weights = {}
    for unit in UNITS:
        files = sorted(Path("rtl", unit).glob("*.sv"))
        if not files:
            continue
        weights[unit] = sum(code_lines(path) for path in files)
        for path in files:
            if args.files and not any(fnmatch.fnmatchcase(path.name, pattern)
                                      for pattern in args.files):
                continue
            group = test_of(unit, path.name) if args.files else unit
            for number, kind, old, new, operator in candidates(path):
                if (str(path), old) in taken:
                    continue
                pool.setdefault((group, kind), []).append(
                    (unit, str(path), number, kind, old, new, operator, path.name))

    # A draw on named files takes the same number of rows of each kind from every test
    if args.files:
        groups = sorted({group for group, _ in pool})
        split = {}
        for group in groups:
            have = {kind: len(pool.get((group, kind), [])) for kind in ("control", "data")}
            want = {kind: min(args.per_kind, have[kind]) for kind in have}
            # A kind without enough lines leaves its rows to the other kind
            for kind, other in (("control", "data"), ("data", "control")):
                short = args.per_kind - want[kind]
                if short:
                    want[other] = min(have[other], want[other] + short)
                    print(f"draw: {group} has {have[kind]} {kind} lines, "
                          f"{short} row(s) go to {other}", file=sys.stderr)
            split[group] = want
    else:
        groups = UNITS
        split = split_kinds(quotas(weights, args.total))
    drawn = []
    for group in groups:
        for kind in ("control", "data"):
            want = split.get(group, {}).get(kind, 0)
            items = pool.get((group, kind), [])
            if want > len(items):
                sys.exit(f"draw: {group} has {len(items)} {kind} lines, {want} wanted")
            if want:
                for pick in sorted(shuf(range(len(items)), want, args.seed)):
                    drawn.append(items[pick])

    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)
    out = []
    for unit, path, number, kind, old, new, operator, name in drawn:
        test = test_of(unit, name)
        out.append([f"m{next_id:02d}", unit, path, str(number), kind, old, new, f"unit-{test}",
                    "not run"])
        print(f"m{next_id:02d} {unit:6} {kind:7} {operator:10} {path}:{number}", file=sys.stderr)
        next_id += 1

    if args.dry_run:
        for row in out:
            print("\t".join(row))
        return
    with TABLE.open("a") as table:
        if not existing:
            table.write(HEADER + "\n" + "\t".join(COLUMNS) + "\n")
        for row in out:
            table.write("\t".join(row) + "\n")


if __name__ == "__main__":
    main()
