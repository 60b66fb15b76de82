#!/usr/bin/env python3
"""Mutation run: each deliberate one-line fault of mutants.tsv and demos.tsv
is applied to its own copy of the tree under build/mutants/, and the test the
table names must fail there; a demo must also print its expected message.
The tests themselves are first run on an unmodified copy and must pass."""

import argparse
import concurrent.futures
import glob
import importlib.util
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
WORK = os.path.join(ROOT, "build", "mutants")
MUTANT_COUNT = 30
CONTROL_MIN = 15
WAIVED_MAX = 2
# Outcomes of one test run; only FAILED counts as a kill.
PASSED, FAILED, ERROR = "passed", "failed", "error"


def read_table(name):
    """Rows of a tab-separated table; '#' lines are its header notes."""
    rows, header = [], None
    with open(os.path.join(HERE, name), encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            cells = line.split("\t")
            if header is None:
                header = cells
            elif len(cells) != len(header):
                sys.exit("%s:%d: %d cells, %d expected" % (name, number, len(cells), len(header)))
            else:
                rows.append(dict(zip(header, cells)))
    return rows


def old_text_problem(tree, row):
    """None when the row's old text is still the whole of its line."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return "%s is missing" % row["file"]
    lines = open(path, encoding="utf-8").read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return "%s:%d no longer reads '%s'" % (row["file"], number, row["old"])
    return None


def make_copy(name, source=ROOT, row=None):
    """A copy of source without build/ and .git, with the row's fault."""
    dest = os.path.join(WORK, name)
    shutil.rmtree(dest, ignore_errors=True)
    shutil.copytree(source, dest, ignore=lambda folder, names: [
        n for n in names if folder == source and n in ("build", ".git")])
    if row:
        path = os.path.join(dest, row["file"])
        lines = open(path, encoding="utf-8").read().split("\n")
        old = lines[int(row["line"]) - 1]
        lines[int(row["line"]) - 1] = old[:len(old) - len(old.lstrip())] + row["new"]
        with open(path, "w", encoding="utf-8") as out:
            out.write("\n".join(lines))
    return dest


class FastBuild:
    """subprocess for the copy's runner: its Verilator builds use -O0 and one
    make job, since many copies build at once and each test runs briefly."""

    def __init__(self):
        self.real = subprocess

    def __getattr__(self, attr):
        return getattr(self.real, attr)

    def run(self, cmd, **kwargs):
        if cmd and cmd[0] == "verilator":
            cmd = [re.sub(r"-O2\b", "-O0", arg) for arg in cmd]
            cmd[cmd.index("-j") + 1] = "1"
        return self.real.run(cmd, **kwargs)


def load_runner(copy):
    """The copy's tests/run_tests.py, so that ROOT and BUILD are the copy's."""
    spec = importlib.util.spec_from_file_location(
        "run_tests_" + os.path.basename(copy), os.path.join(copy, "tests", "run_tests.py"))
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    runner.subprocess = FastBuild()
    return runner


def case_paths(runner, test):
    """Case files of a case, cases or random test, with their runner seeds."""
    kind, _, arg = test.partition(":")
    if kind == "random":
        seed_name, count = arg.split(":")
        gen = os.path.join(runner.ROOT, "tests", "gen", "elver_gen.py")
        seeds = importlib.util.module_from_spec(importlib.util.spec_from_file_location("g", gen))
        seeds.__spec__.loader.exec_module(seeds)
        out = os.path.join(runner.BUILD, "random", seed_name)
        shutil.rmtree(out, ignore_errors=True)
        subprocess.run([sys.executable, gen, "--seed", str(seeds.SEEDS[seed_name]), "--count",
                        count, "--out", out], check=True, capture_output=True)
        return sorted(glob.glob(os.path.join(out, "*.case"))), 1000
    directed = sorted(glob.glob(os.path.join(runner.ROOT, "tests", "cases", "*.case")))
    paths = [os.path.join(runner.ROOT, "tests", "cases", n + ".case") for n in arg.split(",")]
    # Same seed as in make test for a single directed case.
    return paths, 1000 + directed.index(paths[0]) if paths[0] in directed else 1000


def run_test(runner, test, tag, plusargs=()):
    """(outcome, detail, output) of one test in the runner's copy; plusargs
    go to the top-level bench's simulator."""
    kind = test.split(":")[0]
    if kind == "unit":
        name = test.split(":")[1]
        _, passed, detail = runner.build_and_run_unit(
            os.path.join(runner.ROOT, "tests", "unit", name + ".f"))
        log = os.path.join(runner.BUILD, "unit", name, "run.log")
        text = open(log, encoding="utf-8").read() if os.path.exists(log) else ""
        exe = os.path.join(runner.BUILD, "unit", name, name)
        if plusargs and os.path.exists(exe) and not detail.startswith(
                ("verilator build failed", "missing")):
            # A demo's error limit: the bench runs again, as make test runs
            # it, with the limit added.
            try:
                run = subprocess.run([exe, "+verilator+rand+reset+2", "+verilator+seed+7"]
                                     + list(plusargs), capture_output=True, text=True,
                                     check=False, timeout=600)
            except subprocess.TimeoutExpired:
                return ERROR, "time-out", text
            text = run.stdout + run.stderr
            passed = run.returncode == 0 and re.search(r"^PASS %s\b" % re.escape(name), text,
                                                       re.M)
            detail = "" if passed else "exit %d" % run.returncode
        if passed:
            return PASSED, "", text
        if detail == "time-out" or detail.startswith(("verilator build failed", "missing")):
            return ERROR, detail, text
        return FAILED, detail, text
    if kind == "sys":
        # One scenario of the system-top bench, built once per copy.
        obj = os.path.join(runner.BUILD, "sys")
        exe = os.path.join(obj, runner.SYS_NAME)
        if not os.path.exists(exe):
            error, exe = runner.build_sys(obj)
            if error:
                return ERROR, error, ""
        _, passed, detail, text = runner.run_sys_scenario(exe, test.split(":")[1], list(plusargs))
        if passed:
            return PASSED, "", text
        if detail == "time-out":
            return ERROR, detail, text
        return FAILED, detail, text
    if kind not in ("case", "cases", "random"):
        return ERROR, "unknown test kind '%s'" % test, ""
    if not os.path.exists(runner.SIM):
        error = runner.build()
        if error:
            return ERROR, error, ""
    paths, seed = case_paths(runner, test)
    missing = [p for p in paths if not os.path.exists(p)]
    if missing or not paths:
        return ERROR, "no case file %s" % " ".join(missing), ""
    os.makedirs(os.path.join(runner.BUILD, "lists"), exist_ok=True)
    outcome, text = runner.run_list((tag, paths, seed, list(plusargs), runner.SIM))
    if "simulator time-out" in text:
        return ERROR, "wall-clock time-out", text
    failed = ["%s: %s" % (n, d) for n, (ok, d) in sorted(outcome.items()) if not ok]
    return (FAILED if failed else PASSED), "; ".join(failed)[:300], text


def run_fault(base, row):
    """Applies one fault to a copy of base and runs its test there:
    (row, verdict, detail)."""
    copy = make_copy(row["id"], base, row)
    # Verilator stops at the first failed assertion; a demo's "errors" lets
    # that many be reported first, for assertions that fail on the same edge.
    errors = int(row.get("errors") or 1)
    plusargs = ["+verilator+error+limit+%d" % errors] if errors > 1 else []
    try:
        outcome, detail, text = run_test(load_runner(copy), row["test"], row["id"], plusargs)
    except Exception as exc:  # a test that cannot be run is no kill
        outcome, detail, text = ERROR, "cannot run: %r" % exc, ""
    with open(os.path.join(copy, "fault.log"), "w", encoding="utf-8") as log:
        log.write(text)
    if outcome == ERROR:
        return row, "ERROR", detail
    if outcome == PASSED:
        return row, "SURVIVED", ""
    if row.get("expect") and row["expect"] not in text:
        return row, "MISSED", "failed without printing '%s': %s" % (row["expect"], detail)
    return row, "KILLED", detail


def run_baseline(copy, tests):
    """The named tests on the unmodified copy: [(test, outcome, detail)]."""
    runner, results = load_runner(copy), []
    for test in tests:
        try:
            results.append((test,) + run_test(runner, test, "base")[:2])
        except Exception as exc:  # a baseline that cannot run fails
            results.append((test, ERROR, "cannot run: %r" % exc))
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", nargs="*", help="ids to run (default all)")
    args = parser.parse_args()

    mutants, demos = read_table("mutants.tsv"), read_table("demos.tsv")
    problems = []
    controls = sum(r["class"] == "control" for r in mutants)
    waived = [r for r in mutants if r["test"] == "waived"]
    if len(mutants) != MUTANT_COUNT or controls < CONTROL_MIN or len(waived) > WAIVED_MAX:
        problems.append("table: %d mutants (%d wanted), %d control (at least %d), %d waived "
                        "(at most %d)" % (len(mutants), MUTANT_COUNT, controls, CONTROL_MIN,
                                          len(waived), WAIVED_MAX))
    rows = [r for r in mutants + demos if not args.only or r["id"] in args.only]
    # One snapshot of the tree: the baseline and every fault copy come from
    # it, so that they differ only by the fault.
    os.makedirs(WORK, exist_ok=True)
    base_copy = make_copy("base")
    for row in rows:
        problem = old_text_problem(base_copy, row)
        if problem:
            problems.append("%s: %s" % (row["id"], problem))
    if problems:
        print("\n".join("FAIL " + p for p in problems))
        return 1

    runs = [r for r in rows if r["test"] != "waived"]
    tests = sorted({r["test"] for r in runs})
    units = [t for t in tests if t.startswith("unit:")]
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # The baseline's unit benches and its top-level tests run as
        # separate jobs; every mutant and demo is one job.
        base = [pool.submit(run_baseline, base_copy, [t]) for t in units]
        base.append(pool.submit(run_baseline, base_copy, [t for t in tests if t not in units]))
        faults = [pool.submit(run_fault, base_copy, r) for r in runs]
        for job in base:
            for test, outcome, detail in job.result():
                if outcome != PASSED:
                    bad += 1
                    print("FAIL baseline %s: %s %s" % (test, outcome, detail), flush=True)
        for job in faults:
            row, verdict, detail = job.result()
            bad += verdict != "KILLED"
            print("%-8s %s %s:%s %s%s" % (verdict, row["id"], row["file"], row["line"],
                                          row["test"], (": " + detail) if detail else ""),
                  flush=True)
    for row in waived:
        print("WAIVED   %s %s:%s %s" % (row["id"], row["file"], row["line"], row["note"]))
    print("%d faults run (%d mutants, %d demos), %d not as required; %d mutants waived"
          % (len(runs), len([r for r in runs if r in mutants]), len([r for r in runs if r in demos]),
             bad, len(waived)))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
