#!/usr/bin/env python3
"""Merges the coverage data of the last full test run and reports it per RTL file."""
import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
SHIPPED_LIST = os.path.join(ROOT, "rtl", "gyb_l2.f")
TESTS = os.path.join(ROOT, "dv", "tests.list")
KNOWN = os.path.join(ROOT, "dv", "coverage_known.tsv")
PLAN = os.path.join(ROOT, "doc", "verification.rst")
GOAL = 90.0  # percent of lines and of branches, per file
PROCEDURAL = re.compile(r"\b(always|always_ff|always_comb|always_latch|initial|function|task)\b")


def shipped_files():
    files = []
    with open(SHIPPED_LIST) as f:
        for line in f:
            line = line.split("//")[0].strip()
            if line and not line.startswith(("+", "-")):
                files.append(line)
    return files


def expected_tests():
    names = []
    with open(TESTS) as f:
        for line in f:
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                names.append((fields[0], fields[1], "#known" in line))
    return names


# Every point of the merged data, keyed without its instance path, so that a point counts as
# covered when any instance of its module covered it. Types: line, branch, user (cover
# properties) and covergroup (bins).
def read_points(path):
    points = {}
    with open(path) as f:
        for line in f:
            m = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not m:
                continue
            fields = dict(kv.split("\x02", 1) for kv in m.group(1).split("\x01") if "\x02" in kv)
            kind = fields.get("t", "")
            name = fields.get("o", "")
            if kind == "covergroup":
                name = fields.get("page", "").split("/")[-1] + "." + fields.get("h", "")
            key = (kind, os.path.normpath(fields.get("f", "")), int(fields.get("l", 0)),
                   fields.get("n", ""), name)
            points[key] = points.get(key, 0) + int(m.group(2))
    return points


# Files and cover points below the goal that the README lists as known issues, with the reason
def known_misses():
    known = {}
    if os.path.exists(KNOWN):
        with open(KNOWN) as f:
            for line in f:
                fields = line.rstrip("\n").split("\t")
                if fields[0] and not fields[0].startswith("#"):
                    known[fields[0]] = fields[1] if len(fields) > 1 else ""
    return known


# Cover point names of the test plan: the first column of its cover point tables
def plan_points():
    names = []
    with open(PLAN) as f:
        for line in f:
            m = re.match(r"\s*\* - ``(\w+)``\s*$", line)
            if m:
                names.append(m.group(1))
    return names


# Names of the cover points and covergroup bins that each test's own data hit
def hits_by_test(cov_dir):
    tests = {}
    for path in sorted(glob.glob(os.path.join(cov_dir, "*.dat"))):
        test = os.path.basename(path)[:-len(".dat")]
        for key, count in read_points(path).items():
            if key[0] in ("user", "covergroup") and count > 0:
                tests.setdefault(key[4], set()).add(test)
    return tests


# One line per cover point, hit or missed, then one verdict. A point of the plan that the
# data lacks, or a point that the plan does not list, fails like a miss.
def cover_points(points, known, partial, cov_dir):
    counts = {}
    where = {}
    for (kind, path, line, _, name), count in points.items():
        if kind not in ("user", "covergroup"):
            continue
        counts[name] = counts.get(name, 0) + count
        where.setdefault(name, set()).add(f"{path}:{line}")
    try:
        plan = plan_points()
    except OSError as err:
        print(f"FAIL coverage/cover-points (test plan unreadable: {err})")
        return 1
    if not plan:
        print("FAIL coverage/cover-points (the test plan lists no cover points)")
        return 1
    if not counts:
        print("FAIL coverage/cover-points (the benches define no cover points or covergroups)")
        return 1
    tests = hits_by_test(cov_dir)
    problems = []
    for name in sorted(set(plan) - set(counts)):
        problems.append(f"{name} is in the test plan but not in the coverage data")
    for name in sorted(set(counts) - set(plan)):
        problems.append(f"{name} ({', '.join(sorted(where[name]))}) is not in the test plan")
    for name in sorted(n for n in where if len(where[n]) > 1):
        problems.append(f"{name} is defined more than once ({', '.join(sorted(where[name]))})")
    missed = [n for n in plan if counts.get(n, 0) == 0 and n in counts]
    unlisted = [n for n in missed if "cover:" + n not in known]
    for name in plan:
        if name not in counts:
            continue
        if counts[name]:
            hit_by = sorted(tests.get(name, ()))
            shown = ", ".join(t.split(".", 1)[-1] for t in hit_by[:3])
            more = f" and {len(hit_by) - 3} more" if len(hit_by) > 3 else ""
            print(f"  hit    {name}: {counts[name]} times in {len(hit_by)} tests ({shown}{more})")
        elif "cover:" + name in known:
            print(f"  missed {name}: known issue, {known['cover:' + name]}")
        else:
            print(f"  missed {name}")
    for name in plan:
        if counts.get(name, 0) and "cover:" + name in known:
            print(f"  note: {name} is hit but dv/coverage_known.tsv still lists it")
    for text in problems:
        print(f"  error: {text}")
    ok = not missed and not problems
    print(f"{verdict(ok, partial, not unlisted and not problems)} coverage/cover-points "
          f"({len(plan) - len(missed) - len(set(plan) - set(counts))} of {len(plan)} hit)" +
          (" (misses are known issues)" if missed and not unlisted and not problems else ""))
    return int(bool(unlisted or problems))


def verdict(ok, partial, known=False):
    if partial:
        return "  partial:"
    return "PASS" if ok else ("XFAIL" if known else "FAIL")


# Lines between `ifndef SYNTHESIS and its `endif hold checker code for the assertions, which is
# not shipped; a branch there is taken only when an assertion would fail.
def checker_lines(path):
    lines = set()
    depth = 0  # nesting inside a checker region, 0 outside
    for num, text in enumerate(open(os.path.join(ROOT, path)), start=1):
        word = text.strip().split()[:1]
        if depth:
            lines.add(num)
            if word and word[0] in ("`ifdef", "`ifndef"):
                depth += 1
            elif word and word[0] == "`endif":
                depth -= 1
        elif text.strip().startswith("`ifndef SYNTHESIS"):
            depth = 1
            lines.add(num)
    return lines


def pct(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    p = argparse.ArgumentParser()
    p.add_argument("--build", default=os.path.join(ROOT, "build", "sim"))
    args = p.parse_args()
    cov_dir = os.path.join(args.build, "cov")

    # The data must come from an instrumented run of the whole list
    problems = []
    stamp = os.path.join(args.build, "top", "build.stamp")
    if not os.path.exists(stamp) or "--coverage-line" not in open(stamp).read():
        problems.append("the benches were not built with coverage (make test COVERAGE=1)")
    filt = os.path.join(args.build, "run.filter")
    if not os.path.exists(filt) or open(filt).read().strip():
        problems.append("the last test run was not the whole list")
    missing = []
    for bench, name, _ in expected_tests():
        result = os.path.join(args.build, f"{bench}.{name}.verdict")
        data = os.path.join(cov_dir, f"{bench}.{name}.dat")
        if not os.path.exists(result):
            missing.append(f"{bench}/{name} did not run")
        elif open(result).read().strip() == "PASS" and not os.path.exists(data):
            missing.append(f"{bench}/{name} left no data")
    partial = bool(problems or missing)
    if partial:
        # Figures of a partial run are shown for information only
        print("FAIL coverage (" + "; ".join(problems + missing[:5]) +
              (f"; {len(missing) - 5} more" if len(missing) > 5 else "") + ")")

    data = sorted(glob.glob(os.path.join(cov_dir, "*.dat")))
    if not data:
        print("FAIL coverage (no coverage data)")
        return 1
    merged = os.path.join(args.build, "coverage.dat")
    annotated = os.path.join(args.build, "annotated")
    try:
        subprocess.run(["verilator_coverage", "--write", merged] + data, check=True,
                       capture_output=True, text=True)
        subprocess.run(["verilator_coverage", "--annotate", annotated, merged], check=True,
                       capture_output=True, text=True)
    except (OSError, subprocess.CalledProcessError) as err:
        print(f"FAIL coverage (verilator_coverage: {err})")
        return 1
    print(f"  coverage: {len(data)} passing tests merged, annotated sources in {annotated}")

    points = read_points(merged)
    known = known_misses()
    failed = int(partial)
    total = {"line": [0, 0], "branch": [0, 0]}
    for path in shipped_files():
        unit = os.path.splitext(os.path.basename(path))[0]
        figures = {}
        skip = checker_lines(path)
        for kind in ("line", "branch"):
            counts = [v for k, v in points.items()
                      if k[0] == kind and k[1] == path and k[2] not in skip]
            figures[kind] = (sum(1 for v in counts if v > 0), len(counts))
            total[kind][0] += figures[kind][0]
            total[kind][1] += figures[kind][1]
        if not figures["line"][1] and not figures["branch"][1]:
            # Verilator counts procedural code only: a package or a module of continuous
            # assignments and instances has nothing to count
            if path.endswith("_pkg.sv") or not PROCEDURAL.search(open(os.path.join(ROOT, path)).read()):
                print(f"  coverage/{unit}: no line or branch points (package, or assignments and instances only)")
            else:
                print(f"{verdict(False, partial)} coverage/{unit} (no coverage data)")
                failed += 1
            continue
        (lh, lf), (bh, bf) = figures["line"], figures["branch"]
        ok = pct(lh, lf) >= GOAL and pct(bh, bf) >= GOAL
        failed += not ok and unit not in known
        branches = f"{pct(bh, bf):.1f}% ({bh}/{bf})" if bf else "none"
        print(f"{verdict(ok, partial, unit in known)} coverage/{unit} lines {pct(lh, lf):.1f}% "
              f"({lh}/{lf}) branches {branches}" + (" (known issue)" if not ok and unit in known else ""))
    (lh, lf), (bh, bf) = total["line"], total["branch"]
    print(f"  coverage total: lines {pct(lh, lf):.1f}% ({lh}/{lf}), branches {pct(bh, bf):.1f}% "
          f"({bh}/{bf}), goal {GOAL:.0f}% of each per file")

    failed += cover_points(points, known, partial, cov_dir)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
