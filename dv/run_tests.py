#!/usr/bin/env python3

import argparse
import ast
import dataclasses
import heapq
import glob
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import threading
import time
import tomllib
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
RUNNING_TEST = re.compile(r"running (\S+) \(\d+/\d+\)")
VERILATOR_FAILURE = re.compile(r"%(Error|Fatal)")
UNKNOWN_COST = 3600.0  # a build without a recorded cost starts among the first
COMPILE_COST = 5.0     # CPU seconds to build the top before its first test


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
    netlist: bool
    seed: int
    timeout: float
    build_dir: str
    log: str
    results: str
    env: dict
    cost: float
    share: float
    filtered: bool
    cpu_seconds: float = 0.0
    wall_seconds: float = 0.0
    peak_kib: int = 0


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


# STATIC TEST LISTS
# A variant is built only when the filter can select one of its tests. The names are read off
# the test modules as cocotb forms them (module.function, /name=value per parameter). A module
# that makes tests in any other way gives no list, and its variants are always built, as are
# those with a parameter whose values are not literals (written as /*).
UNSURE = "/*"


FUNCTIONS = (ast.FunctionDef, ast.AsyncFunctionDef)


# Decorators that mark a test without renaming it or making more
MARKS = ("cocotb.skipif(", "cocotb.xfail(")


def constants(tree):
    """Module-level names bound to literals; a dict with literal keys gives its keys."""
    found = {}
    for node in tree.body:
        if not (isinstance(node, ast.Assign) and len(node.targets) == 1
                and isinstance(node.targets[0], ast.Name)):
            continue
        name = node.targets[0].id
        try:
            found[name] = ast.literal_eval(node.value)
            continue
        except (ValueError, SyntaxError):
            pass
        if isinstance(node.value, ast.Dict) and None not in node.value.keys:
            try:
                found[name] = [ast.literal_eval(key) for key in node.value.keys]
            except (ValueError, SyntaxError):
                pass
        elif isinstance(node.value, ast.Call) and ast.unparse(node.value).startswith(MARKS):
            found[name] = MARKS
    return found


def parameter_values(node, known):
    """Values of a parametrize keyword: a literal, a module constant, or sorted, list or
    tuple of one. Raises ValueError for anything else."""
    try:
        return ast.literal_eval(node)
    except (ValueError, SyntaxError):
        pass
    if isinstance(node, ast.Name) and node.id in known and known[node.id] is not MARKS:
        return known[node.id]
    wrappers = {"sorted": sorted, "list": list, "tuple": tuple}
    if (isinstance(node, ast.Call) and isinstance(node.func, ast.Name)
            and node.func.id in wrappers and len(node.args) == 1 and not node.keywords):
        return wrappers[node.func.id](parameter_values(node.args[0], known))
    raise ValueError(ast.unparse(node))


def parameter_names(decorator, known=None):
    """The /name=value suffixes of a cocotb.parametrize decorator, or None."""
    if decorator.args:
        return None
    suffixes = [""]
    for keyword in decorator.keywords:
        try:
            values = parameter_values(keyword.value, known or {})
        except ValueError:
            return [UNSURE]
        texts = []
        for value in values:
            if isinstance(value, str) and len(value) <= 10 and value.isidentifier():
                texts.append(value)
            elif isinstance(value, (bool, int, float, type(None))):
                texts.append(repr(value))
            else:
                texts = [str(i) for i in range(len(values))]
                break
        suffixes = [f"{s}/{keyword.arg}={t}" for s in suffixes for t in texts]
    return suffixes


def module_tests(directory, module, seen=None):
    """Full names of the tests that cocotb finds in a module, or None when unsure."""
    seen = seen if seen is not None else set()
    path = directory / f"{module}.py"
    if module in seen or not path.is_file():
        return []
    seen.add(module)
    try:
        tree = ast.parse(path.read_text())
    except (OSError, SyntaxError):
        return None
    text = ast.unparse(tree)
    decorators = [ast.unparse(d) for node in tree.body if isinstance(node, FUNCTIONS)
                  for d in node.decorator_list]
    if "TestFactory" in text or text.count("cocotb.test") > sum(
            d.startswith("cocotb.test") for d in decorators):
        return None
    known = constants(tree)
    names = []
    for node in tree.body:
        if isinstance(node, ast.ImportFrom) and (directory / f"{node.module}.py").is_file():
            imported = module_tests(directory, node.module, seen)
            if imported is None:
                return None
            wanted = {alias.name for alias in node.names}
            if "*" in wanted:
                return None
            names += [name for name in imported
                      if name.partition(".")[2].split("/")[0] in wanted]
        if not isinstance(node, FUNCTIONS) or not node.decorator_list:
            continue
        texts = [ast.unparse(d) for d in node.decorator_list]
        if not any(t == "cocotb.test" or t.startswith("cocotb.test(") for t in texts):
            if any("test" in t or "parametrize" in t for t in texts):
                return None
            continue
        suffixes = [""]
        for decorator, text in zip(node.decorator_list, texts):
            if text.startswith("cocotb.parametrize(") and suffixes == [""]:
                suffixes = parameter_names(decorator, known)
                if suffixes is None:
                    return None
            elif text.startswith(MARKS) or known.get(text) is MARKS:
                continue
            elif text != "cocotb.test" and not text.startswith("cocotb.test("):
                return None
            elif isinstance(decorator, ast.Call) and any(k.arg == "name" for k in decorator.keywords):
                return None
        names += [f"{module}.{node.name}{suffix}" for suffix in suffixes]
    return names


def both(first, second):
    """A filter that selects what both filters select (cocotb searches the full test name)."""
    if not first or not second:
        return first or second
    return f"^(?=.*?(?:{first}))(?=.*?(?:{second}))"


def exactly(names):
    return "(?:" + "|".join(re.escape(n) for n in names) + ")(?:/|$)"


# SUITES
# suite.toml keys: toplevel, modules (Python test modules in the suite folder), filelist (default
# rtl/brq_base.f, none when empty), sources (further HDL globs from the repository root, with
# $NAME taken from the environment), parameters, defines, random_init (modules that start from a
# random state), netlist (true for a synthesized netlist with cell models), seed, timeout
# (seconds) and cost (CPU seconds of the last run, for the order of the builds). A table
# [variants.NAME] overrides any of them for one more build of the same suite. A variant may also
# name tests as module.function to run only those. The variants of the same modules that name
# none run the rest, so a new or renamed test always runs somewhere, and such a variant must
# exist. A suite folder given as FOLDER[NAME] runs its variant NAME alone.
def load_suite(directory, args, only=None):
    if not (directory / "suite.toml").is_file():
        raise FileNotFoundError(f"{directory / 'suite.toml'} is missing")
    config = tomllib.loads((directory / "suite.toml").read_text())
    variants = config.pop("variants", None) or {"": {}}
    if only is not None and only not in variants:
        raise ValueError(f"no variant {only} in {directory / 'suite.toml'}")
    claimed = {}
    for variant, overrides in variants.items():
        settings = {**config, **overrides}
        for test in settings.get("tests", []):
            module = test.partition(".")[0]
            if module not in settings["modules"]:
                raise ValueError(f"variant {variant}: {test} is not in its modules")
            claimed.setdefault(module, []).append(test)
    rest = {m for v in variants.values() if not {**config, **v}.get("tests")
            for m in {**config, **v}["modules"]}
    orphans = sorted(set(claimed) - rest)
    if orphans:
        raise ValueError(f"no variant runs the other tests of {' '.join(orphans)}")

    jobs = []
    for variant, overrides in variants.items():
        if only is not None and variant != only:
            continue
        settings = {**config, **overrides}
        name = suite_name(directory) + (f"[{variant}]" if variant else "")
        listed = []
        for module in settings["modules"]:
            tests = module_tests(directory, module)
            listed = None if tests is None or listed is None else listed + tests
        if settings.get("tests"):
            own = exactly(settings["tests"])
        else:
            others = [t for m in settings["modules"] for t in claimed.get(m, [])]
            own = f"^(?!{exactly(others)})" if others else None
        test_filter = both(own, args.filter)
        share = 1.0
        if listed and test_filter:
            pattern = re.compile(test_filter)
            share = sum(1 for n in listed if pattern.search(n.removesuffix(UNSURE))) / len(listed)
            unsure = [n.removesuffix(UNSURE) + "/" for n in listed if n.endswith(UNSURE)]
            if not share and not any(own is None or re.search(own, n) for n in unsure):
                continue

        filelist = settings.get("filelist", "rtl/brq_base.f")
        incdirs, sources = read_filelist(filelist) if filelist else ([], [])
        for pattern in settings.get("sources", []):
            found = sorted(glob.glob(str(ROOT / os.path.expandvars(pattern))))
            if not found:
                raise FileNotFoundError(f"{os.path.expandvars(pattern)} matches no file")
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
        if test_filter:
            env["COCOTB_TEST_FILTER"] = test_filter
        jobs.append(Job(
            suite=name, toplevel=settings["toplevel"],
            modules=settings["modules"], sources=sources, incdirs=incdirs,
            parameters=settings.get("parameters", {}), defines=settings.get("defines", {}),
            random_init=settings.get("random_init", []),
            netlist=bool(settings.get("netlist", False)), seed=seed,
            timeout=float(settings.get("timeout", 600)), build_dir=str(build_dir),
            log=str(build_dir / "sim.log"), results=str(build_dir / "results.xml"), env=env,
            cost=float(settings.get("cost", UNKNOWN_COST)), share=share,
            filtered=bool(args.filter)))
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


@dataclasses.dataclass
class Outcome:
    verdict: str
    message: str = ""                                       # of the test's own failure
    printed: list = dataclasses.field(default_factory=list)  # by the simulator

    def note(self):
        notes = self.message.splitlines()[0:1] + self.printed
        return "; ".join(notes[:3]) + (f"; {len(notes) - 3} more" if len(notes) > 3 else "")


def run_job(job, args, simulator):
    """Run one build of a suite and return its outcomes as (test id, Outcome), sorted."""
    os.makedirs(job.build_dir, exist_ok=True)
    for stale in (job.results, job.log):
        if os.path.exists(stale):
            os.remove(stale)
    started = time.monotonic()
    if args.sim == "verilator":
        code, timed_out = run_verilator(job, args.coverage)
    else:
        code, timed_out = simulator.run(job)
    job.wall_seconds = time.monotonic() - started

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
        failure = case.find("failure")
        failure = case.find("error") if failure is None else failure
        if failure is not None:
            outcomes[test] = Outcome("failed", failure.get("message") or "")
        elif case.find("skipped") is not None:
            outcomes[test] = Outcome("skipped")
        else:
            outcomes[test] = Outcome("passed")

    # Failures printed by the simulator belong to the test that was running when they appeared.
    current = None
    reported_at = dict(reported)
    for index, line in enumerate(lines):
        started = RUNNING_TEST.search(line)
        if started:
            current = f"{job.suite}::{started.group(1)}"
        if index in reported_at:
            key = current if current in outcomes else f"{job.suite}::(simulator)"
            outcome = outcomes.setdefault(key, Outcome("failed"))
            outcome.verdict = "failed"
            outcome.printed.append(reported_at[index].strip())

    suite_key = f"{job.suite}::(simulator)"
    if timed_out:
        outcomes[suite_key] = Outcome("failed", f"timed out after {job.timeout:.0f} s")
    elif not os.path.exists(job.results):
        outcomes.setdefault(suite_key, Outcome("failed")).printed.append(
            f"no results file, exit code {code}")
    elif not cases and not job.filtered:
        outcomes.setdefault(suite_key, Outcome("failed")).printed.append(
            f"no test in the results, exit code {code}")
    elif code != 0 and not any(o.verdict == "failed" for o in outcomes.values()):
        outcomes[suite_key] = Outcome("failed", f"exit code {code}")
    return sorted(outcomes.items())


def wildcard(pattern):
    """Only * and ? are wildcards, because test ids hold brackets."""
    return re.compile(re.escape(pattern).replace(r"\*", ".*").replace(r"\?", ".") + "$")


# KNOWN FAILURES
# One entry per line with four fields separated by " | ": the test id (* and ? are
# wildcards), a regular expression that every line of the test's failure message must match,
# the bound on the figure that the expression's first group captures (as <= 1.5 or >= 2.5, or
# - for none) and the reason. A formal proof is listed as formal::NAME and its reason, which
# the Makefile reads and this runner skips.
BOUND = re.compile(r"^(<=|>=)\s*(-?[0-9.]+)$")
PSEUDO_TESTS = ("::(simulator)", "::(runner)")


@dataclasses.dataclass
class KnownFailure:
    test: str
    pattern: re.Pattern
    bound: tuple            # (operator, value) or None
    reason: str

    def covers(self, test):
        return not test.endswith(PSEUDO_TESTS) and wildcard(self.test).match(test) is not None

    def mismatch(self, message, printed=()):
        """Why a failure is not the listed one, or None when it is."""
        if printed:
            return f"the simulator reported {printed[0]}"
        lines = [line for line in message.splitlines() if line.strip()]
        if not lines:
            return "no failure message"
        figures = []
        for line in lines:
            found = self.pattern.search(line)
            if not found:
                return f"'{line.strip()}' is not the listed failure"
            if self.bound:
                try:
                    figures.append(float(found.group(1)))
                except (IndexError, TypeError, ValueError):
                    return f"no figure in '{line.strip()}'"
        if self.bound:
            operator, limit = self.bound
            for figure in figures:
                if (figure > limit) if operator == "<=" else (figure < limit):
                    return f"figure {figure:g} beyond the listed bound {operator} {limit:g}"
        return None


def read_known_failures(path):
    known = []
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("formal::"):
            if len(line.split(None, 1)) < 2:
                sys.exit(f"{path}:{number}: a known failure needs a reason")
            continue
        fields = [field.strip() for field in line.split(" | ", 3)]
        if len(fields) < 4 or not all(fields):
            sys.exit(f"{path}:{number}: a known failure needs a test, a pattern, a bound and a "
                     "reason, separated by ' | '")
        test, pattern, bound, reason = fields
        try:
            compiled = re.compile(pattern)
        except re.error as error:
            sys.exit(f"{path}:{number}: bad pattern: {error}")
        limit = None
        if bound != "-":
            found = BOUND.match(bound)
            if not found:
                sys.exit(f"{path}:{number}: the bound must read <= NUMBER, >= NUMBER or -")
            if compiled.groups < 1:
                sys.exit(f"{path}:{number}: a bound needs a group in the pattern")
            limit = (found.group(1), float(found.group(2)))
        known.append(KnownFailure(test, compiled, limit, reason))
    return known


def known_entry(known, test):
    return next((entry for entry in known if entry.covers(test)), None)


# POOL


class Pool:
    """Runs tasks on a number of workers, the costliest ready task first.

    A task may add tasks while it runs. An exception that a task lets out is kept in errors,
    so that it fails the run.
    """

    def __init__(self, workers):
        self.workers = max(1, workers)
        self.ready = []
        self.running = 0
        self.added = 0
        self.errors = []
        self.changed = threading.Condition()

    def submit(self, cost, function, *arguments):
        with self.changed:
            heapq.heappush(self.ready, (-cost, self.added, function, arguments))
            self.added += 1
            self.changed.notify()

    def work(self):
        while True:
            with self.changed:
                while not self.ready and self.running:
                    self.changed.wait()
                if not self.ready:
                    return
                _, _, function, arguments = heapq.heappop(self.ready)
                self.running += 1
            try:
                function(*arguments)
            except Exception as error:
                self.errors.append(f"{function.__qualname__}: {error!r}")
            finally:
                with self.changed:
                    self.running -= 1
                    self.changed.notify_all()

    def run(self):
        workers = [threading.Thread(target=self.work) for _ in range(self.workers)]
        for worker in workers:
            worker.start()
        for worker in workers:
            worker.join()


class Report:
    """Counts and prints the outcomes of the builds and the other tasks as they end."""

    def __init__(self, known):
        self.known = known
        self.counts = {"passed": 0, "failed": 0, "skipped": 0}
        self.expected = []
        self.problems = []
        self.lock = threading.Lock()

    def build(self, job, args, simulator):
        try:
            results = run_job(job, args, simulator)
        except Exception as error:  # a broken build must not hide the other suites
            results = [(f"{job.suite}::(runner)", Outcome("failed", repr(error)))]
        with self.lock:
            for test, outcome in results:
                entry = known_entry(self.known, test)
                verdict, detail = outcome.verdict, outcome.note()
                if entry and verdict == "failed":
                    problem = entry.mismatch(outcome.message, outcome.printed)
                    if problem is None:
                        self.expected.append(f"known failure: {test} ({entry.reason})")
                        continue
                    detail = f"listed as a known failure, but {problem}"
                elif entry and verdict == "passed":
                    verdict, detail = "failed", "listed as a known failure: remove it from the list"
                self.counts[verdict] += 1
                print(f"{verdict.upper():8} {test}" + (f" ({detail})" if detail else ""))
            cpu = getattr(job, "cpu_seconds", 0.0)
            peak = f", peak {job.peak_kib / 1024:.0f} MiB" if job.peak_kib else ""
            print(f"log: {job.log} (CPU {cpu:.0f} s, wall {job.wall_seconds:.0f} s{peak})",
                  flush=True)

    def make(self, words, log):
        started = time.monotonic()
        with open(log, "w") as output:
            code = subprocess.run(["make", "-k", *words], cwd=ROOT, stdout=output,
                                  stderr=subprocess.STDOUT).returncode
        with self.lock:
            print(f"make {' '.join(words)} (exit {code}, wall {time.monotonic() - started:.0f} s)")
            print(Path(log).read_text(errors="replace"), end="", flush=True)
            if code:
                self.problems.append(f"make {' '.join(words)} failed with exit code {code}")

    def mutants(self, mutants):
        code = mutants.finish()
        if code:
            self.problems.append("make mutants: some rows failed, see above")


def load_mutants(args):
    sys.dont_write_bytecode = True
    sys.path.insert(0, str(DV / "mutants"))
    import run as mutant_runner
    options = argparse.Namespace(
        ids=[], repo=ROOT, table=mutant_runner.TABLE, tests=mutant_runner.TESTS,
        build=Path(args.mutant_build), timeout=None, jobs=args.jobs, baseline=True,
        results=mutant_runner.RESULTS, proof_threads=None, full=False)
    return mutant_runner.plan(options)


def main():
    parser = argparse.ArgumentParser(description="Run the cocotb suites and judge their results.")
    parser.add_argument("suites", nargs="*",
                        help="suite folders, FOLDER[NAME] for one variant (default: those "
                             "listed in dv/suites.txt)")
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
    parser.add_argument("--make", nargs=2, action="append", default=[],
                        metavar=("SECONDS", "TARGET"),
                        help="also run make TARGET (words split at spaces) in the same pool, "
                             "ordered as a task of that many CPU seconds")
    parser.add_argument("--mutants", action="store_true",
                        help="also run make mutants in the same pool, judged by its results file")
    parser.add_argument("--mutant-build", default=str(ROOT / "build" / "mutants"))
    args = parser.parse_args()

    problems = []
    directories = []
    for text in args.suites:
        folder, variant = re.fullmatch(r"(.+?)(?:\[(\w+)\])?", text).groups()
        directories.append((Path(folder).resolve(), variant))
    if not directories:
        for line in (DV / "suites.txt").read_text().splitlines():
            line = line.split("#")[0].strip()
            if not line:
                continue
            if (ROOT / line).is_dir():
                directories.append((ROOT / line, None))
            elif args.require_all:
                problems.append(f"{line}: listed but absent")
            else:
                print(f"absent: {line} (listed in dv/suites.txt, not run)")

    jobs = []
    for directory, variant in directories:
        try:
            jobs += load_suite(directory, args, variant)
        except (OSError, KeyError, ValueError, tomllib.TOMLDecodeError) as error:
            problems.append(f"{suite_name(directory)}: cannot run: {error}")

    if args.sim == "verilator" and any(job.netlist for job in jobs):
        problems.append("netlist builds run on the project simulator only")
        jobs = [job for job in jobs if not job.netlist]

    simulator = load_simulator()
    if args.sim == "default" and shutil.which(simulator.NAME) is None:
        problems.append(f"the simulator ({simulator.NAME}) is not installed")
        jobs = []
    elif args.sim == "default":
        print(f"simulator: {simulator.version()}", flush=True)

    report = Report(read_known_failures(args.known_failures))
    pool = Pool(args.jobs)
    for job in jobs:
        pool.submit(job.cost, report.build, job, args, simulator)
    logs = Path(args.build_dir).resolve()
    logs.mkdir(parents=True, exist_ok=True)
    for seconds, target in args.make:
        words = target.split()
        log = logs / ("make-" + re.sub(r"\W+", "_", target).strip("_") + ".log")
        pool.submit(float(seconds), report.make, words, str(log))
    mutants = load_mutants(args) if args.mutants else None
    if mutants:
        mutants.schedule(pool)
    pool.run()
    if mutants:
        report.mutants(mutants)

    counts = report.counts
    problems += report.problems + pool.errors
    for line in report.expected + problems:
        print(line)
    total = sum(counts.values()) + len(report.expected)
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
