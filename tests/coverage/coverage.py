#!/usr/bin/env python3
"""elver-seq code and test-plan coverage: builds the top-level bench, every
unit bench and the system-top bench with Verilator line and user coverage,
runs the directed cases, a subset of the random programs, the unit benches
and every system scenario, merges the data files with verilator_coverage and
checks line, branch and cover-point figures."""

import argparse
import concurrent.futures
import glob
import importlib.util
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
OUT = os.path.join(ROOT, "build", "coverage")
EXCLUSIONS = os.path.join(ROOT, "tests", "coverage", "exclusions.txt")
LINE_MIN = 90.0
BRANCH_MIN = 90.0
# Random programs per named seed: the first ones of each seed of make test.
RANDOM_PER_SEED = 100
# --coverage-line gives statement blocks, if/else arms, case items and both
# arms of every ternary (page v_branch); points merge over instances.
COV_FLAGS = ["--coverage-line", "--coverage-user"]
# Only the test-plan checker's points are the test plan.
PLAN_SCOPE = ".u_cover_chk."

spec = importlib.util.spec_from_file_location("run_tests", os.path.join(ROOT, "tests", "run_tests.py"))
runner = importlib.util.module_from_spec(spec)
spec.loader.exec_module(runner)
read_filelist = runner.read_filelist
failures = []
START = time.time()


def phase(text):
    print("-- %s (%.0f s)" % (text, time.time() - START), flush=True)


def fail(text):
    failures.append(text)
    print("FAIL " + text, flush=True)


def coverage_config():
    """Only the RTL and its bound checkers are instrumented: coverage of the
    benches would only lengthen the builds (about threefold for the largest)."""
    path = os.path.join(OUT, "coverage_off.vlt")
    with open(path, "w", encoding="ascii") as vlt:
        vlt.write('`verilator_config\ncoverage_off -file "%s/*"\n' % os.path.join(ROOT, "tests"))
    return path


def verilate(top, sources, obj, jobs, extra):
    cmd = (["verilator", "--binary", "--timing", "-j", str(jobs), "--top-module", top,
            "--timescale", "1ps/1ps", "--x-initial", "unique", "--x-assign", "unique",
            "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style"] + COV_FLAGS + extra
           + ["-Mdir", obj, "-o", top] + sources)
    os.makedirs(obj, exist_ok=True)
    with open(os.path.join(obj, "build.log"), "w", encoding="utf-8") as log:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, check=False)
    exe = os.path.join(obj, top)
    return exe if proc.returncode == 0 and os.path.exists(exe) else None


def top_sources():
    sources = read_filelist(os.path.join(ROOT, "rtl", "elver.f"))
    sources += read_filelist(os.path.join(ROOT, "rtl", "checkers", "checkers.f"))
    sources += read_filelist(os.path.join(ROOT, "tests", "tb", "tb.f"))
    return sources + [os.path.join(ROOT, "tests", "model", "elver_model.c")]


def build_all(jobs):
    """The top bench as tests/run_tests.py builds it, and every unit bench;
    returns {bench: (exe, sources)}."""
    model_inc = "-I" + os.path.join(ROOT, "tests", "model")
    config = coverage_config()
    builds = {"tb_top": ("tb_top", top_sources(),
                         [config, "--no-sched-zero-delay", "-CFLAGS", "-O2", "-CFLAGS", model_inc])}
    for flist in sorted(glob.glob(os.path.join(ROOT, "tests", "unit", "*.f"))):
        name = os.path.splitext(os.path.basename(flist))[0]
        builds[name] = (name, read_filelist(flist), [config, "-CFLAGS", "-O1"])
    # The system-top bench: one build, one run per scenario (run_all).
    builds[runner.SYS_NAME] = (runner.SYS_NAME, read_filelist(runner.SYS_LIST),
                               [config, "-CFLAGS", "-O1"])
    result = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs // 2)) as pool:
        futures = {}
        # Largest source lists first, so that the long builds start at once.
        for name, (top, sources, extra) in sorted(builds.items(), key=lambda b: -len(b[1][1])):
            missing = [s for s in sources if not s.startswith("+") and not os.path.exists(s)]
            if missing:
                fail("%s: missing sources %s" % (name, " ".join(missing)))
                continue
            obj = os.path.join(OUT, "obj", name)
            # The top bench is the long build; the unit benches share the rest.
            threads = max(2, jobs // 2) if name == "tb_top" else 2
            futures[name] = pool.submit(verilate, top, sources, obj, threads, extra)
        for name in sorted(futures):
            exe = futures[name].result()
            if exe is None:
                fail("%s: verilator build failed, see build/coverage/obj/%s/build.log" % (name, name))
            else:
                result[name] = (exe, builds[name][1])
    return result


def run_one(job):
    name, cmd, dat, expect = job
    if os.path.exists(dat):
        os.remove(dat)
    try:
        proc = subprocess.run(cmd + ["+verilator+coverage+file+" + dat], capture_output=True,
                              text=True, check=False, timeout=900)
        text = proc.stdout + proc.stderr
    except subprocess.TimeoutExpired:
        return name, False, "time-out", dat
    passed = proc.returncode == 0 and re.search(r"^PASS %s\b" % re.escape(expect), text, re.M)
    detail = "" if passed else (" | ".join(l for l in text.splitlines() if "FAIL" in l or "rror" in l)
                                [:300] or "exit %d" % proc.returncode)
    if not os.path.exists(dat):
        return name, False, "no coverage data written (exit %d) %s" % (proc.returncode, detail), dat
    return name, bool(passed), detail, dat


def run_all(exes, jobs, per_seed):
    dats = os.path.join(OUT, "dat")
    os.makedirs(dats, exist_ok=True)
    rand = ["+verilator+rand+reset+2"]
    jobs_list = []
    for name, (exe, _) in exes.items():
        if name == runner.SYS_NAME:
            # The listing run writes its (empty) coverage data out of the way.
            scenarios = runner.sys_scenarios(
                exe, ["+verilator+coverage+file+" + os.path.join(dats, "list_%s.dat" % name)])
            if not scenarios:
                fail("%s: the bench lists no scenario" % name)
            for scenario in scenarios:
                full = "%s:%s" % (name, scenario)
                jobs_list.append(("unit " + full, [exe, "+scenario=" + scenario] + rand
                                  + ["+verilator+seed+7"],
                                  os.path.join(dats, "unit_%s_%s.dat" % (name, scenario)), full))
        elif name != "tb_top":
            jobs_list.append(("unit " + name, [exe] + rand + ["+verilator+seed+7"],
                              os.path.join(dats, "unit_%s.dat" % name), name))
    if "tb_top" in exes:
        sim = exes["tb_top"][0]
        cases = sorted(glob.glob(os.path.join(ROOT, "tests", "cases", "*.case")))
        gen = os.path.join(ROOT, "tests", "gen", "elver_gen.py")
        genspec = importlib.util.spec_from_file_location("elver_gen", gen)
        genmod = importlib.util.module_from_spec(genspec)
        genspec.loader.exec_module(genmod)
        randoms = []
        for seed_name, seed in genmod.SEEDS.items():
            folder = os.path.join(OUT, "random", seed_name)
            for old in glob.glob(os.path.join(folder, "*.case")):
                os.remove(old)
            proc = subprocess.run([sys.executable, gen, "--seed", str(seed), "--count",
                                   str(per_seed), "--out", folder], capture_output=True, text=True,
                                  check=False)
            if proc.returncode:
                fail("random: the generator failed on seed %s: %s"
                     % (seed_name, proc.stderr.strip()[-200:]))
            randoms += sorted(glob.glob(os.path.join(folder, "*.case")))
        if len(randoms) < per_seed * len(genmod.SEEDS):
            fail("random: the generator wrote %d cases, %d wanted"
                 % (len(randoms), per_seed * len(genmod.SEEDS)))
        for index, path in enumerate(cases + randoms):
            case = os.path.splitext(os.path.basename(path))[0]
            kind = "case" if index < len(cases) else "random"
            jobs_list.append(("%s %s" % (kind, case),
                              [sim, "+case=" + path] + rand + ["+verilator+seed+%d" % (1000 + index)],
                              os.path.join(dats, "%s_%s_%d.dat" % (kind, case, index)), case))
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for name, passed, detail, dat in pool.map(run_one, jobs_list):
            results.append((name, passed, detail, dat))
    return results


def parse_points(path):
    """Every point of a verilator_coverage data file as (fields, count)."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for line in data:
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if match:
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                              if "\x02" in item)
                points.append((fields, int(match.group(2))))
    return points


def source_lines(spec_text):
    lines = set()
    for part in spec_text.split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        elif part.strip():
            lines.add(int(part))
    return lines


def rtl_files():
    """Every file of every file list under rtl/, the checkers excluded."""
    files = []
    for flist in sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.f"), recursive=True)):
        if os.path.relpath(flist, ROOT).startswith("rtl/checkers/"):
            continue
        for path in read_filelist(flist):
            rel = os.path.relpath(path, ROOT)
            if rel.startswith("rtl/") and not rel.startswith("rtl/checkers/") and rel not in files:
                files.append(rel)
    return files


def read_exclusions():
    """One exclusion a line: FILE | KIND | SOURCE TEXT | REASON."""
    rules = []
    with open(EXCLUSIONS, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = [p.strip() for p in line.split("|")]
            if len(parts) != 4 or not all(parts):
                fail("exclusions.txt line %d does not parse" % number)
                continue
            rules.append({"file": parts[0], "kind": parts[1], "text": parts[2],
                          "reason": parts[3], "line": number, "hits": 0})
    return rules


def logic_kind(rel):
    """None for declarations and wiring only; else what holds logic."""
    with open(os.path.join(ROOT, rel), encoding="utf-8") as src:
        code = re.sub(r"//.*", "", src.read())
    if not re.search(r"\b(always\w*|initial|function|task)\b|\?", code):
        return None
    if re.match(r"\s*package\b", code):
        # Verilator 5.052 places no coverage point in a package's functions.
        return "package functions, which Verilator's coverage does not instrument: not measured"
    return "logic, but no bench reaches a coverage point of it"


def plan_name(hier):
    name = hier.split(PLAN_SCOPE, 1)[1]
    return name.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")


def plan_hits(results):
    """The runs that reach each test-plan point: directed cases first, then
    unit benches, then random programs. All of them go to plan_hits.txt."""
    order = {"case": 0, "unit": 1, "random": 2}
    hits = {}
    for name, _, _, dat in sorted(results, key=lambda r: order[r[0].split()[0]]):
        if not os.path.exists(dat):
            continue
        for fields, count in parse_points(dat):
            hier = fields.get("h", "")
            if count and fields.get("t") == "user" and PLAN_SCOPE in hier:
                hits.setdefault(plan_name(hier), []).append(name)
    with open(os.path.join(OUT, "plan_hits.txt"), "w", encoding="utf-8") as out:
        for point in sorted(hits):
            out.write("%s: %s\n" % (point, ", ".join(hits[point])))
    return {point: runs[0] for point, runs in hits.items()}


def report(merged, built_by, first):
    points = parse_points(merged)
    files = rtl_files()
    rules = read_exclusions()
    texts = {}
    # Code points of one source position merge over instances and benches.
    code = {}
    plan = {}
    for fields, count in points:
        rel = os.path.relpath(os.path.join(ROOT, fields.get("f", "")), ROOT)
        hier = fields.get("h", "")
        if fields.get("t") == "user" and PLAN_SCOPE in hier:
            name = plan_name(hier)
            plan[name] = plan.get(name, 0) + count
            continue
        if rel not in files or fields.get("t") not in ("line", "branch"):
            continue
        key = (rel, fields.get("l"), fields.get("n"), fields.get("o"), fields.get("t"))
        entry = code.setdefault(key, {"count": 0, "lines": source_lines(fields.get("S", ""))})
        entry["count"] += count
    for (rel, line, _, kind, _), entry in code.items():
        if rel not in texts:
            with open(os.path.join(ROOT, rel), encoding="utf-8") as src:
                texts[rel] = src.read().splitlines()
        near = [texts[rel][n - 1] for n in entry["lines"] | {int(line)} if 0 < n <= len(texts[rel])]
        entry["excluded"] = None
        for rule in rules:
            if rule["file"] == rel and rule["kind"] == kind and any(rule["text"] in t for t in near):
                rule["hits"] += 1
                entry["excluded"] = rule
    for rule in rules:
        if rule["hits"] == 0:
            fail("exclusion on exclusions.txt line %d matches no coverage point" % rule["line"])

    missed = []
    totals = [0, 0, 0, 0]
    print("\n%-28s %15s %15s  benches" % ("RTL file", "lines", "branches"))
    for rel in files:
        lines_all, lines_hit = set(), set()
        branches = hit = 0
        for (frel, line, _, kind, ptype), entry in code.items():
            if frel != rel or entry["excluded"]:
                continue
            lines_all |= entry["lines"]
            if entry["count"]:
                lines_hit |= entry["lines"]
            if ptype == "branch" or kind != "block":
                branches += 1
                hit += entry["count"] > 0
            if not entry["count"]:
                missed.append("%s:%s %s" % (rel, line, kind))
        benches = ",".join(sorted(b for b, srcs in built_by.items() if rel in srcs)) or "-"
        if not lines_all and not branches:
            if benches == "-":
                fail("%s: built by no bench, no coverage" % rel)
            elif logic_kind(rel):
                fail("%s: %s" % (rel, logic_kind(rel)))
            else:
                print("%-28s %15s %15s  %s" % (rel[4:], "no statements", "--", benches))
            continue
        totals = [totals[0] + len(lines_hit), totals[1] + len(lines_all), totals[2] + hit,
                  totals[3] + branches]
        print("%-28s %5d/%4d %5.1f%% %5d/%4d %5.1f%%  %s"
              % (rel[4:], len(lines_hit), len(lines_all), pct(len(lines_hit), len(lines_all)),
                 hit, branches, pct(hit, branches), benches))
    line_pct, branch_pct = pct(totals[0], totals[1]), pct(totals[2], totals[3])
    print("%-28s %5d/%4d %5.1f%% %5d/%4d %5.1f%%" % ("total", totals[0], totals[1], line_pct,
                                                     totals[2], totals[3], branch_pct))
    with open(os.path.join(OUT, "missed.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(sorted(missed)) + "\n")
    print("exclusions: %d rules, %d points (tests/coverage/exclusions.txt)"
          % (len(rules), sum(r["hits"] for r in rules)))
    if line_pct < LINE_MIN:
        fail("line coverage %.1f%% below %.0f%%" % (line_pct, LINE_MIN))
    if branch_pct < BRANCH_MIN:
        fail("branch coverage %.1f%% below %.0f%%" % (branch_pct, BRANCH_MIN))

    print("\ntest-plan cover points: %d" % len(plan))
    if not plan:
        fail("no test-plan cover point in the data (checker not bound?)")
    for name in sorted(plan):
        print("  %-40s %8d  %s" % (name, plan[name], first.get(name, "-")))
        if plan[name] == 0:
            fail("cover point never hit: %s" % name)


def pct(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="parallel simulations (default: all cores)")
    parser.add_argument("--random", type=int, default=RANDOM_PER_SEED,
                        help="random programs per named seed (default %d)" % RANDOM_PER_SEED)
    args = parser.parse_args()
    os.makedirs(OUT, exist_ok=True)
    for tool in ("verilator", "verilator_coverage"):
        if subprocess.run(["which", tool], capture_output=True, check=False).returncode:
            fail("missing tool: " + tool)
            return 1
    phase("building the benches with coverage")
    exes = build_all(args.jobs)
    phase("running")
    results = run_all(exes, args.jobs, args.random)
    phase("merging")
    randoms = [r for r in results if r[0].startswith("random ")]
    random_pass = sum(1 for r in randoms if r[1])
    for name, passed, detail, _ in results:
        if not passed and not (name.startswith("random ") and detail != "time-out"
                               and "no coverage data" not in detail):
            fail("%s: %s" % (name, detail))
        elif not passed:
            print("MISS %s: %s" % (name, detail))
    if randoms and random_pass < runner.RANDOM_PASS_RATE * len(randoms):
        fail("random: %d of %d match the model" % (random_pass, len(randoms)))
    print("ran %d unit benches, %d directed cases, %d random programs (%d match the model)"
          % (sum(r[0].startswith("unit ") for r in results),
             sum(r[0].startswith("case ") for r in results), len(randoms), random_pass))
    dats = [r[3] for r in results if os.path.exists(r[3])]
    merged = os.path.join(OUT, "merged.dat")
    proc = subprocess.run(["verilator_coverage", "--write", merged] + dats,
                          capture_output=True, text=True, check=False)
    if proc.returncode != 0 or not os.path.exists(merged):
        fail("verilator_coverage --write failed: " + proc.stderr.strip()[-300:])
        return 1
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(OUT, "annotate"), merged],
                   capture_output=True, check=False)
    built_by = {name: {os.path.relpath(s, ROOT) for s in srcs} for name, (_, srcs) in exes.items()}
    report(merged, built_by, plan_hits(results))
    phase("done")
    print("\ncoverage: %s" % ("FAIL, %d problems" % len(failures) if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
