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
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import prove

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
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
PASSED = "passed"
FAILED = "failed"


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
    """Verdict of one row: its recorded case alone first, then its full test unless killed."""
    folder = build / row["id"]
    copy = folder / "repo"
    prepare_copy(repo, copy)
    if not apply_mutant(copy, row):
        return LINE_GONE, f"{row['file']}:{row['line']} no longer reads as drawn"
    note = ""
    if evidence:
        alone = folder / "evidence"
        alone.mkdir(parents=True, exist_ok=True)
        outcome, detail = run_test(alone, copy, command_for(tests, evidence, alone), timeout,
                                   alone / "run.log")
        if outcome == FAILED:
            return KILLED, f"{detail} (recorded case alone)"
        note = f" (recorded case alone: {outcome}, {detail})"
    outcome, detail = run_test(folder, copy, command_for(tests, row["test"], folder), timeout,
                               folder / "run.log")
    verdict = {FAILED: KILLED, PASSED: SURVIVED}.get(outcome, outcome)
    return verdict, detail + note


def run_baseline(test, tests, repo, build, timeout):
    folder = build / "baseline" / re.sub(r"\W+", "_", test).strip("_")
    copy = folder / "repo"
    prepare_copy(repo, copy)
    return run_test(folder, copy, command_for(tests, test, folder), timeout, folder / "run.log")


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
        if verdict != SURVIVED or proof is None:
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
                        help="run each named test on the unchanged RTL first; it must pass")
    parser.add_argument("--results", type=Path, nargs="?", const=RESULTS,
                        help="judge the rows against the recorded verdicts and proofs "
                             f"(default file {RESULTS.name})")
    parser.add_argument("--proof-threads", type=int, default=None,
                        help="threads of each proof (default the number of jobs)")
    parser.add_argument("--full", action="store_true",
                        help="run every row's full test, also for rows recorded as killed")
    args = parser.parse_args()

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

    if args.baseline:
        def baseline(test):
            outcome, detail = run_baseline(test, tests, args.repo, args.build, timeout)
            print(f"baseline\t{test}\t{outcome}\t{detail}", flush=True)
            return test, outcome

        full_tests = sorted({row["test"] for row in rows})
        alone_tests = sorted(set(evidence.values()) - set(full_tests))
        with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            outcomes = dict(pool.map(baseline, full_tests + alone_tests))
        broken = [test for test in full_tests if outcomes[test] != PASSED]
        if broken:
            sys.exit(f"not passing on the unchanged RTL: {' '.join(broken)}")

        # A case that does not pass alone on the unchanged RTL cannot kill alone either.
        for mutant_id, test in sorted(evidence.items()):
            if outcomes[test] != PASSED:
                print(f"{mutant_id}\trecorded case does not pass alone on the unchanged RTL, "
                      "so the full test runs", flush=True)
        evidence = {i: test for i, test in evidence.items() if outcomes[test] == PASSED}

    def judge(row):
        verdict, detail = run_one(row, tests, args.repo, args.build, timeout,
                                  evidence.get(row["id"]))
        print(f"{row['id']}\t{row['unit']}\t{row['test']}\t{verdict}\t{detail}", flush=True)
        return (row["id"], row["unit"], row["test"], verdict, detail)

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        verdicts = list(pool.map(judge, rows))

    with (args.build / "verdicts.tsv").open("w") as handle:
        handle.write("id\tunit\ttest\tverdict\tdetail\n")
        for line in verdicts:
            handle.write("\t".join(line) + "\n")
    killed = sum(1 for v in verdicts if v[3] == KILLED)
    print(f"{killed} killed, {len(verdicts) - killed} not killed, of {len(verdicts)}")
    if args.results is None:
        sys.exit(0 if killed == len(verdicts) else 1)
    sys.exit(judge_all(args, rows, verdicts))


def judge_all(args, rows, verdicts):
    """Judge every row against the results file; returns the exit code."""
    if not args.results.exists():
        print(f"{args.results} is missing")
        return 1
    results, problems = load_results(args.results, load_table(args.table))
    by_id = {row["id"]: row for row in rows}
    proofs = {}
    equivalence = None
    for mutant_id, _, _, verdict, _ in verdicts:
        result = results.get(mutant_id)
        if result and result["verdict"] == EQUIVALENT and verdict == SURVIVED:
            equivalence = equivalence or prove.load_equivalence()
            proofs[mutant_id] = prove.prove_row(by_id[mutant_id], result, args.repo,
                                                args.build / "proofs",
                                                args.proof_threads or max(1, args.jobs),
                                                equivalence)
            print(f"{mutant_id}\tproof\t{'passed' if proofs[mutant_id][0] else 'failed'}\t"
                  f"{proofs[mutant_id][1]}", flush=True)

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
