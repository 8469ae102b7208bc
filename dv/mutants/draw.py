#!/usr/bin/env python3
import argparse
import csv
import hashlib
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
TESTS = HERE / "tests.json"

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
DEFAULT_SEED = "braemar-mutants"
DEFAULT_COUNT = 30

# Files that hold no hand-written logic of a unit: the top only connects units, and
# constant tables and macro models are generated or stand in for the PDK.
EXCLUDED_FILES = re.compile(r"^brq_top\.v$|rom|table|fakeram|macro|_model\b")
GENERATED_MARK = re.compile(r"generated", re.IGNORECASE)

CONTROL_NAME = re.compile(
    r"state|fsm|valid|ready|req|ack|grant|launch|busy|done|pend|count|cnt|ptr|head|tail|"
    r"index|idx|first|last|enable|kill|abort|drain|err|full|empty|credit|deficit|quota|"
    r"sel|slot|commit|owner|hold|stall|start|stop|wait|free|refuse|reserve|lock|beat|cycle",
    re.IGNORECASE)

SKIPPED_LINE = re.compile(
    r"^\s*(`|module\b|endmodule\b|input\b|output\b|inout\b|integer\b|genvar\b|"
    r"localparam\b|parameter\b|function\b|endfunction\b|task\b|endtask\b|initial\b|"
    r"for\s*\(|generate\b|endgenerate\b|case[xz]?\s*\(|endcase\b|default\s*:\s*$|"
    r"assert\b|assume\b|cover\b|property\b|endproperty\b|sequence\b|\$|\.\w+\s*\(|\)\s*;|"
    r"always\b|(?:(?:wire|reg)\b[^=]*$)|(?:end|begin|else|\s)+(?::\s*\w+)?\s*$)")
# A reset branch fails every test at once, so it tells nothing about the tests.
RESET_CONDITION = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(\s*!?\s*rst_n\s*\)")
CHECKER_IFDEF = re.compile(r"^\s*`if(n?)def\s+(\w*(FORMAL|ASSERT|SIM|COVER)\w*)")


# CANDIDATE LINES


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def candidate_files(rtl):
    files = []
    for path in sorted(rtl.glob("brq_*.v")):
        if EXCLUDED_FILES.search(path.name):
            continue
        with path.open() as handle:
            first = handle.readline()
        if GENERATED_MARK.search(first):
            continue
        files.append(path)
    return files


def expression_spans(code):
    """Spans of code that hold an expression: a condition and the right-hand side."""
    spans = []
    condition = re.match(r"^\s*(?:[\w`']+\s*:\s*)?(?:end\s+)?(?:else\s+)?if\s*\(", code)
    if condition:
        start = condition.end()
        depth, position = 1, start
        while position < len(code) and depth:
            depth += {"(": 1, ")": -1}.get(code[position], 0)
            position += 1
        if depth == 0:
            spans.append(("condition", start, position - 1))
        rest = position
    else:
        rest = 0
    assignment = re.compile(r"(<=|(?<![=!<>])=(?!=))").search(code, rest)
    if assignment:
        end = code.rfind(";")
        if end > assignment.end():
            spans.append(("value", assignment.end(), end))
    return spans


def assigned_name(code):
    match = re.match(r"^\s*(?:assign\s+)?(?:\w+\s*:\s*)?([\w.\[\]:+\-` ]+?)\s*(<=|=)", code)
    return match.group(1) if match else ""


def classify(code, spans):
    """control for FSMs, handshakes, counters and conditions, else datapath."""
    if any(kind == "condition" for kind, _, _ in spans):
        return "control"
    if "?" in code:
        return "control"
    if CONTROL_NAME.search(assigned_name(code)):
        return "control"
    return "datapath"


def scan(rtl):
    """Candidate lines of every unit file: (file, line number, text, class)."""
    found = []
    for path in candidate_files(rtl):
        checker_depth = 0
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if CHECKER_IFDEF.match(text):
                checker_depth += 1
                continue
            if checker_depth:
                if re.match(r"^\s*`if", text):
                    checker_depth += 1
                elif re.match(r"^\s*`endif", text):
                    checker_depth -= 1
                continue
            code = strip_comment(text)
            if not code.strip() or SKIPPED_LINE.match(code) or RESET_CONDITION.match(code):
                continue
            spans = expression_spans(code)
            if not spans:
                continue
            kind = classify(code, spans)
            if any(operator(code, spans) for _, operator in OPERATORS[kind]):
                found.append((path.name, number, text, kind))
    return found


# OPERATORS
# Each takes the code part of a line and its expression spans and returns the
# mutated code, or None where it does not apply. Only the first match in the first
# span that has one is changed.


def _in_spans(spans, kinds=("condition", "value")):
    return [(start, end) for kind, start, end in spans if kind in kinds]


def _substitute(code, spans, pattern, replace, kinds=("condition", "value")):
    for start, end in _in_spans(spans, kinds):
        match = re.compile(pattern).search(code, start, end)
        if match:
            return code[:match.start()] + replace(match) + code[match.end():]
    return None


def invert_condition(code, spans):
    for kind, start, end in spans:
        if kind == "condition":
            return code[:start] + "!(" + code[start:end] + ")" + code[end:]
    return None


def swap_equality(code, spans):
    return _substitute(code, spans, r"==|!=", lambda m: "!=" if m.group() == "==" else "==")


def swap_logical(code, spans):
    return _substitute(code, spans, r"&&|\|\|", lambda m: "||" if m.group() == "&&" else "&&")


def drop_term(code, spans):
    term = r"\s*(?:&&|\|\||\+|-|\^|&|\|)\s*~?!?\s*[\w`']+(?:\[[^\[\]]*\])?(?=\s*[);:?]|\s*$)"
    return _substitute(code, spans, term, lambda m: "")


def swap_add_sub(code, spans):
    return _substitute(code, spans, r"(?<=\s)[+-](?=\s)", lambda m: "-" if m.group() == "+" else "+")


def change_constant(code, spans):
    def bump(match):
        width, base, digits = match.group(1), match.group(2), match.group(3)
        if base is None:
            return str(int(digits) + 1)
        radix = {"d": 10, "h": 16, "b": 2, "o": 8}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        limit = 1 << int(width) if width else 1 << 32
        value = value + 1 if value + 1 < limit else value - 1
        text = {10: str, 16: lambda v: format(v, "x"), 2: lambda v: format(v, "b"),
                8: lambda v: format(v, "o")}[radix](value)
        return f"{width or ''}'{base}{text}"
    pattern = r"(?<![\w`\[:])(?:(\d+)?'([dDhHbBoO])([0-9a-fA-F_]+)|(?<!')\b(\d+)\b(?![\w':\]]))"

    def replace(match):
        if match.group(4) is not None:
            return str(int(match.group(4)) + 1)
        return bump(match)
    return _substitute(code, spans, pattern, replace)


def swap_relation(code, spans):
    table = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return _substitute(code, spans, r"(?<![<>=!])(<=|>=|<|>)(?![<>=])",
                       lambda m: table[m.group()], kinds=("condition",))


def swap_bitwise(code, spans):
    return _substitute(code, spans, r"(?<=\s)[&|](?=\s)", lambda m: "|" if m.group() == "&" else "&")


OPERATORS = {
    "control": [
        ("invert condition", invert_condition),
        ("swap == and !=", swap_equality),
        ("change constant by one", change_constant),
        ("swap && and ||", swap_logical),
        ("swap < and <=", swap_relation),
        ("drop term", drop_term),
        ("swap + and -", swap_add_sub),
    ],
    "datapath": [
        ("swap + and -", swap_add_sub),
        ("change constant by one", change_constant),
        ("drop term", drop_term),
        ("swap & and |", swap_bitwise),
        ("swap == and !=", swap_equality),
        ("swap && and ||", swap_logical),
    ],
}


def mutate(text, kind, turn):
    """Apply the first operator of the class that fits, starting at position turn."""
    code = strip_comment(text)
    comment = text[len(code):]
    spans = expression_spans(code)
    operators = OPERATORS[kind]
    for step in range(len(operators)):
        name, operator = operators[(turn + step) % len(operators)]
        changed = operator(code, spans)
        if changed is not None and changed != code:
            return name, changed + comment
    return None, None


# DRAW


def random_source(seed, path, size=1 << 16):
    """Fixed bytes for shuf, expanded from a readable seed name."""
    with open(path, "wb") as handle:
        for block in range(size // 32):
            handle.write(hashlib.sha256(f"{seed}/{block}".encode()).digest())


def shuffle_pick(keys, count, source):
    if len(keys) < count:
        sys.exit(f"only {len(keys)} candidate lines for {count} mutants")
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(keys) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def load_table(path):
    if not path.exists():
        return []
    with path.open(newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(path, rows):
    with path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t",
                                quoting=csv.QUOTE_MINIMAL, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def unit_of(tests, stem):
    """The unit whose name is the longest prefix of a file name, else the file name."""
    units = [u for u in tests["unit_tests"] if stem == u or stem.startswith(u + "_")]
    return max(units, key=len) if units else stem


def unit_test(tests, unit):
    return tests["unit_tests"].get(unit, tests["default_test"])


def draw(rtl, table, tests, count, seed, adding):
    existing = load_table(table)
    if existing and not adding:
        sys.exit(f"{table} already holds {len(existing)} rows; later draws only add (--add)")
    taken = {(row["file"], int(row["line"])) for row in existing}
    candidates = [c for c in scan(rtl) if (f"rtl/{c[0]}", c[1]) not in taken]
    by_key = {f"{name}:{number}": (name, number, text, kind)
              for name, number, text, kind in candidates}

    with tempfile.TemporaryDirectory() as scratch:
        source = Path(scratch) / "random_source"
        random_source(seed, source)
        picked = []
        for kind, share in (("control", count - count // 2), ("datapath", count // 2)):
            keys = sorted(k for k, c in by_key.items() if c[3] == kind)
            picked += shuffle_pick(keys, share, source)

    rows = list(existing)
    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)
    for turn, key in enumerate(picked):
        name, number, text, kind = by_key[key]
        operator, new = mutate(text, kind, turn)
        unit = unit_of(tests, Path(name).stem)
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": f"rtl/{name}",
                     "line": number, "class": kind, "operator": operator,
                     "old": text.strip(), "new": new.strip(), "test": unit_test(tests, unit)})
        next_id += 1
    write_table(table, rows)
    return rows[len(existing):]


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table.")
    parser.add_argument("--rtl", type=Path, default=REPO / "rtl")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--tests", type=Path, default=TESTS)
    parser.add_argument("--count", type=int, default=DEFAULT_COUNT)
    parser.add_argument("--seed", default=DEFAULT_SEED)
    parser.add_argument("--add", action="store_true",
                        help="add rows to an existing table, skipping lines already drawn")
    parser.add_argument("--list", action="store_true",
                        help="print the candidate lines and their class, draw nothing")
    args = parser.parse_args()

    if args.list:
        for name, number, text, kind in scan(args.rtl):
            print(f"{kind}\t{name}:{number}\t{text.strip()}")
        return
    tests = json.loads(args.tests.read_text())
    for row in draw(args.rtl, args.table, tests, args.count, args.seed, args.add):
        print("\t".join(str(row[c]) for c in COLUMNS))


if __name__ == "__main__":
    main()
