import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402

KNOWN = run_tests.read_known_failures(ROOT / "dv" / "known_failures.txt")


# KNOWN FAILURES
# A model check is listed by its id from the repository root, as
# dv/model/tests/test_implementation_loss.py::test_name, and judged as the runner judges a
# cocotb test: its failure must match the entry, and a listed check that passes fails.
def listed_id(item):
    return f"{Path(item.path).resolve().relative_to(ROOT).as_posix()}::{item.name}"


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    outcome = yield
    report = outcome.get_result()
    if report.when != "call":
        return
    entry = run_tests.known_entry(KNOWN, listed_id(item))
    if entry is None:
        return
    if report.failed:
        problem = entry.mismatch(str(call.excinfo.value) if call.excinfo else "")
        if problem is None:
            report.outcome = "skipped"
            report.wasxfail = f"known failure: {entry.reason}"
        else:
            report.sections.append(("known failure", f"listed, but {problem}"))
    elif report.passed:
        report.outcome = "failed"
        report.longrepr = "listed as a known failure in dv/known_failures.txt: remove it"
