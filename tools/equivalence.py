import os
import shutil
import subprocess
from pathlib import Path

SYN_TOOL = "gatesyn"
EQ_TOOL = "eqcheck"

# The synthesis library of tools.mk: ASAP7 RVT cells at the slow corner, and the fakeram
# Liberty files that stand for the memory macros.
CELL_LIBS = ["asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
             "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
             "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"]

EXIT_VERDICTS = {0: "equivalent", 1: "different", 2: "no answer"}


def library_dir():
    folder = os.environ.get("ASAP7_LIB_DIR")
    if folder:
        return Path(folder)
    return Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms/asap7/lib/NLDM"


def libraries(macro_dir):
    folder = library_dir()
    macros = [folder / f"{model.stem}.lib" for model in sorted(Path(macro_dir).glob("*.v"))]
    return [folder / name for name in CELL_LIBS] + macros


def version():
    lines = []
    for tool in (SYN_TOOL, EQ_TOOL):
        out = subprocess.run([tool, "--version"], capture_output=True, text=True)
        lines.append((out.stdout.strip() or out.stderr.strip()).splitlines()[-1])
    return "; ".join(lines)


def run_logged(argv, cwd, log, timeout):
    with open(log, "w") as handle:
        try:
            return subprocess.run(argv, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


# REFERENCE, NETLIST AND CHECK
# eqcheck takes RTL only as the golden, so each side is proved against one netlist of the
# mutant: the original RTL against it, then the mutant RTL against it. Together the two
# passes say that the original and the mutant act alike from reset.


def prepare(rtl, top, parameters, libs, folder, netlist, threads, timeout):
    """Reference of one RTL tree, and its netlist when asked; returns an error or None."""
    folder.mkdir(parents=True, exist_ok=True)
    sources = ["-I", str(rtl), "-y", str(rtl), str(rtl / f"{top}.v")]
    settings = [f"-G{name}={value}" for name, value in parameters.items()]
    lib_flags = [word for lib in libs for word in ("--lib", str(lib))]
    code = run_logged([SYN_TOOL, "ref", "--top", top, *lib_flags, *settings, "-o", "ref.v",
                       "--findings", "ref.findings", *sources], folder, folder / "ref.log", timeout)
    if code != 0:
        return f"reference of {folder.name} failed (exit {code}), see {folder / 'ref.log'}"
    if netlist:
        code = run_logged([SYN_TOOL, "--top", top, *lib_flags, *settings, "--same-polarity",
                           "--threads", str(threads), "--stages", "stages", "-o", "net.v",
                           *sources], folder, folder / "synth.log", timeout)
        if code != 0:
            return f"synthesis of {folder.name} failed (exit {code}), see {folder / 'synth.log'}"
    return None


def check(work, name, golden, top, libs, threads, budget):
    """One eqcheck run from reset; returns (verdict, log path)."""
    job = work / f"{name}.yaml"
    job.write_text("\n".join([
        "input_paths:",
        f"  - ['{golden}/ref.v', '{golden}/ref.v.boxes']",
        f"  - ['mutant/net.v', '{golden}/ref.v.boxes']",
        f"verilog_design1_top: {top}",
        f"verilog_design2_top: {top}",
        f"liberty_files: {quoted(libs)}",
        "coarse_cells: true",
        "mode: reset",
        "clock: ['clk']",
        "reset: {rst_n: 0}",
        "reset_cycles: 1",
        "golden_x: free",
        "unset_registers: chosen_after_reset",
        "hints: ['mutant/stages']",
        f"budget_wall_s: {budget}",
        f"threads: {threads}",
        f"report_json: {name}.json",
    ]) + "\n")
    log = work / f"{name}.log"
    code = run_logged([EQ_TOOL, "--config", job.name], work, log, budget + 600)
    return EXIT_VERDICTS.get(code, f"error (exit {code})"), log


def prove(original, mutant, top, work, parameters=None, threads=2, budget=1800):
    """Prove two RTL trees alike for top from reset; returns (passed, detail).

    original and mutant are rtl folders. Every file goes to work, which must be a real path,
    because the checker refuses links and inputs in its own folder.
    """
    work = Path(os.path.realpath(work))
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    parameters = parameters or {}
    libs = libraries(Path(original) / "macros")
    missing = [str(lib) for lib in libs if not lib.exists()]
    if missing:
        return False, f"missing Liberty files: {' '.join(missing[:3])}"

    for side, rtl, netlist in (("original", original, False), ("mutant", mutant, True)):
        error = prepare(Path(rtl), top, parameters, libs, work / side, netlist, threads, budget)
        if error:
            return False, error

    details = []
    for name, golden in (("original_to_netlist", "original"), ("mutant_to_netlist", "mutant")):
        verdict, log = check(work, name, golden, top, libs, threads, budget)
        details.append(f"{golden}: {verdict}")
        if verdict != "equivalent":
            return False, f"{', '.join(details)} (log {log})"
    return True, ", ".join(details)
