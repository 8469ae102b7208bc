#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
TABLE = HERE / "mutants.tsv"

HUNK = re.compile(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@")


def git(*words):
    return subprocess.run(["git", "-C", str(REPO), *words], capture_output=True, text=True)


def hunks(revision, path):
    """(old start, old count, new start, new count) of every hunk from revision to the tree."""
    out = git("diff", "-U0", "--no-color", "--no-ext-diff", "--no-renames", revision, "--", path)
    if out.returncode != 0:
        raise RuntimeError(out.stderr.strip() or f"git diff failed for {path}")
    found = []
    for line in out.stdout.splitlines():
        match = HUNK.match(line)
        if match:
            old_start, old_count, new_start, new_count = match.groups()
            found.append((int(old_start), 1 if old_count is None else int(old_count),
                          int(new_start), 1 if new_count is None else int(new_count)))
    return found


def follow(line, changes):
    """New number of an old line, or None when the line was changed or deleted."""
    shift = 0
    for old_start, old_count, new_start, new_count in changes:
        if old_count == 0:
            # A pure insertion lands after old line old_start.
            if line > old_start:
                shift = new_start + new_count - 1 - old_start
            continue
        if line < old_start:
            break
        if line < old_start + old_count:
            return None
        # A pure deletion gives the new line before the gap.
        new_begin = new_start + 1 if new_count == 0 else new_start
        shift = new_begin + new_count - old_start - old_count
    return line + shift


def old_lines(revision, path):
    out = git("show", f"{revision}:{path}")
    return out.stdout.splitlines() if out.returncode == 0 else None


def text_at(lines, number):
    if lines is None or not 1 <= number <= len(lines):
        return None
    return lines[number - 1].strip()


def numbers_at(revision, table):
    """Line of every row in the table as it stood at revision, or None without one."""
    try:
        path = table.resolve().relative_to(REPO).as_posix()
    except ValueError:
        return None
    out = git("show", f"{revision}:{path}")
    if out.returncode != 0:
        return None
    rows = out.stdout.splitlines()
    header = rows[0].split("\t")
    found = {}
    for raw in rows[1:]:
        fields = raw.split("\t")
        if len(fields) == len(header):
            row = dict(zip(header, fields))
            found[row["id"]] = row["line"]
    return found


def main():
    parser = argparse.ArgumentParser(
        description="Point every row of the mutant table at its own line again after RTL edits.")
    parser.add_argument("--rev", default="HEAD",
                        help="revision whose line numbers the table holds (default HEAD)")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--dry-run", action="store_true", help="report the moves, write nothing")
    args = parser.parse_args()

    if git("rev-parse", "--verify", "--quiet", f"{args.rev}^{{commit}}").returncode != 0:
        sys.exit(f"unknown revision: {args.rev}")
    text = args.table.read_text()
    rows = text.splitlines(keepends=True)
    header = rows[0].rstrip("\n").split("\t")
    columns = {name: index for index, name in enumerate(header)}

    committed = numbers_at(args.rev, args.table)
    problems = []
    moves = []
    cache = {}
    for number, raw in enumerate(rows[1:], 1):
        if not raw.strip():
            continue
        fields = raw.rstrip("\n").split("\t")
        mutant, path, old = fields[columns["id"]], fields[columns["file"]], fields[columns["old"]]
        line = int(fields[columns["line"]])
        if path not in cache:
            current = REPO / path
            cache[path] = (old_lines(args.rev, path), hunks(args.rev, path),
                           current.read_text().splitlines() if current.exists() else None)
        before, changes, after = cache[path]

        # Every row is mapped from its line at the revision, so a second run changes nothing.
        # A row drawn since then already counts lines of the tree.
        base = line
        if committed is not None:
            if mutant not in committed:
                if text_at(after, line) != old:
                    problems.append(f"{mutant}: {path}:{line} does not read as drawn in the tree")
                continue
            base = int(committed[mutant])
        if text_at(before, base) != old:
            if text_at(after, line) == old:
                continue
            problems.append(f"{mutant}: {path}:{base} reads as drawn neither at {args.rev} "
                            "nor in the tree")
            continue
        moved = follow(base, changes)
        if moved is None:
            problems.append(f"{mutant}: {path}:{base} was changed or deleted since {args.rev}")
            continue
        if text_at(after, moved) != old:
            problems.append(f"{mutant}: {path}:{base} maps to line {moved}, which does not read "
                            "as drawn")
            continue
        if moved != line:
            fields[columns["line"]] = str(moved)
            rows[number] = "\t".join(fields) + ("\n" if raw.endswith("\n") else "")
            moves.append(f"{mutant}: {path} line {line} -> {moved}")

    for move in moves:
        print(move)
    for problem in problems:
        print(problem)
    if moves and not args.dry_run:
        args.table.write_text("".join(rows))
    print(f"{len(moves)} moved, {len(problems)} left alone"
          + (" (dry run)" if args.dry_run and moves else ""))
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
