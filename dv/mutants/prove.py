#!/usr/bin/env python3
import argparse
import csv
import hashlib
import importlib.util
import os
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
RESULTS = HERE / "results.tsv"

EQUIVALENT = "equivalent"
CHECKER = "checker"  # the equivalence checker of tools/, through a netlist of the mutant
EQY = "eqy"          # Yosys eqy on the two RTL trees


def load_tsv(path):
    with path.open(newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def load_equivalence():
    sys.dont_write_bytecode = True
    spec = importlib.util.spec_from_file_location("equivalence", REPO / "tools" / "equivalence.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def scopes(text):
    """Proof scopes of a results row: 'brq_sched; brq_sched CD_BUILD=1' gives two."""
    found = []
    for part in text.split(";"):
        words = part.split()
        if words:
            found.append((words[0], dict(word.split("=", 1) for word in words[1:])))
    return found


def mutate_copy(repo, row, target):
    """Copy of rtl/ with the row's line replaced; False when the line no longer reads as drawn."""
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(repo / "rtl", target)
    path = target / Path(row["file"]).relative_to("rtl")
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + ("\n" if text.endswith("\n") else "")
    path.write_text("".join(lines))
    return True


# EQY
# Both trees are read with the memory macros as black boxes, so the macros are compared at
# their pins. SAT on each partition settles nearly all of them; sby takes the rest.


def eqy_script(rtl, top, parameters):
    settings = "".join(f" -chparam {name} {value}" for name, value in parameters.items())
    return "\n".join([
        f"read_verilog -lib {rtl}/macros/*.v",
        f"read_verilog -defer -I {rtl} {rtl}/brq_*.v",
        f"hierarchy -top {top}{settings}",
        f"prep -top {top}",
    ])


def prove_eqy(original, mutant, top, work, parameters, threads):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    (work / "proof.eqy").write_text("\n".join([
        "[gold]", eqy_script(original, top, parameters), "",
        "[gate]", eqy_script(mutant, top, parameters), "",
        "[strategy sat]", "use sat", "depth 5", "",
        "[strategy sby]", "use sby", "depth 5", "engine smtbmc yices", "",
    ]))
    # Yosys's ABC hangs where TMPDIR is long.
    environment = dict(os.environ, TMPDIR="/tmp")
    with (work / "eqy.log").open("w") as log:
        code = subprocess.run(["eqy", "-f", "-j", str(threads), "-d", "run", "proof.eqy"],
                              cwd=work, env=environment, stdout=log,
                              stderr=subprocess.STDOUT).returncode
    text = (work / "eqy.log").read_text(errors="replace")
    if code == 0 and "DONE (PASS" in text:
        return True, "eqy: equivalent"
    return False, f"eqy: exit {code} (log {work / 'eqy.log'})"


# CACHE
# A proof is kept until the RTL, the row, the scope, the scripts or the tools change.


def proof_key(repo, row, method, scope, equivalence):
    digest = hashlib.sha256()
    for path in sorted((repo / "rtl").rglob("*")):
        if path.is_file() and path.suffix in (".v", ".vh"):
            digest.update(str(path.relative_to(repo)).encode() + b"\0" + path.read_bytes())
    for text in (row["file"], row["line"], row["old"], row["new"], method, scope):
        digest.update(text.encode() + b"\0")
    digest.update(Path(__file__).read_bytes())
    if method == CHECKER:
        digest.update((repo / "tools" / "equivalence.py").read_bytes())
        digest.update(equivalence.version().encode())
    else:
        version = subprocess.run(["yosys", "-V"], capture_output=True, text=True).stdout
        digest.update(version.encode())
    return digest.hexdigest()


def prove_row(row, result, repo, build, threads, equivalence, use_cache=True):
    """Run or recall every proof of one equivalent row; returns (passed, detail)."""
    method = result["method"]
    if method not in (CHECKER, EQY):
        return False, f"unknown proof method '{method}'"
    folder = build / row["id"]
    mutant = folder / "rtl"
    if not mutate_copy(repo, row, mutant):
        return False, f"{row['file']}:{row['line']} no longer reads as drawn"
    details = []
    for number, (top, parameters) in enumerate(scopes(result["evidence"])):
        label = " ".join([top] + [f"{k}={v}" for k, v in parameters.items()])
        key = proof_key(repo, row, method, label, equivalence)
        stamp = folder / f"proof{number}.pass"
        if use_cache and stamp.exists() and stamp.read_text().split("\n")[0] == key:
            details.append(f"{label}: {stamp.read_text().split(chr(10))[1]} (cached)")
            continue
        work = folder / f"proof{number}"
        if method == CHECKER:
            passed, detail = equivalence.prove(repo / "rtl", mutant, top, work, parameters, threads)
        else:
            passed, detail = prove_eqy(repo / "rtl", mutant, top, work, parameters, threads)
        details.append(f"{label}: {detail}")
        if not passed:
            stamp.unlink(missing_ok=True)
            return False, "; ".join(details)
        stamp.write_text(f"{key}\n{detail}\n")
    if not details:
        return False, "no proof scope recorded"
    return True, "; ".join(details)


def main():
    parser = argparse.ArgumentParser(description="Prove mutants equivalent to the RTL.")
    parser.add_argument("ids", nargs="*", help="mutant ids (default every equivalent row)")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--results", type=Path, default=RESULTS)
    parser.add_argument("--build", type=Path,
                        default=Path(os.environ.get("BRQ_MUTANT_BUILD", REPO / "build" / "mutants"))
                        / "proofs")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--no-cache", action="store_true", help="run every proof again")
    args = parser.parse_args()

    rows = {row["id"]: row for row in load_tsv(args.table)}
    results = {r["id"]: r for r in load_tsv(args.results) if r["verdict"] == EQUIVALENT}
    ids = args.ids or sorted(results)
    unknown = [i for i in ids if i not in rows or i not in results]
    if unknown:
        sys.exit(f"not an equivalent row of the table: {' '.join(unknown)}")

    equivalence = load_equivalence()
    failed = 0
    for mutant_id in ids:
        passed, detail = prove_row(rows[mutant_id], results[mutant_id], REPO, args.build,
                                   args.threads, equivalence, not args.no_cache)
        failed += not passed
        print(f"{mutant_id}\t{'proved' if passed else 'not proved'}\t{detail}", flush=True)
    print(f"{len(ids) - failed} proved, {failed} not proved, of {len(ids)}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
