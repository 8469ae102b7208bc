import os
import re
import subprocess
import sys
import time

NAME = "poppy"

# Lines that the simulator prints for $error, $fatal, failed assertions and compile errors.
FAILURE_LINE = re.compile(r"^(ERROR|FATAL): |^\S+:\d+: error: ")


def cocotb_config(*words):
    out = subprocess.run([sys.executable, "-m", "cocotb_tools.config", *words],
                         check=True, capture_output=True, text=True)
    return out.stdout.strip()


def version():
    out = subprocess.run([NAME, "--version"], capture_output=True, text=True)
    return out.stdout.strip() or out.stderr.strip()


def run(job):
    """Compile and run job in job.build_dir, writing job.log. Returns (exit code, timed out)."""
    filelist = os.path.join(job.build_dir, "sources.f")
    with open(filelist, "w") as out:
        out.writelines(f"+incdir+{d}\n" for d in job.incdirs)
        out.writelines(f"{f}\n" for f in job.sources)

    argv = [NAME, "sim", "-f", filelist, "--top", job.toplevel,
            "--timescale", "1ns/1ps", "--seed", str(job.seed),
            "--threads", "1", "--build-threads", "1",
            "--cache", os.path.join(job.build_dir, "cache"),
            "-vpi", cocotb_config("--lib-name-path", "vpi", "icarus")]
    argv += [f"-G{name}={value}" for name, value in job.parameters.items()]
    argv += [f"+define+{name}={value}" for name, value in job.defines.items()]
    if job.random_init:
        argv.append(f"--two-state=random:{job.seed}")
        for module in job.random_init:
            argv += ["--two-state-module", module]

    # The specify blocks of the cell models hold only zero delays and zero limits. Leaving them
    # out saved 15 to 40 % of the CPU time and 0.8 to 2.3 GiB of memory on the base netlist.
    # Registers and memories still start at X.
    if job.netlist:
        argv.append("-nospecify")

    env = dict(os.environ, **job.env)
    env["PYGPI_PYTHON_BIN"] = sys.executable
    env["GPI_USERS"] = ";".join([cocotb_config("--libpython"),
                                 cocotb_config("--pygpi-entry-point")])

    # wait4 reports the CPU time of the run, compile steps included.
    deadline = time.monotonic() + job.timeout
    with open(job.log, "w") as log:
        process = subprocess.Popen(argv, cwd=job.build_dir, env=env, stdout=log,
                                   stderr=subprocess.STDOUT)
        timed_out = False
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() > deadline and not timed_out:
                process.kill()
                timed_out = True
            time.sleep(0.2)
    process.returncode = os.waitstatus_to_exitcode(status)
    job.cpu_seconds = usage.ru_utime + usage.ru_stime
    job.peak_kib = usage.ru_maxrss
    if timed_out:
        return None, True
    return process.returncode, False


def failures(lines):
    """(line index, message) for every failure that the simulator itself reported."""
    return [(i, line) for i, line in enumerate(lines) if FAILURE_LINE.match(line)]
