#!/usr/bin/env python3

import argparse
import concurrent.futures
import dataclasses
import glob
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import tomllib
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
RUNNING_TEST = re.compile(r"running (\S+) \(\d+/\d+\)")
VERILATOR_FAILURE = re.compile(r"%(Error|Fatal)")


@dataclasses.dataclass
class Job:
    suite: str
    toplevel: str
    modules: list
    sources: list
    incdirs: list
    parameters: dict
    defines: dict
    random_init: list
    seed: int
    timeout: float
    build_dir: str
    log: str
    results: str
    env: dict


def load_simulator():
    sys.dont_write_bytecode = True
    spec = importlib.util.spec_from_file_location("simulator", ROOT / "tools" / "simulator.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def read_filelist(path):
    incdirs, sources = [], []
    for line in (ROOT / path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("+incdir+"):
            incdirs += [str(ROOT / d) for d in line[len("+incdir+"):].split("+") if d]
        else:
            sources.append(str(ROOT / line))
    return incdirs, sources


def suite_name(directory):
    try:
        return directory.relative_to(DV).as_posix()
    except ValueError:
        return directory.name


# suite.toml keys: toplevel, modules (Python test modules in the suite folder), filelist (default
# rtl/brq_base.f), sources (further HDL globs from the repository root), parameters, defines,
# random_init (modules that start from a random state), seed and timeout (seconds). A table
# [variants.NAME] overrides any of them for one more build of the same suite.
def load_suite(directory, args):
    if not (directory / "suite.toml").is_file():
        raise FileNotFoundError(f"{directory / 'suite.toml'} is missing")
    config = tomllib.loads((directory / "suite.toml").read_text())
    variants = config.pop("variants", None) or {"": {}}
    jobs = []
    for variant, overrides in variants.items():
        settings = {**config, **overrides}
        name = suite_name(directory) + (f"[{variant}]" if variant else "")
        incdirs, sources = read_filelist(settings.get("filelist", "rtl/brq_base.f"))
        for pattern in settings.get("sources", []):
            found = sorted(glob.glob(str(ROOT / pattern)))
            if not found:
                raise FileNotFoundError(f"{pattern} matches no file")
            sources += found
        missing = [s for s in sources if not os.path.isfile(s)]
        if missing:
            raise FileNotFoundError(f"missing sources: {' '.join(missing)}")
        build_dir = Path(args.build_dir).resolve() / args.sim / name.replace("/", "_")
        seed = args.seed if args.seed is not None else int(settings.get("seed", 1))
        env = {
            "COCOTB_TEST_MODULES": ",".join(settings["modules"]),
            "COCOTB_TOPLEVEL": settings["toplevel"],
            "COCOTB_RESULTS_FILE": str(build_dir / "results.xml"),
            "COCOTB_RANDOM_SEED": str(seed),
            "PYTHONPATH": os.pathsep.join(filter(None, [str(directory), str(DV), str(ROOT),
                                                        os.environ.get("PYTHONPATH")])),
        }
        if args.filter:
            env["COCOTB_TEST_FILTER"] = args.filter
        jobs.append(Job(
            suite=name, toplevel=settings["toplevel"],
            modules=settings["modules"], sources=sources, incdirs=incdirs,
            parameters=settings.get("parameters", {}), defines=settings.get("defines", {}),
            random_init=settings.get("random_init", []), seed=seed,
            timeout=float(settings.get("timeout", 600)), build_dir=str(build_dir),
            log=str(build_dir / "sim.log"), results=str(build_dir / "results.xml"), env=env))
    return jobs


def cocotb_config(*words):
    out = subprocess.run([sys.executable, "-m", "cocotb_tools.config", *words],
                         check=True, capture_output=True, text=True)
    return out.stdout.strip()


def run_verilator(job, coverage):
    libs = cocotb_config("--lib-dir")
    argv = ["verilator", "-cc", "--exe", "-Mdir", job.build_dir, "--top-module", job.toplevel,
            "--vpi", "--public-flat-rw", "--prefix", "Vtop", "-o", job.toplevel,
            "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
            "--assert", "--timescale", "1ns/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
    argv += ["--coverage-line", "--coverage-user"] if coverage else []
    argv += ["--x-initial", "unique"] if job.random_init else []
    argv += [f"-G{name}={value}" for name, value in job.parameters.items()]
    argv += [f"-D{name}={value}" for name, value in job.defines.items()]
    argv += [f"-I{d}" for d in job.incdirs]
    argv += [os.path.join(cocotb_config("--share"), "lib", "verilator", "verilator.cpp")]
    argv += job.sources
    plusargs = ["+verilator+error+limit+1000", f"+verilator+seed+{job.seed or 1}",
                f"+verilator+coverage+file+{job.build_dir}/coverage.dat"]
    plusargs += ["+verilator+rand+reset+2"] if job.random_init else []

    env = dict(os.environ, **job.env)
    env["PYGPI_PYTHON_BIN"] = sys.executable
    env["GPI_USERS"] = ";".join([cocotb_config("--libpython"),
                                 cocotb_config("--pygpi-entry-point")])
    env["COCOTB_TRUST_INERTIAL_WRITES"] = "1"
    steps = [argv, ["make", "-j", "2", "-C", job.build_dir, "-f", "Vtop.mk"],
             [os.path.join(job.build_dir, job.toplevel)] + plusargs]
    with open(job.log, "w") as log:
        for step in steps:
            try:
                proc = subprocess.run(step, cwd=job.build_dir, env=env, stdout=log,
                                      stderr=subprocess.STDOUT, timeout=job.timeout)
            except subprocess.TimeoutExpired:
                return None, True
            if proc.returncode != 0:
                break
    return proc.returncode, False


def run_job(job, args, simulator):
    """Run one build of a suite and return its outcomes as (test id, verdict, note)."""
    os.makedirs(job.build_dir, exist_ok=True)
    for stale in (job.results, job.log):
        if os.path.exists(stale):
            os.remove(stale)
    if args.sim == "verilator":
        code, timed_out = run_verilator(job, args.coverage)
    else:
        code, timed_out = simulator.run(job)

    lines = Path(job.log).read_text(errors="replace").splitlines() if os.path.exists(job.log) else []
    if args.sim == "verilator":
        reported = [(i, line) for i, line in enumerate(lines) if VERILATOR_FAILURE.search(line)]
    else:
        reported = simulator.failures(lines)

    outcomes = {}
    try:
        cases = list(ET.parse(job.results).getroot().iter("testcase"))
    except (OSError, ET.ParseError):
        cases = []
    for case in cases:
        test = f"{job.suite}::{case.get('classname')}.{case.get('name')}"
        failure = case.find("failure") if case.find("failure") is not None else case.find("error")
        if failure is not None:
            outcomes[test] = ["failed", (failure.get("message") or "").splitlines()[0:1]]
        elif case.find("skipped") is not None:
            outcomes[test] = ["skipped", []]
        else:
            outcomes[test] = ["passed", []]

    # Failures printed by the simulator belong to the test that was running when they appeared.
    current = None
    reported_at = dict(reported)
    for index, line in enumerate(lines):
        started = RUNNING_TEST.search(line)
        if started:
            current = f"{job.suite}::{started.group(1)}"
        if index in reported_at:
            key = current if current in outcomes else f"{job.suite}::(simulator)"
            entry = outcomes.setdefault(key, ["failed", []])
            entry[0] = "failed"
            entry[1].append(reported_at[index].strip())

    suite_key = f"{job.suite}::(simulator)"
    if timed_out:
        outcomes[suite_key] = ["failed", [f"timed out after {job.timeout:.0f} s"]]
    elif not os.path.exists(job.results):
        outcomes.setdefault(suite_key, ["failed", []])[1].append(f"no results file, exit code {code}")
    elif not cases and not args.filter:
        outcomes.setdefault(suite_key, ["failed", []])[1].append(f"no test in the results, exit code {code}")
    elif code != 0 and not any(v[0] == "failed" for v in outcomes.values()):
        outcomes[suite_key] = ["failed", [f"exit code {code}"]]
    return [(test, verdict, "; ".join(notes[:3]) + (f"; {len(notes) - 3} more" if len(notes) > 3 else ""))
            for test, (verdict, notes) in outcomes.items()]


def wildcard(pattern):
    """Only * and ? are wildcards, because test ids hold brackets."""
    return re.compile(re.escape(pattern).replace(r"\*", ".*").replace(r"\?", ".") + "$")


def read_known_failures(path):
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 1)
        if len(words) < 2:
            sys.exit(f"{path}:{number}: a known failure needs a reason")
        known[words[0]] = (wildcard(words[0]), words[1])
    return known


def main():
    parser = argparse.ArgumentParser(description="Run the cocotb suites and judge their results.")
    parser.add_argument("suites", nargs="*", type=Path,
                        help="suite folders (default: those listed in dv/suites.txt)")
    parser.add_argument("--sim", choices=["default", "verilator"], default="default",
                        help="the project simulator from tools/, or Verilator for coverage")
    parser.add_argument("--coverage", action="store_true", help="line coverage under Verilator")
    parser.add_argument("--seed", type=int, help="override every suite's seed")
    parser.add_argument("-k", "--filter", help="regular expression on test names")
    parser.add_argument("-j", "--jobs", type=int, default=1, help="builds run at once")
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "tests"))
    parser.add_argument("--known-failures", type=Path, default=DV / "known_failures.txt")
    parser.add_argument("--require-all", action="store_true",
                        help="a listed suite whose folder is absent fails")
    args = parser.parse_args()

    problems = []
    directories = [d.resolve() for d in args.suites]
    if not directories:
        for line in (DV / "suites.txt").read_text().splitlines():
            line = line.split("#")[0].strip()
            if not line:
                continue
            if (ROOT / line).is_dir():
                directories.append(ROOT / line)
            elif args.require_all:
                problems.append(f"{line}: listed but absent")
            else:
                print(f"absent: {line} (listed in dv/suites.txt, not run)")

    jobs = []
    for directory in directories:
        try:
            jobs += load_suite(directory, args)
        except (OSError, KeyError, ValueError, tomllib.TOMLDecodeError) as error:
            problems.append(f"{suite_name(directory)}: cannot run: {error}")

    simulator = load_simulator()
    if args.sim == "default" and shutil.which(simulator.NAME) is None:
        problems.append(f"the simulator ({simulator.NAME}) is not installed")
        jobs = []
    elif args.sim == "default":
        print(f"simulator: {simulator.version()}")
    known = read_known_failures(args.known_failures)

    counts = {"passed": 0, "failed": 0, "skipped": 0}
    expected = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_job, job, args, simulator): job for job in jobs}
        for future in concurrent.futures.as_completed(futures):
            job = futures[future]
            try:
                results = sorted(future.result())
            except Exception as error:  # a broken build must not hide the other suites
                results = [(f"{job.suite}::(runner)", "failed", repr(error))]
            for test, verdict, note in results:
                reason = next((r for pattern, r in known.values() if pattern.match(test)), None)
                if verdict == "failed" and reason:
                    expected.append(f"known failure: {test} ({reason})")
                    continue
                counts[verdict] += 1
                detail = f" ({note})" if note else ""
                if verdict == "passed" and reason:
                    detail = " (listed as a known failure: remove it from the list)"
                print(f"{verdict.upper():8} {test}{detail}")
            print(f"log: {job.log}")

    for line in expected + problems:
        print(line)
    total = sum(counts.values()) + len(expected)
    if total == 0 and not problems:
        problems.append("no test ran")
        print("no test ran")
    summary = f"{counts['passed']} passed, {counts['failed'] + len(problems)} failed"
    if counts["skipped"]:
        summary += f", {counts['skipped']} skipped"
    print(summary)
    return 1 if counts["failed"] or problems else 0


if __name__ == "__main__":
    sys.exit(main())
