#!/usr/bin/env python3
"""Deliberate test bugs: draws one-line RTL faults into mutants.tsv and runs them on copies."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
UNITS = os.path.join(ROOT, "dv", "mutants", "units.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in this order from a rotating start
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    (" < ", " <= "), (" > ", " >= "), (" + ", " - "), (" - ", " + "),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), (" & ", " | "), (" | ", " & "),
    ("!", ""), ("~", ""),
]
CONTROL = re.compile(r"valid|ready|state|grant|hit|pend|busy|free|credit|hold|retry|park|wake|"
                     r"last|done|cnt|count|full|empty|sel|req|ack|en\b|_we\b")
SKIP = re.compile(r"^\s*(//|input|output|logic|localparam|parameter|typedef|module|endmodule|import|"
                  r"assert|assume|cover|`|\$|function|endfunction|end|begin|case|default|for |genvar)")


def read_units():
    units = {}
    with open(UNITS) as f:
        for row in csv.reader(f, delimiter="\t"):
            if not row or row[0].startswith("#"):
                continue
            units[row[0]] = {"files": row[1].split(","), "test": row[2], "enabled": row[3] == "yes"}
    return units


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as f:
        return list(csv.DictReader(f, delimiter="\t"))


def in_assert_block(lines, idx):
    for j in range(idx, -1, -1):
        if "`ifndef SYNTHESIS" in lines[j]:
            return True
        if re.match(r"\s*`endif", lines[j]):
            return False
    return False


def candidates(path):
    lines = open(os.path.join(ROOT, path)).read().split("\n")
    out = []
    for i, text in enumerate(lines):
        code = text.split("//")[0]
        if not code.strip() or SKIP.match(code) or in_assert_block(lines, i):
            continue
        # Elaboration guards only stop a bad parameter value
        if i + 1 < len(lines) and "$error" in lines[i + 1]:
            continue
        if any(op in code for op, _ in OPERATORS):
            kind = "control" if CONTROL.search(code) else "data"
            out.append((path, i + 1, kind, code))
    return out


def mutate(code, row_id):
    ops = [(o, n) for o, n in OPERATORS if o in code]
    old, new = ops[row_id % len(ops)]
    return code.replace(old, new, 1)


def shuf(items, count, seed):
    text = "\n".join(str(i) for i in range(len(items)))
    src = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    with open("/tmp/gyb_mutant_seed", "wb") as f:
        f.write(src)
    res = subprocess.run(["shuf", "-n", str(count), "--random-source=/tmp/gyb_mutant_seed"],
                         input=text, capture_output=True, text=True, check=True)
    return [items[int(x)] for x in res.stdout.split()]


def draw(args):
    units = read_units()
    rows = read_table()
    next_id = max([int(r["id"]) for r in rows], default=0) + 1
    for name in args.units.split(","):
        unit = units[name]
        pool = [c for f in unit["files"] for c in candidates(f)]
        half = args.count // 2
        picked = shuf([c for c in pool if c[2] == "control"], args.count - half, args.seed)
        picked += shuf([c for c in pool if c[2] == "data"], half, args.seed)
        for path, line, kind, code in picked:
            rows.append({"id": str(next_id), "unit": name, "file": path, "line": str(line),
                         "kind": kind, "old": code.strip(), "new": mutate(code, next_id).strip(),
                         "test": unit["test"]})
            next_id += 1
    with open(TABLE, "w", newline="") as f:
        w = csv.DictWriter(f, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        w.writeheader()
        w.writerows(rows)


# Every mutant of a unit runs in one copy of the tree and one build folder: the copy gets its
# file back before the next mutant, and the bench rebuilds only the generated files that changed.
# A bench folder of the test run, built with the same options, seeds the unit's build folder.
def run_unit(unit, rows, build, seed):
    work = os.path.join(build, unit)
    tree = os.path.join(work, "tree")
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns("build", ".git"))
    for bench in sorted({test_filter(row).split()[0] for row in rows}):
        source = os.path.join(seed, bench) if seed else ""
        if source and os.path.exists(os.path.join(source, "build.stamp")):
            shutil.copytree(source, os.path.join(work, "build", bench), symlinks=True)
    results = []
    for row in rows:
        results.append(run_one(row, tree, os.path.join(work, "build")))
        shutil.copy2(os.path.join(ROOT, row["file"]), os.path.join(tree, row["file"]))
    return results


def run_one(row, tree, build):
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return "FAIL", "file no longer exists"
    lines = open(path).read().split("\n")
    idx = int(row["line"]) - 1
    if idx >= len(lines) or lines[idx].split("//")[0].strip() != row["old"]:
        # The line may have moved: take it where its text is unique
        found = [i for i, t in enumerate(lines) if t.split("//")[0].strip() == row["old"]]
        if not found:
            return "FAIL", "line no longer found in the file"
        idx = min(found, key=lambda i: abs(i - idx))
    lines[idx] = lines[idx].replace(row["old"], row["new"], 1)
    open(path, "w").write("\n".join(lines))
    # The first failing test kills the mutant; a hang fails at the time-out
    env = dict(os.environ, JOBS="1", BUILD_DIR=build,
               CCACHE_DIR=os.environ.get("CCACHE_DIR", os.path.join(ROOT, "build", "ccache")),
               STOP_AT_FAIL="1", TEST_TIMEOUT="300")
    start = time.time()
    res = subprocess.run([os.path.join(tree, "dv", "run_tests.sh"), test_filter(row)],
                         capture_output=True, text=True, env=env)
    out = res.stdout
    # Build and run times, for the CI log
    built = re.search(r"build-\S+: Verilator (\d+) s, C\+\+ (\d+) s", out)
    took = f"{time.time() - start:.0f} s" + (f", C++ {built.group(2)} s" if built else "")
    if "FAIL build-" in out:
        return "FAIL", "mutant does not build"
    if "wall-clock time-out" in out:
        return "FAIL", "test hit the wall-clock time-out, which is no kill"
    killer = re.search(r"^FAIL (\S+)", out, re.M)
    if killer:
        return "PASS", f"killed by {killer.group(1)}; {took}"
    if re.search(r"^PASS ", out, re.M):
        return "FAIL", f"survived; {took}"
    return "FAIL", "test did not run"


# A row whose test column ends in "#equivalent: <reason>" was shown by reading to change no
# behaviour; its survival is reported as a known failure with the reason, a kill as a pass.
def test_filter(row):
    return row["test"].split("#")[0].strip()


def equivalent(row):
    return "#equivalent" in row["test"]


def run(args):
    units = read_units()
    rows = [r for r in read_table() if units.get(r["unit"], {}).get("enabled")]
    skipped = sorted({r["unit"] for r in read_table()} - {r["unit"] for r in rows})
    if skipped:
        print(f"# mutants of {', '.join(skipped)} not run: those units' own tests do not pass yet")
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units.split(",")]
    if not rows:
        print("FAIL mutants (no enabled rows)")
        return
    # One unit per job, its mutants one after another on one thread; the units with the most
    # rows start first
    by_unit = {}
    for row in rows:
        by_unit.setdefault(row["unit"], []).append(row)
    order = sorted(by_unit, key=lambda u: -len(by_unit[u]))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {u: pool.submit(run_unit, u, by_unit[u], args.build, args.from_build)
                   for u in order}
        verdicts = {}
        for u in order:
            for row, result in zip(by_unit[u], futures[u].result()):
                verdicts[row["id"]] = result
    for row in rows:
        verdict, why = verdicts[row["id"]]
        if equivalent(row) and why.startswith("survived"):
            verdict, why = "XFAIL", row["test"].split("#", 1)[1].strip()
        print(f"{verdict} mutant-{row['id']} {row['unit']} {row['file']}:{row['line']} ({why})")
    sys.stdout.flush()


def main():
    p = argparse.ArgumentParser()
    sub = p.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--units", required=True)
    d.add_argument("--count", type=int, default=6)
    d.add_argument("--seed", default="gybe")
    r = sub.add_parser("run")
    r.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    r.add_argument("--jobs", type=int, default=2)
    r.add_argument("--units", default="", help="only these units, comma separated")
    r.add_argument("--from-build", default="", help="build folder of a test run to start from")
    args = p.parse_args()
    draw(args) if args.cmd == "draw" else run(args)


if __name__ == "__main__":
    main()
