#!/usr/bin/env python3
import argparse
import csv
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import prove

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
sys.path.insert(0, str(REPO / "dv"))
import run_tests  # noqa: E402

TABLE = HERE / "mutants.tsv"
TESTS = HERE / "tests.json"
RESULTS = HERE / "results.tsv"
MAX_WAIVED = 2

COPY_IGNORED = shutil.ignore_patterns(".git", "build", "sim_build", "__pycache__", "*.vcd",
                                      "*.fst", "results*.xml")

KILLED = "killed"
SURVIVED = "survived"
BUILD_ERROR = "build error"
TIME_OUT = "time-out"
LINE_GONE = "line gone"
EQUIVALENT = "equivalent"
WAIVED = "waived"
BROKEN = "fails unchanged"
PASSED = "passed"
FAILED = "failed"
PROOF_ONLY = "not run"  # a row recorded as equivalent is judged by its proof alone

GATE = 1e6  # recorded cases run alone on the unchanged RTL ahead of everything

# CPU seconds of one proof by each method, for the order only
PROOF_COSTS = {prove.CHECKER: 30.0, prove.EQY: 120.0, prove.MITER: 600.0}


def load_table(path):
    with path.open(newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


# APPLY


def prepare_copy(source, target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(source, target, ignore=COPY_IGNORED)


def apply_mutant(copy, row):
    """Replace the drawn line in the copy; False when the line no longer holds the old text."""
    path = copy / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return True


# RUN


RUNNER_LINE = re.compile(r"^(PASSED|FAILED|SKIPPED)\s+(\S+)(.*)$")


def run_test(folder, copy, command, timeout, log):
    """Run the test in the copy and judge it from what ran, never from the exit code alone.

    A failed test case is a fail. A run that builds nothing, runs no test case or
    times out is reported as such, so it never counts as a kill.
    """
    environment = dict(os.environ, COCOTB_RESULTS_FILE=str(folder / "results.xml"))
    started = time.time()
    with log.open("w") as output:
        process = subprocess.Popen(command, cwd=copy, env=environment, stdout=output,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return TIME_OUT, f"no result after {timeout:.0f} s"
    verdict = read_runner_output(log.read_text(errors="replace"))
    return verdict or read_results(folder, started)


def read_runner_output(text):
    """Verdict from the project runner's lines, or None when it printed none.

    The runner adds failures that the simulator reports (assertions) to the test
    that was running. A failure of the run itself is filed under (simulator).
    """
    passed, failed, broken = [], [], []
    for line in text.splitlines():
        match = RUNNER_LINE.match(line)
        if not match:
            continue
        state, test, note = match.groups()
        if state == "FAILED" and test.endswith("::(simulator)"):
            broken.append(note.strip(" ()"))
        elif state == "FAILED":
            failed.append(test)
        elif state == "PASSED":
            passed.append(test)
    if failed:
        return FAILED, f"{len(failed)} of {len(failed) + len(passed)} test cases failed: {failed[0]}"
    if broken:
        timed_out = any("timed out" in note for note in broken)
        return (TIME_OUT if timed_out else BUILD_ERROR), broken[0]
    if passed:
        return PASSED, f"{len(passed)} test cases passed"
    return None


def read_results(folder, started):
    """Verdict from cocotb results files written under the folder during the run."""
    candidates = [path for path in folder.rglob("results*.xml") if path.stat().st_mtime >= started]
    if not candidates:
        return BUILD_ERROR, "no results file"
    cases = failures = 0
    for path in candidates:
        try:
            root = ElementTree.parse(path).getroot()
        except ElementTree.ParseError as error:
            return BUILD_ERROR, f"unreadable results: {error}"
        for case in root.iter("testcase"):
            if case.find("skipped") is not None:
                continue
            cases += 1
            if case.find("failure") is not None or case.find("error") is not None:
                failures += 1
    if cases == 0:
        return BUILD_ERROR, "no test case ran"
    if failures:
        return FAILED, f"{failures} of {cases} test cases failed"
    return PASSED, f"{cases} test cases passed"


def command_for(tests, test, folder):
    """Runner command for a test named as suite folder::filter on test names."""
    suite, _, pattern = test.partition("::")
    fields = dict(python=sys.executable, suite=suite, filter=pattern or ".",
                  build=folder / "tests")
    return [part.format(**fields) for part in tests["runner"]]


def evidence_test(row, result):
    """The recorded failing case of a killed row as suite folder::filter, or None.

    Evidence reads as suite[variant]::module.case. The filter matches that case alone, in
    every variant of the suite that has it.
    """
    if not result or result["verdict"] != KILLED or result["method"] != "test":
        return None
    suite, _, case = result["evidence"].strip().partition("::")
    suite = suite.split("[")[0]
    if not suite or not case or row["test"].partition("::")[0] != f"dv/{suite}":
        return None
    return f"dv/{suite}::^{re.escape(case)}$"


def run_one(row, tests, repo, build, timeout, evidence=None):
    """Verdict of one row: its recorded case alone first, then its full test unless killed.

    The third value tells whether the full test failed, which counts as a kill only once
    the same test has passed on the unchanged RTL.
    """
    folder = build / row["id"]
    copy = folder / "repo"
    prepare_copy(repo, copy)
    if not apply_mutant(copy, row):
        return LINE_GONE, f"{row['file']}:{row['line']} no longer reads as drawn", False
    note = ""
    if evidence:
        alone = folder / "evidence"
        alone.mkdir(parents=True, exist_ok=True)
        outcome, detail = run_test(alone, copy, command_for(tests, evidence, alone), timeout,
                                   alone / "run.log")
        if outcome == FAILED:
            return KILLED, f"{detail} (recorded case alone)", False
        note = f" (recorded case alone: {outcome}, {detail})"
    outcome, detail = run_test(folder, copy, command_for(tests, row["test"], folder), timeout,
                               folder / "run.log")
    verdict = {FAILED: KILLED, PASSED: SURVIVED}.get(outcome, outcome)
    return verdict, detail + note, outcome == FAILED


def run_baseline(test, tests, repo, build, timeout):
    folder = build / "baseline" / re.sub(r"\W+", "_", test).strip("_")
    copy = folder / "repo"
    prepare_copy(repo, copy)
    return run_test(folder, copy, command_for(tests, test, folder), timeout, folder / "run.log")


def estimate(test):
    """CPU seconds of a test named as suite folder::filter, from the recorded suite costs."""
    suite, _, pattern = test.partition("::")
    options = argparse.Namespace(filter=pattern or None, build_dir=str(REPO / "build"),
                                 sim="default", seed=None)
    try:
        jobs = run_tests.load_suite(REPO / suite, options)
    except (OSError, KeyError, ValueError):
        return run_tests.UNKNOWN_COST
    return sum(run_tests.COMPILE_COST + job.share * max(0.0, job.cost - run_tests.COMPILE_COST)
               for job in jobs)


# SCHEDULE
# The rows, the unchanged-tree runs and the proofs are tasks of one pool, which make ci shares
# with the test builds. A row recorded as killed waits for its recorded case to pass alone on the
# unchanged RTL. The unchanged run of a full test is made only when a row's full test fails. A row
# recorded as equivalent runs its proof and no test, because a proof that passes means that no
# test can kill the mutant. With --full it runs its test before the proof as well.


class Mutants:
    def __init__(self, args, tests, rows, timeout, evidence):
        self.args = args
        self.tests = tests
        self.rows = rows
        self.timeout = timeout
        self.evidence = evidence
        self.recorded = {}
        if args.results is not None and args.results.exists():
            self.recorded = {r["id"]: r for r in load_table(args.results)}
        self.verdicts = {}
        self.proofs = {}
        self.baselines = {}
        self.lock = threading.Lock()
        self.equivalence = None

    def proof_only(self, row):
        result = self.recorded.get(row["id"])
        return (self.args.results is not None and not self.args.full and result is not None
                and result["verdict"] == EQUIVALENT)

    def schedule(self, pool):
        waiting = {}
        for row in self.rows:
            test = self.evidence.get(row["id"]) if self.args.baseline else None
            if self.proof_only(row):
                result = self.recorded[row["id"]]
                pool.submit(PROOF_COSTS.get(result["method"], 600.0), self.prove, row, result)
            elif test:
                waiting.setdefault(test, []).append(row)
            else:
                pool.submit(estimate(row["test"]), self.judge, pool, row)
        for test, rows in sorted(waiting.items()):
            pool.submit(GATE + estimate(test), self.gate, pool, test, rows)

    def baseline(self, test):
        """Outcome of a test on the unchanged RTL, run once however many rows ask."""
        with self.lock:
            entry = self.baselines.setdefault(test, {"lock": threading.Lock()})
        with entry["lock"]:
            if "outcome" not in entry:
                entry["outcome"] = run_baseline(test, self.tests, self.args.repo, self.args.build,
                                                self.timeout)
                print(f"baseline\t{test}\t{entry['outcome'][0]}\t{entry['outcome'][1]}",
                      flush=True)
        return entry["outcome"]

    def gate(self, pool, test, rows):
        outcome, _ = self.baseline(test)
        for row in rows:
            if outcome != PASSED:
                # A case that does not pass alone on the unchanged RTL cannot kill alone either.
                print(f"{row['id']}\trecorded case does not pass alone on the unchanged RTL, "
                      "so the full test runs", flush=True)
                self.evidence.pop(row["id"], None)
            pool.submit(estimate(self.evidence.get(row["id"], row["test"])), self.judge, pool, row)

    def judge(self, pool, row):
        verdict, detail, full_failed = run_one(row, self.tests, self.args.repo, self.args.build,
                                               self.timeout, self.evidence.get(row["id"]))
        if full_failed and self.args.baseline:
            outcome, note = self.baseline(row["test"])
            if outcome != PASSED:
                verdict, detail = BROKEN, f"{row['test']} on the unchanged RTL: {outcome}, {note}"
        print(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}\t{detail}", flush=True)
        self.verdicts[row["id"]] = (row["id"], row["unit"], row["test"], verdict, detail)
        result = self.recorded.get(row["id"])
        if (self.args.results is not None and result and result["verdict"] == EQUIVALENT
                and verdict == SURVIVED):
            pool.submit(PROOF_COSTS.get(result["method"], 600.0), self.prove, row, result)

    def prove(self, row, result):
        with self.lock:
            self.equivalence = self.equivalence or prove.load_equivalence()
        threads = self.args.proof_threads or 1
        self.proofs[row["id"]] = prove.prove_row(row, result, self.args.repo,
                                                 self.args.build / "proofs", threads,
                                                 self.equivalence)
        passed, note = self.proofs[row["id"]]
        print(f"{row['id']}\tproof\t{'passed' if passed else 'failed'}\t{note}", flush=True)
        if self.proof_only(row):
            verdict = (row["id"], row["unit"], row["test"], PROOF_ONLY, "test not run, proof "
                       + ("passed" if passed else "failed"))
            print("\t".join(verdict), flush=True)
            self.verdicts[row["id"]] = verdict

    def finish(self):
        """Write the verdicts, judge them and return the exit code."""
        verdicts = [self.verdicts[row["id"]] for row in self.rows if row["id"] in self.verdicts]
        with (self.args.build / "verdicts.tsv").open("w") as handle:
            handle.write("id\tunit\ttest\tverdict\tdetail\n")
            for line in verdicts:
                handle.write("\t".join(line) + "\n")
        killed = sum(1 for v in verdicts if v[3] == KILLED)
        print(f"{killed} killed, {len(self.rows) - killed} not killed, of {len(self.rows)}")
        if len(verdicts) < len(self.rows):
            print("some rows gave no verdict")
            return 1
        if self.args.results is None:
            return 0 if killed == len(verdicts) else 1
        return judge_all(self.args, self.rows, verdicts, self.proofs)


def plan(args):
    """The mutants of the table, ready to be scheduled."""
    tests = json.loads(args.tests.read_text())
    timeout = args.timeout or tests["timeout_s"]
    if not args.table.exists():
        sys.exit(f"{args.table} is missing: draw the mutants first")
    rows = load_table(args.table)
    if args.ids:
        known = {row["id"] for row in rows}
        missing = [i for i in args.ids if i not in known]
        if missing:
            sys.exit(f"unknown mutant ids: {' '.join(missing)}")
        rows = [row for row in rows if row["id"] in args.ids]
    args.build = args.build.resolve()
    args.build.mkdir(parents=True, exist_ok=True)

    # A row recorded as killed runs its recorded case alone first.
    evidence = {}
    if args.results is not None and args.results.exists() and not args.full:
        recorded = {result["id"]: result for result in load_table(args.results)}
        for row in rows:
            test = evidence_test(row, recorded.get(row["id"]))
            if test:
                evidence[row["id"]] = test
    return Mutants(args, tests, rows, timeout, evidence)


# JUDGEMENT
# Without a results file every row has to be killed. With one, a row may instead be proved
# equivalent by the proof recorded for it, or be one of at most two waived rows.


def load_results(path, rows):
    results = {}
    problems = []
    for result in load_table(path):
        if result["id"] not in {row["id"] for row in rows}:
            problems.append(f"{result['id']} is in {path.name} but not in the table")
        elif result["verdict"] not in (KILLED, EQUIVALENT, WAIVED):
            problems.append(f"{result['id']}: unknown verdict '{result['verdict']}'")
        elif result["verdict"] == WAIVED and not result["reason"].strip():
            problems.append(f"{result['id']}: a waiver needs a reason")
        results[result["id"]] = result
    waived = sorted(i for i, r in results.items() if r["verdict"] == WAIVED)
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} rows waived ({' '.join(waived)}), at most {MAX_WAIVED}")
    return results, problems


def judge_row(verdict, detail, result, proof):
    """Whether a row passes, the kind of its final verdict and a note."""
    recorded = result["verdict"] if result else KILLED
    if verdict in (BUILD_ERROR, LINE_GONE):
        return False, verdict, f"{detail}; remove the row from the table and draw one more"
    if recorded == WAIVED:
        return True, WAIVED, f"{verdict} in this run; {result['reason']}"
    if recorded == EQUIVALENT:
        if verdict == KILLED:
            return False, "killed", f"recorded as equivalent, yet {detail}"
        if verdict not in (SURVIVED, PROOF_ONLY) or proof is None:
            return False, verdict, detail
        passed, note = proof
        return passed, EQUIVALENT if passed else "not proved", note
    return verdict == KILLED, verdict, detail


def main():
    parser = argparse.ArgumentParser(description="Run mutants of the RTL against their tests.")
    parser.add_argument("ids", nargs="*", help="mutant ids (default every row)")
    parser.add_argument("--repo", type=Path, default=REPO, help="tree to copy (default this one)")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--tests", type=Path, default=TESTS)
    parser.add_argument("--build", type=Path,
                        default=Path(os.environ.get("BRQ_MUTANT_BUILD", REPO / "build" / "mutants")))
    parser.add_argument("--timeout", type=float, default=None)
    parser.add_argument("-j", "--jobs", type=int, default=1, help="mutants run at once")
    parser.add_argument("--baseline", action="store_true",
                        help="a fail counts as a kill only if the test passes on the unchanged RTL")
    parser.add_argument("--results", type=Path, nargs="?", const=RESULTS,
                        help="judge the rows against the recorded verdicts and proofs "
                             f"(default file {RESULTS.name})")
    parser.add_argument("--proof-threads", type=int, default=None,
                        help="threads of each proof (default 1, since each task of the pool "
                             "has one core)")
    parser.add_argument("--full", action="store_true",
                        help="run every row's full test, also for rows recorded as killed, "
                             "and the test of an equivalent row ahead of its proof")
    args = parser.parse_args()

    mutants = plan(args)
    pool = run_tests.Pool(args.jobs)
    mutants.schedule(pool)
    pool.run()
    for error in pool.errors:
        print(f"error: {error}")
    sys.exit(mutants.finish() or (1 if pool.errors else 0))


def judge_all(args, rows, verdicts, proofs):
    """Judge every row against the results file; returns the exit code."""
    if not args.results.exists():
        print(f"{args.results} is missing")
        return 1
    results, problems = load_results(args.results, load_table(args.table))

    counts = {}
    failed = []
    with (args.build / "judged.tsv").open("w") as handle:
        handle.write("id\tpassed\tverdict\n")
        for mutant_id, _, _, verdict, detail in verdicts:
            if mutant_id not in results:
                problems.append(f"{mutant_id} has no entry in {args.results.name}")
            passed, kind, note = judge_row(verdict, detail, results.get(mutant_id),
                                           proofs.get(mutant_id))
            counts[kind if passed else "failed"] = counts.get(kind if passed else "failed", 0) + 1
            if not passed:
                failed.append(mutant_id)
            handle.write(f"{mutant_id}\t{'yes' if passed else 'no'}\t{kind}: {note}\n")
            print(f"{mutant_id}\t{'ok' if passed else 'FAILED'}\t{kind}: {note}")
    for problem in problems:
        print(f"results: {problem}")
    summary = ", ".join(f"{counts.get(k, 0)} {k}" for k in (KILLED, EQUIVALENT, WAIVED, "failed"))
    print(f"mutants: {summary}, of {len(verdicts)}"
          + (f"; failed: {' '.join(failed)}" if failed else ""))
    return 1 if failed or problems else 0


if __name__ == "__main__":
    main()
