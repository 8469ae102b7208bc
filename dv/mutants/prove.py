#!/usr/bin/env python3
import argparse
import csv
import hashlib
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
RESULTS = HERE / "results.tsv"

EQUIVALENT = "equivalent"
CHECKER = "checker"  # the equivalence checker of tools/, through a netlist of the mutant
EQY = "eqy"          # Yosys eqy on the two RTL trees
MITER = "miter"      # a sequential miter of the two trees, built by Yosys and proved by ABC
METHODS = (CHECKER, EQY, MITER)

MITER_BUDGET = 1200  # seconds for each miter proof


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
# their pins. SAT on each partition settles nearly all of them; sby takes the rest. Constant
# tables that proc turns into ROMs are mapped to logic, because the sby strategy cannot mark
# unknown values through a memory cell.


def eqy_script(rtl, top, parameters):
    settings = "".join(f" -chparam {name} {value}" for name, value in parameters.items())
    return "\n".join([
        f"read_verilog -lib {rtl}/macros/*.v",
        f"read_verilog -defer -I {rtl} {rtl}/brq_*.v",
        f"hierarchy -top {top}{settings}",
        f"prep -top {top}",
        "memory_map",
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


# MITER
# Each side is the whole module, flattened, with every memory macro cut out: its input pins
# become outputs that are compared, and its read data an input that both sides share. Equal
# pin streams give equal read data from a real macro, so a proof with free read data covers it.
#
# Both sides start from one arbitrary power-up state and reset is asserted in the first cycle.
# To give the two sides the same power-up state, every register is split into a register and
# a multiplexer that shows a shared input in the first cycle. Registers without reset therefore
# start alike, and registers with reset take their reset values, which is what a changed reset
# value needs. After the first cycle every input is free and shared, reset included.
#
# ABC first merges the register pairs that it proves equal by induction (lcorr), then runs PDR
# on what is left, with BMC beside it to find a difference sooner when there are threads to
# spare. PDR runs with localization abstraction (-t): it starts from the registers near the
# miter output and adds others only as counterexamples need them. The invariant that it finds
# is checked on the whole miter, so the proof is still complete, and it is far faster where a
# mutated register reaches the outputs through a small part of the design.

STATE_CELLS = {"$dff"}
REFUSED_CELLS = re.compile(r"\$(_\w+_|a?dffe?|sdff\w*|dffsre?|aldffe?|dlatch\w*|adlatch|sr|ff|"
                           r"anyinit|initstate|mem\w*)$")
CELL = re.compile(r"^  cell (\S+) (\S+)$")
PORT = re.compile(r"^  wire .*\b(?:input|output|inout) (\d+) ")
PROVED = re.compile(r"^Property proved\.", re.M)
ASSERTED = re.compile(r"was asserted in frame (\d+)")


def macro_names(rtl):
    return sorted(path.stem for path in (Path(rtl) / "macros").glob("*.v"))


def port_name(signal):
    """Name of the power-up input of a register, from its public name."""
    return "\\power_up:" + re.sub(r"[^A-Za-z0-9_.:\[\]]", "_", signal.replace(" ", "").lstrip("\\"))


def rtlil_cell(kind, name, parameters, connections):
    return ([f"  cell {kind} {name}"]
            + [f"    parameter \\{key} {value}" for key, value in parameters.items()]
            + [f"    connect \\{key} {value}" for key, value in connections.items()] + ["  end"])


def add_power_up(text, top, name, clock="clk", reset="rst_n"):
    """RTLIL of top, renamed to name, with a shared power-up value for every register.

    Raises ValueError for a cell that this split cannot handle.
    """
    lines = text.split("\n")
    start = lines.index(f"module \\{top}")
    end = start + lines[start:].index("end")
    body = lines[start + 1:end]
    ports = [int(match.group(1)) for match in map(PORT.match, body) if match]
    for port in (clock, reset):
        if not any(PORT.match(line) and " input " in line and line.endswith(f" \\{port}")
                   for line in body):
            raise ValueError(f"{top} has no input {port}")
    number = max(ports, default=0)

    # Everything inside reads the reset held in the first cycle.
    pattern = re.compile(rf"\\{reset}(?=\s|$)")

    def rename(line):
        return pattern.sub(lambda _: f"\\{reset}$in_reset", line)

    wires, cells, kept, seen = [], [], [], set()
    index = 0
    while index < len(body):
        line = body[index]
        match = CELL.match(line)
        if not match:
            if not (PORT.match(line) and line.endswith(f" \\{reset}")):
                line = rename(line)
            kept.append(line)
            index += 1
            continue
        kind, cell = match.groups()
        block = []
        while not body[index].startswith("  end"):
            block.append(body[index])
            index += 1
        block.append(body[index])
        index += 1
        if not kind.startswith("$"):
            raise ValueError(f"cell {cell} of module {kind} is left in {top}")
        if REFUSED_CELLS.match(kind) and kind not in STATE_CELLS:
            raise ValueError(f"cell {cell} of type {kind} is not handled")
        block = [rename(item) for item in block]
        if kind not in STATE_CELLS:
            kept += block
            continue

        width = int(next(item.split()[-1] for item in block if "parameter \\WIDTH " in item))
        at = next(i for i, item in enumerate(block) if item.startswith("    connect \\Q "))
        signal = block[at][len("    connect \\Q "):]
        if "$" in signal:
            raise ValueError(f"register {cell} drives no named signal ({signal})")
        port = port_name(signal)
        if port in seen:
            raise ValueError(f"two registers share the power-up input {port}")
        seen.add(port)
        number += 1
        held = f"\\power_up$held{number}"
        wires += [f"  attribute \\init {width}'" + "0" * width, f"  wire width {width} {held}",
                  f"  wire width {width} input {number} {port}"]
        block[at] = f"    connect \\Q {held}"
        kept += block
        cells += rtlil_cell("$mux", f"\\power_up$mux{number}", {"WIDTH": width},
                            {"A": held, "B": port, "S": "\\power_up$first", "Y": signal})

    # The first cycle holds reset and shows the power-up values.
    wires += ["  attribute \\init 1'1", "  wire \\power_up$first", "  wire \\power_up$later",
              f"  wire \\{reset}$in_reset"]
    cells += rtlil_cell("$dff", "\\power_up$first_reg", {"CLK_POLARITY": 1, "WIDTH": 1},
                        {"CLK": f"\\{clock}", "D": "1'0", "Q": "\\power_up$first"})
    cells += rtlil_cell("$not", "\\power_up$not", {"A_SIGNED": 0, "A_WIDTH": 1, "Y_WIDTH": 1},
                        {"A": "\\power_up$first", "Y": "\\power_up$later"})
    cells += rtlil_cell("$and", "\\power_up$and",
                        {"A_SIGNED": 0, "B_SIGNED": 0, "A_WIDTH": 1, "B_WIDTH": 1, "Y_WIDTH": 1},
                        {"A": f"\\{reset}", "B": "\\power_up$later", "Y": f"\\{reset}$in_reset"})
    if not seen:
        raise ValueError(f"{top} has no register")
    return "\n".join(lines[:start] + [f"module \\{name}"] + wires + kept + cells + lines[end:])


def run_logged(argv, cwd, log, timeout):
    with open(log, "w") as handle:
        try:
            return subprocess.run(argv, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None


def miter_side(rtl, top, parameters, folder, name, timeout):
    """AIGER of one side with its power-up inputs; returns an error or None."""
    folder.mkdir(parents=True, exist_ok=True)
    settings = "".join(f" -G {key}={value}" for key, value in parameters.items())
    (folder / "read.ys").write_text("\n".join([
        f"read_verilog -lib {rtl}/macros/*.v",
        f"read_slang -I {rtl} -y {rtl} --top {top}{settings} {rtl}/{top}.v",
        f"hierarchy -top {top}",
        "proc",
        "flatten",
        "memory -nomap",
        "memory_map",
        "opt_clean",
        "write_rtlil read.il",
    ]) + "\n")
    code = run_logged(["yosys", "-q", "read.ys"], folder, folder / "read.log", timeout)
    if code != 0:
        return f"{name}: reading failed (exit {code}), see {folder / 'read.log'}"

    # An empty selection would expose every wire, so the cut runs only where macros are.
    text = (folder / "read.il").read_text()
    used = [macro for macro in macro_names(rtl) if f"  cell \\{macro} " in text]
    if used:
        (folder / "cut.ys").write_text("\n".join([
            "read_rtlil read.il",
            f"hierarchy -top {top}",
            "expose -evert " + " ".join(f"t:{macro}" for macro in used),
            "write_rtlil cut.il",
        ]) + "\n")
        code = run_logged(["yosys", "-q", "cut.ys"], folder, folder / "cut.log", timeout)
        if code != 0:
            return f"{name}: cutting the macros failed (exit {code}), see {folder / 'cut.log'}"
        text = (folder / "cut.il").read_text()
    try:
        text = add_power_up(text, top, name)
    except ValueError as error:
        return f"{name}: {error}"
    (folder / "side.il").write_text(text)

    # Undefined initial bits belong to the held registers, whose first value is never seen.
    (folder / "lower.ys").write_text("\n".join([
        "read_rtlil side.il",
        f"hierarchy -top {name}",
        "opt_expr",
        "opt_clean",
        "wreduce",
        "peepopt",
        "opt -full",
        "wreduce",
        "opt_clean",
        "techmap",
        "opt -fast",
        "setundef -init -zero",
        "dffunmap",
        "formalff -clk2ff",
        "aigmap",
        "opt_clean",
        f"write_aiger -zinit -symbols -map {name}.map {name}.aig",
    ]) + "\n")
    code = run_logged(["yosys", "-q", "lower.ys"], folder, folder / "lower.log", timeout)
    if code != 0:
        return f"{name}: lowering failed (exit {code}), see {folder / 'lower.log'}"
    return None


def aiger_ports(path):
    """Input and output bits named in a map file of write_aiger."""
    ports = {"input": set(), "output": set()}
    for line in path.read_text().splitlines():
        words = line.split(None, 3)
        if len(words) == 4 and words[0] in ports:
            ports[words[0]].add((words[3], int(words[2])))
    return ports


def abc_race(work, commands, budget):
    """Run ABC scripts at once on the miter; the first one that decides wins."""
    processes = []
    for number, script in enumerate(commands):
        log = (work / f"abc{number}.log").open("w")
        processes.append((subprocess.Popen(["yosys-abc", "-c", script], cwd=work, stdout=log,
                                           stderr=subprocess.STDOUT), log,
                          work / f"abc{number}.log"))
    deadline = time.time() + budget
    verdict = None
    try:
        while verdict is None and time.time() < deadline:
            time.sleep(1)
            running = False
            for process, log, path in processes:
                if process.poll() is None:
                    running = True
                    continue
                text = path.read_text(errors="replace")
                frame = ASSERTED.search(text)
                if frame:
                    verdict = f"different (a difference in frame {frame.group(1)}, log {path})"
                elif PROVED.search(text):
                    verdict = "equivalent"
            if verdict is None and not running:
                break
    finally:
        for process, log, _ in processes:
            if process.poll() is None:
                process.kill()
            process.wait()
            log.close()
    return verdict or f"no answer within {budget} s (logs in {work})"


def prove_miter(original, mutant, top, work, parameters, threads, budget=MITER_BUDGET):
    """Prove two RTL trees alike for top from reset; returns (passed, detail)."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    started = time.time()
    sides = (("gold", original), ("gate", mutant))
    with ThreadPoolExecutor(max_workers=max(1, min(2, threads))) as pool:
        errors = list(pool.map(lambda side: miter_side(side[1], top, parameters, work / side[0],
                                                       side[0], budget), sides))
    errors = [error for error in errors if error]
    if errors:
        return False, "; ".join(errors)

    # ABC pairs the inputs and outputs of the two sides by name, so the names must agree.
    gold, gate = aiger_ports(work / "gold" / "gold.map"), aiger_ports(work / "gate" / "gate.map")
    for kind in ("input", "output"):
        if gold[kind] != gate[kind]:
            odd = sorted(gold[kind] ^ gate[kind])[:3]
            return False, f"the sides differ in their {kind}s ({', '.join(map(str, odd))})"

    code = run_logged(["yosys-abc", "-c", "miter gold/gold.aig gate/gate.aig; strash; lcorr; "
                       "write_aiger miter.aig"], work, work / "miter.log", budget)
    if code != 0 or not (work / "miter.aig").exists():
        return False, f"miter failed (exit {code}), see {work / 'miter.log'}"
    left = max(60, int(budget - (time.time() - started)))
    scripts = [f"read_aiger miter.aig; strash; pdr -t -T {left}"]
    if threads > 1:
        scripts.append(f"read_aiger miter.aig; strash; bmc3 -T {left}")
    verdict = abc_race(work, scripts, left + 30)
    detail = f"{verdict} after {time.time() - started:.0f} s"
    return verdict == "equivalent", f"miter: {detail}"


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
    if method not in METHODS:
        return False, f"unknown proof method '{method}'"
    repo = Path(os.path.realpath(repo))
    folder = Path(os.path.realpath(build)) / row["id"]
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
            passed, detail = equivalence.prove(repo / "rtl", mutant, top, work, parameters,
                                               threads)
        elif method == MITER:
            passed, detail = prove_miter(repo / "rtl", mutant, top, work, parameters, threads)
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
