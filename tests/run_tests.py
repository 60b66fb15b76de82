#!/usr/bin/env python3
"""elver-seq test runner: builds the top-level bench at the default parameters
and at two other parameter sets, then runs the model self-test, the unit
benches, every scenario of the system-top bench (tb_sys:NAME), the directed
cases, the latency figures and the random cases."""

import argparse
import concurrent.futures
import glob
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "test")
SIM = os.path.join(BUILD, "obj", "tb_sim")
JOBS = os.cpu_count() or 1
RANDOM_TOTAL = 2000
RANDOM_PASS_RATE = 0.98
# One process a random case, so that each starts from its own random state.
RANDOM_CHUNK = 1
CLK_NS = 20.345

# Two parameter sets other than the defaults, inside the specification's legal
# ranges (section 4 "Parameters"). The bench is built once per set; each runs
# the directed cases that apply and RANDOM_PER_SET random programs on its own
# named seed, generated for its parameters.
PARAM_SETS = {
    "set_a": {"params": {"CONV_CYCLES": 8, "DAC_FRAME_LEN": 20, "DAC_DIV": 4, "FINE_DIV": 750},
              "seeds": {"echo": 5}},
    # A fine tick every 5 cycles: the fine time wraps into the coarse count fast.
    "set_b": {"params": {"CONV_CYCLES": 16, "DAC_FRAME_LEN": 12, "DAC_DIV": 2, "FINE_DIV": 5},
              "seeds": {"foxtrot": 6}},
}
RANDOM_PER_SET = 500
# Directed cases not run at the other parameter sets, with the reason: their
# expectations (cycle counts, DAC words, capture timing) are written for the
# default parameters.
EXCLUDED_AT_SETS = {
    "abort_dac": (("set_a", "set_b"), "ABORT timed inside a 36-cycle DACW, 16-bit DAC words"),
    "abort_sample": (("set_a",), "ABORTs timed inside 17-cycle SAMPLEs, FIFO level expected"),
    "corner_dac_last_fall": (("set_b",), "16-bit DAC words, ABORT on a 16-bit frame's last fall"),
    "corner_fifo_full_commit": (("set_a",), "push and commit in a cycle timed by 17-cycle SAMPLEs"),
    "corner_loop_cmpw": (("set_b",), "fine time and prescaler expected at 750 cycles a tick"),
    "corner_spi_odd": (("set_b",), "READ_TIME fine expected within a tick at 750 cycles a tick"),
    "corner_stream_take": (("set_a",), "stream take timed against a 17-cycle SAMPLE's push"),
    "corner_wait_time": (("set_b",), "WAIT_TIME targets and waits at 750 cycles a tick"),
    "cov_abort_kinds": (("set_b",), "its DACW word 0x1234 has a reserved bit at a 12-bit frame"),
    "cov_cs_release": (("set_b",), "READ_TIME fine expected within 256 ticks at 750 cycles a tick"),
    "cov_wait_time_edges": (("set_b",), "fine times expected with RUN inside one 750-cycle tick"),
    "dac_frames": (("set_a", "set_b"), "16-bit DAC words, wait_stop bounds of 36-cycle DACWs"),
    "dac_vcd": (("set_a", "set_b"), "16-bit DAC words, ABORT timed inside a 36-cycle DACW"),
    "framing": (("set_b",), "READ_TIME fine expected within 16 ticks at 750 cycles a tick"),
    "latency": (("set_b",), "its DACW word 0x1234 has a reserved bit at a 12-bit frame"),
    "reset_op": (("set_b",), "its DACW word 0xF00F has reserved bits at a 12-bit frame"),
    "tstamp": (("set_b",), "time stamp payloads expected at 750 cycles a tick"),
    "wait_time": (("set_b",), "WAIT_TIME targets (LATE or not) at 750 cycles a tick"),
}

# Latency targets of the specification, section 13 "Latency budgets".
# ABORT: the byte cycle is edge 3 after the last SCK rise, and the safe state
# is due at most 2 edges after it.
LATENCY_LIMITS = {
    "run_sel_ch": 6, "run_sel_hk": 6, "run_sample": 6, "run_dacw": 6,
    "run_cal_on": 6, "run_wait": 6,
    "trig_sample": 4, "trig_cal": 4, "trig_dacw": 4, "trig_sel": 4,
    "abort": 5, "reset_op": 2,
}
READBACK_MIN = 307200
# The case whose DAC pins are dumped and decoded by sigrok-cli.
VCD_CASE = "dac_vcd.case"

results = []  # (name, passed, detail)
START = time.time()


def report(name, passed, detail=""):
    results.append((name, passed, detail))
    print("%s %s%s" % ("PASS" if passed else "FAIL", name, (": " + detail) if detail else ""),
          flush=True)


def read_filelist(path):
    """Source paths of a file list, relative to the repository root; a line
    "-f LIST" reads that list in its place, as the simulators and slang do; a
    line starting with "+" (+incdir+DIR) is kept as it is."""
    sources = []
    with open(path, encoding="ascii") as flist:
        for line in flist:
            entry = line.strip()
            if not entry or entry.startswith("//"):
                continue
            if entry.startswith("-f "):
                sources += read_filelist(os.path.join(ROOT, entry[3:].strip()))
            elif entry.startswith("+"):
                # An option such as +incdir+DIR, passed on as it is.
                sources.append(entry)
            else:
                sources.append(os.path.join(ROOT, entry))
    return sources


def build(obj="obj", params=None, jobs=None):
    """Builds the bench into BUILD/obj; params overrides the design parameters
    (tb_top's CONV_CYCLES_P and so on); jobs defaults to JOBS."""
    os.makedirs(BUILD, exist_ok=True)
    sources = read_filelist(os.path.join(ROOT, "rtl", "elver.f"))
    checkers = os.path.join(ROOT, "rtl", "checkers", "checkers.f")
    if os.path.exists(checkers):
        sources += read_filelist(checkers)
    sources += read_filelist(os.path.join(ROOT, "tests", "tb", "tb.f"))
    sources.append(os.path.join(ROOT, "tests", "model", "elver_model.c"))
    missing = [s for s in sources if not os.path.exists(s)]
    if missing:
        return "missing sources: " + " ".join(os.path.relpath(m, ROOT) for m in missing)
    overrides = ["-G%s_P=%d" % item for item in sorted((params or {}).items())]
    cmd = ["verilator", "--binary", "--timing", "-j", str(jobs or JOBS), "--top-module", "tb_top",
           "--timescale", "1ps/1ps", "--x-initial", "unique", "--x-assign", "unique",
           "--assert", "--no-sched-zero-delay", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "-CFLAGS", "-O2", "-CFLAGS", "-I" + os.path.join(ROOT, "tests", "model"),
           "-MAKEFLAGS", "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2",
           "-Mdir", os.path.join(BUILD, obj), "-o", "tb_sim"] + overrides + sources
    log_path = os.path.join(BUILD, "build_%s.log" % obj if params else "build.log")
    with open(log_path, "w", encoding="utf-8") as log:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, check=False)
    if proc.returncode != 0 or not os.path.exists(os.path.join(BUILD, obj, "tb_sim")):
        with open(log_path, encoding="utf-8") as log:
            tail = [l for l in log.read().splitlines() if "%Error" in l][:10]
        return "verilator build failed:\n  " + "\n  ".join(tail)
    return None


def model_selftest():
    source = os.path.join(ROOT, "tests", "model", "model_selftest.c")
    if not os.path.exists(source):
        report("model_selftest", False, "tests/model/model_selftest.c is missing")
        return
    os.makedirs(BUILD, exist_ok=True)
    exe = os.path.join(BUILD, "model_selftest")
    cmd = ["gcc", "-O2", "-std=c11", "-I" + os.path.join(ROOT, "tests", "model"), source,
           os.path.join(ROOT, "tests", "model", "elver_model.c"), "-o", exe]
    proc = subprocess.run(cmd, capture_output=True, text=True, check=False)
    if proc.returncode != 0:
        report("model_selftest", False, "does not compile: " + proc.stderr.strip()[:300])
        return
    proc = subprocess.run([exe], capture_output=True, text=True, check=False, timeout=300)
    report("model_selftest", proc.returncode == 0,
           "" if proc.returncode == 0 else proc.stdout.strip()[-300:])


def build_and_run_unit(flist):
    """One unit bench: tests/unit/NAME.f lists its sources, NAME is its top
    module; it passes when it exits 0 and prints 'PASS NAME'."""
    name = os.path.splitext(os.path.basename(flist))[0]
    obj = os.path.join(BUILD, "unit", name)
    os.makedirs(obj, exist_ok=True)
    sources = read_filelist(flist)
    missing = [src for src in sources if not os.path.exists(src)]
    if missing:
        return name, False, "missing sources: " + " ".join(os.path.relpath(m, ROOT) for m in missing)
    cmd = ["verilator", "--binary", "--timing", "-j", "2", "--top-module", name,
           "--timescale", "1ps/1ps", "--x-initial", "unique", "--x-assign", "unique",
           "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-CFLAGS", "-O1",
           "-Mdir", obj, "-o", name] + sources
    with open(os.path.join(obj, "build.log"), "w", encoding="utf-8") as log:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, check=False)
    exe = os.path.join(obj, name)
    if proc.returncode != 0 or not os.path.exists(exe):
        return name, False, "verilator build failed, see %s" % os.path.relpath(obj, ROOT)
    try:
        run = subprocess.run([exe, "+verilator+rand+reset+2", "+verilator+seed+7"],
                             capture_output=True, text=True, check=False, timeout=600)
    except subprocess.TimeoutExpired:
        return name, False, "time-out"
    text = run.stdout + run.stderr
    with open(os.path.join(obj, "run.log"), "w", encoding="utf-8") as log:
        log.write(text)
    passed = run.returncode == 0 and re.search(r"^PASS %s\b" % re.escape(name), text, re.M)
    detail = "" if passed else (" | ".join(l for l in text.splitlines()
                                           if "FAIL" in l or "Error" in l or "rror:" in l)[:400]
                                or "exit %d" % run.returncode)
    return name, bool(passed), detail


SYS_NAME = "tb_sys"
SYS_LIST = os.path.join(ROOT, "tests", "tb", "tb_sys.f")


def build_sys(obj_dir, extra=None, jobs=2):
    """Builds the system-top bench (tests/tb/tb_sys.f) into obj_dir; returns
    (error, executable)."""
    os.makedirs(obj_dir, exist_ok=True)
    if not os.path.exists(SYS_LIST):
        return "tests/tb/tb_sys.f is missing", None
    sources = read_filelist(SYS_LIST)
    missing = [src for src in sources if not src.startswith("+") and not os.path.exists(src)]
    if missing:
        return "missing sources: " + " ".join(os.path.relpath(m, ROOT) for m in missing), None
    cmd = ["verilator", "--binary", "--timing", "-j", str(jobs), "--top-module", SYS_NAME,
           "--timescale", "1ps/1ps", "--x-initial", "unique", "--x-assign", "unique",
           "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-CFLAGS", "-O1",
           "-Mdir", obj_dir, "-o", SYS_NAME] + (extra or []) + sources
    with open(os.path.join(obj_dir, "build.log"), "w", encoding="utf-8") as log:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, check=False)
    exe = os.path.join(obj_dir, SYS_NAME)
    if proc.returncode != 0 or not os.path.exists(exe):
        return "verilator build failed, see %s" % os.path.relpath(obj_dir, ROOT), None
    return None, exe


def sys_scenarios(exe, extra=None):
    """The scenario names the bench lists (+scenario=list); extra: more
    plusargs (a coverage build's data file)."""
    proc = subprocess.run([exe, "+scenario=list"] + (extra or []), capture_output=True, text=True,
                          check=False, timeout=60)
    return re.findall(r"^SCENARIO (\S+)$", proc.stdout, re.M)


def run_sys_scenario(exe, name, extra=None):
    """One scenario in its own process; it passes when the bench exits 0 and
    prints 'PASS tb_sys:NAME'."""
    try:
        run = subprocess.run([exe, "+scenario=" + name, "+verilator+rand+reset+2",
                              "+verilator+seed+7"] + (extra or []),
                             capture_output=True, text=True, check=False, timeout=1200)
    except subprocess.TimeoutExpired:
        return name, False, "time-out", ""
    text = run.stdout + run.stderr
    passed = run.returncode == 0 and re.search(r"^PASS %s:%s$" % (SYS_NAME, re.escape(name)),
                                               text, re.M)
    detail = "" if passed else (" | ".join(l for l in text.splitlines()
                                           if "FAIL" in l or "Error" in l or "rror:" in l)[:400]
                                or "exit %d" % run.returncode)
    return name, bool(passed), detail, text


def run_units():
    benches = sorted(glob.glob(os.path.join(ROOT, "tests", "unit", "*.f")))
    if not benches:
        report("unit", False, "no unit bench in tests/unit/")
        return
    sys_obj = os.path.join(BUILD, "sys", "obj")
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, JOBS // 2)) as pool:
        # The system bench is the longest build: it starts first.
        sys_build = pool.submit(build_sys, sys_obj)
        for name, passed, detail in pool.map(build_and_run_unit, benches):
            report(name, passed, detail)
        error, exe = sys_build.result()
    if error:
        report(SYS_NAME, False, error)
        return
    names = sys_scenarios(exe)
    if not names:
        report(SYS_NAME, False, "the bench lists no scenario")
        return
    logs = os.path.join(BUILD, "sys", "logs")
    os.makedirs(logs, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=JOBS) as pool:
        for name, passed, detail, text in pool.map(lambda n: run_sys_scenario(exe, n), names):
            with open(os.path.join(logs, name + ".log"), "w", encoding="utf-8") as log:
                log.write(text)
            report("%s:%s" % (SYS_NAME, name), passed, detail)


def run_list(args):
    """Runs case files in one simulator process; a crash ends the process, so
    the cases after the crashed one are run again in a new process."""
    tag, paths, seed, extra, sim = args
    outcome = {}
    output = []
    pending = list(paths)
    attempt = 0
    while pending:
        list_file = os.path.join(BUILD, "lists", "%s_%d.txt" % (tag, attempt))
        with open(list_file, "w", encoding="ascii") as flist:
            flist.write("\n".join(pending) + "\n")
        cmd = [sim, "+list=" + list_file, "+verilator+rand+reset+2",
               "+verilator+seed+%d" % (seed + attempt)] + extra
        try:
            proc = subprocess.run(cmd, capture_output=True, text=True, check=False, timeout=600)
            text = proc.stdout + proc.stderr
        except subprocess.TimeoutExpired as exc:
            partial = exc.stdout or b""
            if isinstance(partial, bytes):
                partial = partial.decode(errors="replace")
            text = partial + "\nsimulator time-out"
        output.append(text)
        started = None
        for line in text.splitlines():
            match = re.match(r"(START|PASS|FAIL) (\S+?):?(?: (.*))?$", line)
            if match:
                kind, name, rest = match.groups()
                if kind == "START":
                    started = name
                else:
                    outcome[name] = (kind == "PASS", rest or "")
                    started = None
        names = [os.path.splitext(os.path.basename(p))[0] for p in pending]
        done = [n for n in names if n in outcome]
        if len(done) == len(names):
            break
        # The process stopped inside a case: that case fails, the rest rerun.
        crashed = started or next(n for n in names if n not in outcome)
        errors = [l for l in text.splitlines() if "Error" in l or "Assertion" in l][:3]
        outcome[crashed] = (False, "simulator stopped: " + " | ".join(errors or [text[-200:]]))
        pending = [p for p, n in zip(pending, names) if n not in outcome]
        attempt += 1
    return outcome, "\n".join(output)


def run_cases(tag, paths, chunk, extra_for=None, sim=None):
    os.makedirs(os.path.join(BUILD, "lists"), exist_ok=True)
    jobs = []
    for index in range(0, len(paths), chunk):
        part = paths[index:index + chunk]
        extra = extra_for(part) if extra_for else []
        jobs.append(("%s%d" % (tag, index), part, 1000 + index, extra, sim or SIM))
    outcome = {}
    logs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=JOBS) as pool:
        for (result, text), job in zip(pool.map(run_list, jobs), jobs):
            outcome.update(result)
            for path in job[1]:
                logs[os.path.splitext(os.path.basename(path))[0]] = text
    return outcome, logs


def check_latency(log_text):
    measures = {}
    for line in log_text.splitlines():
        match = re.match(r"MEASURE (\S+) (.*)$", line)
        if match:
            measures[match.group(1)] = dict(kv.split("=", 1) for kv in match.group(2).split()
                                            if "=" in kv)
    problems = []
    print("latency figures:")
    for name, limit in LATENCY_LIMITS.items():
        if name not in measures:
            problems.append("%s not measured" % name)
            continue
        edges = int(measures[name]["edges"])
        nsec = float(measures[name]["ns"])
        extra = ""
        if name == "abort":
            extra = " (%d after the byte cycle)" % (edges - 3)
        print("  %-12s %2d cycles %8.3f ns  limit %d cycles%s" % (name, edges, nsec, limit, extra))
        if edges > limit:
            problems.append("%s: %d cycles > %d" % (name, edges, limit))
        if name.startswith("run_") and nsec > limit * CLK_NS + 0.001:
            problems.append("%s: %.3f ns > %.3f ns" % (name, nsec, limit * CLK_NS))
    if "readback" not in measures:
        problems.append("readback not measured")
    else:
        rate = float(measures["readback"]["records_per_s"])
        print("  readback     %.1f records/s at SCK 12.288 MHz, at least %d" % (rate, READBACK_MIN))
        if rate < READBACK_MIN:
            problems.append("readback %.1f/s < %d/s" % (rate, READBACK_MIN))
    return problems


PARTS = ("selftest", "units", "directed", "random", "sets")


def main():
    global BUILD, SIM, JOBS
    parser = argparse.ArgumentParser(description="Runs the elver-seq tests; ends with "
                                     "'N passed, N failed' and exits non-zero on a failure.")
    parser.add_argument("--only", action="append", choices=PARTS,
                        help="run only this part (repeatable; default all): %s" % ", ".join(PARTS))
    parser.add_argument("--build-dir", help="build folder (default build/test)")
    parser.add_argument("--jobs", type=int, help="parallel builds and simulations (default: cores)")
    args = parser.parse_args()
    if args.jobs:
        JOBS = max(1, args.jobs)
    if args.build_dir:
        BUILD = os.path.abspath(args.build_dir)
        SIM = os.path.join(BUILD, "obj", "tb_sim")
    parts = set(args.only or PARTS)

    phase("building the bench")
    wanted = []
    if parts & {"directed", "random"}:
        wanted.append(("obj", None))
    if "sets" in parts:
        wanted += [("obj_" + name, setup["params"]) for name, setup in PARAM_SETS.items()]
    errors = {}
    if wanted:
        # The builds share the cores; each gets its part.
        jobs_each = max(1, JOBS // len(wanted))
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(wanted)) as pool:
            errors = dict(zip((obj for obj, _ in wanted),
                              pool.map(lambda item: build(item[0], item[1], jobs_each), wanted)))
    cases = sorted(glob.glob(os.path.join(ROOT, "tests", "cases", "*.case")))
    if "selftest" in parts:
        phase("model self-test")
        model_selftest()
    if "units" in parts:
        phase("unit benches")
        run_units()
    if parts & {"directed", "random"} and errors.get("obj"):
        report("build", False, errors["obj"])
        for path in cases:
            report(os.path.splitext(os.path.basename(path))[0], False, "not run: no build")
        if "random" in parts:
            report("random", False, "not run: no build")
        parts -= {"directed", "random"}
    if "directed" in parts:
        run_directed(cases)
    if "random" in parts:
        phase("random cases")
        run_random()
    if "sets" in parts:
        run_param_sets(cases, errors)
    phase("done")
    return finish()


def run_directed(cases):
    """Every directed case at the default parameters, the latency figures and
    the sigrok decode of the DAC case's VCD."""
    phase("directed cases")

    vcd_dir = os.path.join(BUILD, "vcd")
    os.makedirs(vcd_dir, exist_ok=True)

    def dump_plusargs(part):
        # The DAC case also leaves the design's DAC pins as a VCD and the
        # words deserialized from the model's pins, for the sigrok decode.
        if any(os.path.basename(p) == VCD_CASE for p in part):
            return ["+vcd=" + os.path.join(vcd_dir, "dac.vcd"),
                    "+dac_words=" + os.path.join(vcd_dir, "dac_words_model.txt")]
        return []

    outcome, logs = run_cases("directed", cases, 1, dump_plusargs)
    for path in cases:
        name = os.path.splitext(os.path.basename(path))[0]
        passed, detail = outcome.get(name, (False, "no result"))
        if name == "latency":
            problems = check_latency(logs.get(name, ""))
            if problems:
                passed = False
                detail = "; ".join(([detail] if detail else []) + problems)
        if not passed:
            print(first_failure(logs.get(name, ""), name))
        report(name, passed, detail)

    decoder = os.path.join(ROOT, "tests", "sigrok_dac.sh")
    if not (os.path.exists(decoder) and os.path.exists(os.path.join(ROOT, "tests", "cases", VCD_CASE))):
        report("sigrok_dac", False, "tests/sigrok_dac.sh or tests/cases/%s is missing" % VCD_CASE)
    else:
        proc = subprocess.run(["bash", decoder, os.path.join(vcd_dir, "dac.vcd"),
                               os.path.join(vcd_dir, "dac_words_model.txt")],
                              capture_output=True, text=True, check=False)
        lines = (proc.stdout + proc.stderr).strip().splitlines()
        detail = lines[-1] if lines else "no output"
        report("sigrok_dac", proc.returncode == 0, re.sub(r"^(PASS|FAIL) sigrok_dac: ", "", detail))


def run_param_sets(cases, errors):
    """At each other parameter set: the directed cases that apply, then its
    random programs; every case compared with the model on every cycle."""
    for name, setup in PARAM_SETS.items():
        params = setup["params"]
        phase("%s: %s" % (name, ", ".join("%s %d" % item for item in params.items())))
        if errors.get("obj_" + name):
            report("build_" + name, False, errors["obj_" + name])
            report("directed_" + name, False, "not run: no build")
            report("random_" + name, False, "not run: no build")
            continue
        sim = os.path.join(BUILD, "obj_" + name, "tb_sim")
        run = []
        for path in cases:
            case = os.path.splitext(os.path.basename(path))[0]
            sets, reason = EXCLUDED_AT_SETS.get(case, ((), ""))
            if name in sets:
                print("  not run at %s: %s (%s)" % (name, case, reason))
            else:
                run.append(path)
        outcome, logs = run_cases(name + "_directed", run, 1, sim=sim)
        passed = 0
        for path in run:
            case = os.path.splitext(os.path.basename(path))[0]
            ok, detail = outcome.get(case, (False, "no result"))
            passed += ok
            if not ok:
                print(first_failure(logs.get(case, ""), case))
                print("MISS %s at %s: %s" % (case, name, detail))
        report("directed_" + name, passed == len(run) and bool(run),
               "%d of %d directed cases pass, %d not run (default timing)"
               % (passed, len(run), len(cases) - len(run)))
        gen_args = ["--conv-cycles", str(params["CONV_CYCLES"]),
                    "--dac-frame-len", str(params["DAC_FRAME_LEN"]),
                    "--dac-div", str(params["DAC_DIV"]), "--fine-div", str(params["FINE_DIV"])]
        run_random("random_" + name, setup["seeds"], RANDOM_PER_SET, sim, gen_args)


def first_failure(text, name):
    """The bench's own report of the first mismatch, with its event log."""
    lines = text.splitlines()
    for index, line in enumerate(lines):
        if line.startswith("CASE %s:" % name):
            block = [line]
            for follow in lines[index + 1:]:
                if not follow.startswith("  "):
                    break
                block.append(follow)
            return "\n".join(block)
    return "  (no mismatch report from the bench)"


def run_random(label="random", seeds=None, total=RANDOM_TOTAL, sim=None, gen_args=()):
    """total random programs over the named seeds (the generator's own at the
    default parameters), written to BUILD/<label>/ and run on sim."""
    gen = os.path.join(ROOT, "tests", "gen", "elver_gen.py")
    if not os.path.exists(gen):
        report(label, False, "tests/gen/elver_gen.py is missing")
        return
    if seeds is None:
        try:
            spec = importlib.util.spec_from_file_location("elver_gen", gen)
            module = importlib.util.module_from_spec(spec)
            spec.loader.exec_module(module)
            seeds = module.SEEDS
            seeds = dict(seeds) if isinstance(seeds, dict) else {str(s): s for s in seeds}
        except Exception as exc:  # a generator that cannot be read is a failed check
            report(label, False, "cannot read the generator's seeds: %s" % exc)
            return
    out = os.path.join(BUILD, label)
    shutil.rmtree(out, ignore_errors=True)
    per_seed = total // len(seeds)
    for index, (name, seed) in enumerate(seeds.items()):
        count = per_seed + (total - per_seed * len(seeds) if index == 0 else 0)
        proc = subprocess.run([sys.executable, gen, "--seed", str(seed), "--count", str(count),
                               "--out", os.path.join(out, name)] + list(gen_args),
                              capture_output=True, text=True, check=False)
        if proc.returncode != 0:
            report(label, False, "generator failed on seed %s: %s"
                   % (name, proc.stderr.strip().splitlines()[-1:]))
            return
    paths = sorted(glob.glob(os.path.join(out, "*", "*.case")))
    if len(paths) < total:
        report(label, False, "generator wrote %d cases, %d wanted" % (len(paths), total))
        return
    outcome, logs = run_cases(label, paths, RANDOM_CHUNK, sim=sim)
    passed = 0
    for path in paths:
        name = os.path.splitext(os.path.basename(path))[0]
        ok, detail = outcome.get(name, (False, "no result"))
        passed += ok
        if not ok:
            print("MISS %s: %s" % (os.path.relpath(path, ROOT), detail))
    rate = passed / len(paths)
    report(label, rate >= RANDOM_PASS_RATE,
           "%d of %d match the model (%.2f%%, at least %.0f%% required)"
           % (passed, len(paths), 100.0 * rate, 100.0 * RANDOM_PASS_RATE))


def phase(text):
    print("-- %s (%.0f s)" % (text, time.time() - START), flush=True)


def finish():
    passed = sum(1 for _, ok, _ in results if ok)
    failed = len(results) - passed
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
