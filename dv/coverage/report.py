#!/usr/bin/env python3
# Coverage report

import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

LIMIT = 90.0
ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
data = Path(sys.argv[1])
work = data / "merged"
work.mkdir(exist_ok=True)
problems = []


def fail(text):
    problems.append(text)
    print(f"coverage: FAIL {text}")


# Read the tests that fail on the design as it stands, by name or by name and seed
KNOWN = ROOT / "dv" / "known_failures.txt"
known = {line.split()[0] for line in KNOWN.read_text().splitlines()
         if line.strip() and not line.startswith("#")} if KNOWN.exists() else set()

# Read the runs of the last make test and check that each left its data. A listed known
# failure is reported as make test reports it, and its data is left out of the figures.
runs = defaultdict(list)
for line in (data / "runs.txt").read_text().splitlines():
    run, verdict = (line.split() + [""])[:2]
    if verdict != "pass" and (run in known or run.rsplit(".", 1)[0] in known):
        print(f"coverage: run {run} is a listed known failure ({verdict or 'no result'}), "
              "not counted")
    elif verdict != "pass":
        fail(f"run {run} did not pass ({verdict or 'no result'})")
    elif not (data / f"{run}.dat").exists():
        fail(f"run {run} left no coverage data")
    else:
        bench = run.split(".")[0] if run.startswith("top_") else "unit"
        runs[bench].append(data / f"{run}.dat")
print(f"coverage: {sum(len(v) for v in runs.values())} runs, "
      + ", ".join(f"{len(v)} of {k}" for k, v in sorted(runs.items())))


# Merge each testbench's runs with verilator_coverage and read the points back
def merge(name, files):
    target = work / f"{name}.dat"
    if not files:
        fail(f"no runs of {name}")
        return []
    subprocess.run(["verilator_coverage", "--write", str(target), *map(str, files)], check=True)
    found = []
    for line in target.read_text(encoding="latin-1").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if match:
            keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            found.append((keys, int(match.group(2))))
    return found


merged = {bench: merge(bench, runs[bench]) for bench in ("top_u", "top_t", "unit")}

# Read the exclusions: file, line or range, reason
exclusions = []
for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
    if not line.strip() or line.startswith("#"):
        continue
    fields = line.split(None, 2)
    match = re.fullmatch(r"(\d+)(?:-(\d+))?", fields[1]) if len(fields) == 3 else None
    if not match:
        fail(f"exclusion line {number} does not give a file, lines and a reason")
        continue
    first = int(match.group(1))
    exclusions.append((fields[0], first, int(match.group(2) or first), number))


def excluded(keys):
    line = int(keys["l"])
    for file, first, last, number in exclusions:
        if keys["f"] == file and first <= line <= last:
            return number
    return None


# Fold instances into source points: a point is hit when any instance of it was
def source_points(found, kind, files=None):
    hits = defaultdict(int)
    for keys, count in found:
        if keys.get("t") != kind or not keys.get("f", "").startswith("rtl/"):
            continue
        if files is not None and keys["f"] not in files:
            continue
        hits[(keys["f"], int(keys["l"]), keys.get("n", ""), keys.get("o", ""))] += count
    return hits


def rtl_files(list_file):
    return {line.strip() for line in (ROOT / list_file).read_text().splitlines()
            if line.strip().startswith("rtl/")}


scopes = [
    ("build U", merged["top_u"], rtl_files("rtl/gfh_u.f")),
    ("build T", merged["top_t"], rtl_files("rtl/gfh_t.f")),
    ("total", merged["top_u"] + merged["top_t"] + merged["unit"], None),
]
used = defaultdict(int)
missed = []
for name, found, files in scopes:
    figures = []
    for kind, label in (("line", "lines"), ("branch", "branches")):
        hits = source_points(found, kind, files)
        if not hits:
            fail(f"{name} has no {kind} points")
            continue
        counted = {point: count for point, count in hits.items()
                   if excluded({"f": point[0], "l": point[1]}) is None}
        for point, count in hits.items():
            number = excluded({"f": point[0], "l": point[1]})
            if number is not None:
                used[number] += 1
                if count and name == "total":
                    fail(f"exclusion line {number} covers {point[0]}:{point[1]}, "
                         f"which ran {count} times")
        covered = sum(1 for count in counted.values() if count)
        percent = 100.0 * covered / len(counted)
        figures.append(f"{label} {percent:.1f} percent ({covered} of {len(counted)}, "
                       f"{len(hits) - len(counted)} excluded)")
        if percent < LIMIT:
            fail(f"{name} {label} at {percent:.1f} percent, below {LIMIT:.0f}")
        if name == "total":
            missed += [f"{kind} {f}:{l} {o}" for (f, l, _, o), c in sorted(counted.items())
                       if not c]
    print(f"coverage: {name}: " + ", ".join(figures))
for file, first, last, number in exclusions:
    if not used[number]:
        fail(f"exclusion line {number} ({file} {first}-{last}) names no coverage point")
(work / "missed.txt").write_text("".join(f"{line}\n" for line in missed))
print(f"coverage: {len(missed)} points missed in total, listed in {work / 'missed.txt'}")

# List every cover point bin with its hits in each build. An ignore bin is listed with its
# hits but need not be hit, and an illegal bin must not be.
bins = defaultdict(lambda: [0, 0])
kinds = {}
for column, bench in enumerate(("top_u", "top_t")):
    for keys, count in merged[bench]:
        if keys.get("t") == "covergroup":
            group = keys["page"].split("/", 1)[1]
            name = f"{group}.{keys['h'].split('.', 1)[1]}"
            bins[name][column] += count
            kinds[name] = keys.get("bin_type", "")
if not bins:
    fail("no cover point data")
print(f"coverage: {'cover point':56} {'build U':>10} {'build T':>10}")
for name, (hits_u, hits_t) in sorted(bins.items()):
    if kinds[name] == "ignore":
        flag = "  ignored"
    elif kinds[name] == "illegal":
        flag = "  ILLEGAL" if hits_u + hits_t else "  illegal"
    else:
        flag = "" if hits_u + hits_t else "  UNHIT"
    print(f"coverage: {name:56} {hits_u:>10} {hits_t:>10}{flag}")
for name, counts in bins.items():
    if kinds[name] == "illegal" and sum(counts):
        fail(f"illegal bin {name} hit")
unhit = [name for name, counts in bins.items()
         if not sum(counts) and kinds[name] not in ("ignore", "illegal")]
if unhit:
    fail(f"{len(unhit)} of {len(bins)} cover points unhit")
else:
    print(f"coverage: every cover point hit, {len(bins)} bins of which "
          f"{sum(1 for k in kinds.values() if k in ('ignore', 'illegal'))} ignored or illegal")

print(f"coverage: {'FAIL' if problems else 'pass'}, {len(problems)} problems")
sys.exit(1 if problems else 0)
