#!/usr/bin/env python3
import argparse
import gzip
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

from equivalence import CELL_LIBS, EQ_TOOL, SYN_TOOL, library_dir

REPO = Path(__file__).resolve().parents[1]
RTL = REPO / "rtl"

# Cells of the layout that have no function, which the flow places for the rows and the wells
PHYSICAL_ONLY = re.compile(r"^(TAPCELL|TAPCELL_WITH_FILLER|FILLER|FILLERxp5|DECAPx\w+)_ASAP7_75t_\w+$")

VERDICTS = {0: "PASS", 1: "FAIL", 2: "NO ANSWER"}
CELL_NAME = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", re.MULTILINE)
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(?:#\s*\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$\[\]]*)\s*\(",
                      re.MULTILINE)
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1",
            "endmodule", "parameter", "localparam", "tri", "wand", "wor"}


class Failure(Exception):
    pass


def read_text(path):
    opener = gzip.open if str(path).endswith(".gz") else open
    with opener(path, "rt", errors="replace") as handle:
        return handle.read()


def liberty_cells(path):
    return set(CELL_NAME.findall(read_text(path)))


def netlist_cells(path, top):
    text = read_text(path)
    if not re.search(rf"^\s*module\s+{re.escape(top)}\b", text, re.MULTILINE):
        raise Failure(f"{path} holds no module {top}")
    return {match[0] for match in INSTANCE.findall(text)} - KEYWORDS


def link_or_copy(source, target):
    try:
        os.link(source, target)
    except OSError:
        shutil.copy2(source, target)


def run_logged(argv, cwd, log, timeout=None):
    """Runs argv in its own process group; returns the exit code, or None after the timeout."""
    with open(log, "w") as handle:
        process = subprocess.Popen(argv, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


# LIBRARIES
# The cells of tools.mk and the fakeram Liberty files come first. A cell of the layout that
# these lack is looked up in the platform's other libraries at the slow corner, since the flow
# may use them, and a cell without function is dropped from the check.


def libraries(netlist, top):
    folder = library_dir()
    cell_libs = [folder / name for name in CELL_LIBS]
    macro_libs = []
    boxes = []
    for model in sorted((RTL / "macros").glob("*.v")):
        lib = folder / f"{model.stem}.lib"
        if lib.exists():
            macro_libs.append(lib)
        else:
            boxes.append(model.stem)
    missing = [str(lib) for lib in cell_libs if not lib.exists()]
    if missing:
        raise Failure(f"missing Liberty files (set FLOW_HOME or ASAP7_LIB_DIR): {' '.join(missing)}")

    known = set()
    for lib in cell_libs + macro_libs:
        known |= liberty_cells(lib)
    wanted = netlist_cells(netlist, top) - known - set(boxes)
    ignored = sorted(name for name in wanted if PHYSICAL_ONLY.match(name))
    wanted -= set(ignored)
    extra_libs = []
    if wanted:
        for lib in sorted(folder.glob("*_SS_nldm_*.lib*")):
            if lib in cell_libs:
                continue
            found = liberty_cells(lib) & wanted
            if found:
                extra_libs.append(lib)
                wanted -= found
    if wanted:
        raise Failure(f"cells of the netlist without a Liberty file: {' '.join(sorted(wanted))}")
    return cell_libs + extra_libs, macro_libs, boxes, ignored


# REFERENCE
# The unit's RTL file with the rtl folder as a library, and the memory models as cells of
# their Liberty files, so that the macros are black boxes compared at their pins.


def write_reference(top, parameters, libs, boxes, work):
    argv = [SYN_TOOL, "ref", "--top", top]
    for lib in libs:
        argv += ["--lib", str(lib)]
    for box in boxes:
        argv += ["--blackbox", box]
    argv += [f"-G{parameter}" for parameter in parameters]
    argv += ["-o", "in/ref.v", "--findings", "ref.findings", "-I", str(RTL), "-y", str(RTL),
             str(RTL / f"{top}.v")]
    code = run_logged(argv, work, work / "ref.log")
    if code != 0:
        raise Failure(f"the reference could not be written (exit {code}), see {work / 'ref.log'}")
    kinds = {}
    for line in (work / "ref.findings").read_text().splitlines():
        kind = line.split(" ", 1)[0]
        kinds[kind] = kinds.get(kind, 0) + 1
    if "stop" in kinds:
        raise Failure(f"the reference stopped, see {work / 'ref.findings'}")
    return kinds


# JOB
# Synthesis drops registers that are constant from reset and joins equal ones, so registers
# cannot pair one to one. Mode replace is the mode that the synthesis tool documents for its
# netlists, and the only one in which its stages serve as hints (see README.rst).


def write_job(top, mode, libs, ignored, wall, threads, work):
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: {top}",
        f"verilog_design2_top: {top}",
        f"liberty_files: {quoted(libs)}",
    ]
    if ignored:
        lines.append(f"ignored_cells: {quoted(ignored)}")
    lines += [
        "coarse_cells: true",
        "golden_x: free",
        f"mode: {mode}",
        "clock: ['clk']",
        "reset: {rst_n: 0}",
        "reset_cycles: 1",
        "hints: ['in/stages']",
        f"budget_wall_s: {wall}",
        f"threads: {threads}",
        "report_json: report.json",
        "log_file: eqcheck.log",
    ]
    job = work / "job.yaml"
    job.write_text("\n".join(lines) + "\n")
    return job


def verdict_text(log):
    """The checker's verdict with its first reason, the first output that differs and the
    suspect cell, from its output."""
    verdict, where, suspect = "", "", ""
    for line in log.read_text(errors="replace").splitlines():
        match = re.search(r"Verdict: (\S+) \(exit \d+\)(?:: ([^;]*))?", line)
        if match:
            verdict = " ".join(part for part in match.groups() if part)
        match = re.search(r"Found difference for PO: (\S+)", line)
        if match and not where:
            where = f"first at {match.group(1)}"
        match = re.search(r"diagnosis: suspect: ([^,;]*)", line)
        if match and not suspect:
            suspect = f"suspect {match.group(1)}"
    return ", ".join(part[:200] for part in (verdict, where, suspect) if part)


def check(args, work):
    netlist = Path(args.netlist)
    stages = Path(args.stages)
    if not netlist.is_file():
        raise Failure(f"no netlist {netlist}")
    if not (stages / "hints.lec").is_file():
        raise Failure(f"no stages of synthesis in {stages} (hints.lec is missing)")
    if not (RTL / f"{args.top}.v").is_file():
        raise Failure(f"no RTL file {RTL / (args.top + '.v')}")

    libs, macro_libs, boxes, ignored = libraries(netlist, args.top)
    inputs = work / "in"
    inputs.mkdir()
    kinds = write_reference(args.top, args.params, libs + macro_libs, boxes, work)
    link_or_copy(netlist, inputs / "net.v")
    shutil.copytree(stages, inputs / "stages", copy_function=link_or_copy)
    job = write_job(args.top, args.mode, [str(lib) for lib in libs + macro_libs], ignored, args.wall,
                    args.threads, work)

    # The checker runs in the real folder, because it refuses a path through a symbolic link.
    code = run_logged([EQ_TOOL, "--config", job.name], work, work / "eqcheck.out",
                      timeout=args.wall + 600)
    text = verdict_text(work / "eqcheck.out")
    if code is None:
        return 2, f"stopped {args.wall + 600} s after its start, over the wall budget"
    if code in (0, 1, 2):
        note = f"mode {args.mode}, registers free" if code == 0 else f"{text}, see {work / 'eqcheck.log'}"
        extra = [f"{count} {kind}" for kind, count in sorted(kinds.items())
                 if kind in ("x", "z", "undriven", "latch", "full_case", "parallel_case")]
        if extra and code != 0:
            note += f" (reference findings: {', '.join(extra)})"
        return code, note
    return 1, f"the checker ended with exit {code}: {text or 'no verdict'}, see {work / 'eqcheck.out'}"


def main():
    parser = argparse.ArgumentParser(
        description="Prove a routed netlist of one unit equal to its RTL from reset.")
    parser.add_argument("--top", required=True)
    parser.add_argument("--params", nargs="*", default=[], help="NAME=VALUE, as many as needed")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", required=True, help="folder of the synthesis stages")
    parser.add_argument("--out", required=True)
    parser.add_argument("--wall", type=int, default=1800, help="wall budget in seconds")
    parser.add_argument("--threads", type=int, default=3)
    parser.add_argument("--mode", choices=("replace", "reset"), default="replace",
                        help="replace: the netlist from reset acts as the RTL from some power-up; "
                             "reset: both from reset, both ways")
    args = parser.parse_args()
    args.params = [word for item in args.params for word in item.split()]
    for parameter in args.params:
        if not re.fullmatch(r"\w+=\S+", parameter):
            parser.error(f"parameter {parameter!r} is not NAME=VALUE")

    work = Path(os.path.realpath(args.out))
    work.mkdir(parents=True, exist_ok=True)
    summary = work / "equiv.txt"
    summary.unlink(missing_ok=True)
    for name in ("in", "job.yaml", "ref.log", "ref.findings", "eqcheck.out", "eqcheck.log",
                 "report.json"):
        path = work / name
        if path.is_dir():
            shutil.rmtree(path)
        else:
            path.unlink(missing_ok=True)

    start = time.monotonic()
    try:
        code, note = check(args, work)
    except Failure as error:
        code, note = 1, str(error)
    except Exception as error:
        code, note = 1, f"{type(error).__name__}: {error}"
    seconds = round(time.monotonic() - start)
    peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1024 / 1024
    name = " ".join([args.top] + args.params)
    line = f"equivalence {name}: {VERDICTS[code]}, {note}, peak {peak:.1f} GiB ({seconds} s)"
    summary.write_text(line + "\n")
    print(line)
    return 0 if code == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
