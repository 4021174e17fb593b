#!/usr/bin/env python3
"""Coverage summary from a merged Verilator coverage file."""
import glob
import os
import re
import sys

TARGET = 90.0
UNITS = ("bn_ni_init", "bn_ni_tgt", "bn_cost", "bn_alloc", "bn_vlink", "bn_csr", "bn_inport",
         "bn_route", "bn_xbar_out", "bn_router", "bn_pwr")
UNIT_OF_FILE = {"bn_link_iso": "bn_pwr"}

merged_file, exclusion_file, cover_file, known_file, log_dir, report_dir = sys.argv[1:7]
failures = []
known_misses = []


def fail(message):
    failures.append(message)
    print("FAIL   " + message)


def unit_of(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    if stem in UNIT_OF_FILE:
        return UNIT_OF_FILE[stem]
    if path.startswith("rtl/lib/"):
        return "lib"
    for unit in UNITS:
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return stem


def product(path):
    return path.startswith("rtl/") and not path.startswith("rtl/chk/") and path.endswith(".sv")


def expand(span):
    lines = set()
    for part in span.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


# Read the known misses
known = {}
with open(known_file) as handle:
    for raw in handle:
        if raw.strip() and not raw.startswith("#"):
            key, _, reason = raw.strip().partition(" ")
            known[key] = reason


def miss(key, message):
    if key in known:
        known_misses.append(key)
        print(f"KNOWN  {message} [known miss: {known[key]}]")
    else:
        fail(message)


# Read the merged points and sum each one over its instances
point_re = re.compile(r"^C '(.*)' (\d+)$")
points = {}
with open(merged_file) as handle:
    for number, raw in enumerate(handle, 1):
        raw = raw.rstrip("\n")
        if raw.startswith("#") or not raw:
            continue
        match = point_re.match(raw)
        if not match:
            fail(f"{merged_file}:{number}: line not understood")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if not {"f", "l", "t"} <= fields.keys():
            fail(f"{merged_file}:{number}: point without file, line or type")
            continue
        key = (fields["t"], fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""),
               fields.get("S", fields["l"]))
        points[key] = points.get(key, 0) + int(match.group(2))

# Read the exclusions, each a file, a line, a range or a /pattern/, and a reason
exclusions = []
with open(exclusion_file) as handle:
    for number, raw in enumerate(handle, 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        parts = raw.rstrip("\n").split("\t")
        if len(parts) != 3 or not parts[2].strip():
            fail(f"{exclusion_file}:{number}: needs file, line or /pattern/ and a reason, tab separated")
            continue
        path, where, _ = parts
        if not os.path.isfile(path):
            fail(f"{exclusion_file}:{number}: {path} does not exist")
            continue
        with open(path) as source:
            text = source.read().split("\n")
        if where.startswith("/") and where.endswith("/") and len(where) > 2:
            pattern = re.compile(where[1:-1])
            lines = {i + 1 for i, line in enumerate(text) if pattern.search(line)}
        else:
            lines = expand(where)
        if not lines:
            fail(f"{exclusion_file}:{number}: {where} matches no line of {path}")
        exclusions.append((path, lines, number, [0]))


def excluded(path, line):
    for entry in exclusions:
        if entry[0] == path and line in entry[1]:
            entry[3][0] += 1
            return True
    return False


# Collect line and branch results per file
line_hits = {}
branches = {}
user_points = []
for (kind, path, line, column, comment, span), count in points.items():
    if kind == "user":
        user_points.append((path, line, comment, count))
        continue
    if not product(path):
        continue
    if kind == "line":
        for covered in expand(span):
            if excluded(path, covered):
                continue
            hits = line_hits.setdefault(path, {})
            hits[covered] = max(hits.get(covered, 0), count)
    elif kind == "branch":
        if excluded(path, line):
            continue
        branches.setdefault(path, []).append((line, column, comment, count))
    else:
        fail(f"{path}:{line}: unknown point type {kind}")

for path, lines, number, used in exclusions:
    if used[0] == 0:
        fail(f"{exclusion_file}:{number}: excludes no coverage point of {path}")

# Flag product files with procedural code but no points at all
unpointed = []
for path in sorted(glob.glob("rtl/**/*.sv", recursive=True)):
    if not product(path) or path in line_hits or path in branches:
        continue
    unpointed.append(path)
    with open(path) as source:
        code = re.sub(r"//.*", "", source.read())
        if re.search(r"^\s*always(_ff|_comb|_latch)?\b", code, re.M):
            miss(f"coverage/file/{path}", f"{path} has procedural code but no point in any coverage run")

print("files without a point (no statement block or ?: built): " + " ".join(unpointed))

# Write the uncovered lines and branches for review
os.makedirs(report_dir, exist_ok=True)
with open(os.path.join(report_dir, "uncovered.txt"), "w") as out:
    for path in sorted(set(line_hits) | set(branches)):
        for line, count in sorted(line_hits.get(path, {}).items()):
            if count == 0:
                out.write(f"{path}:{line}: line\n")
        for line, column, comment, count in sorted(branches.get(path, [])):
            if count == 0:
                out.write(f"{path}:{line}:{column}: branch {comment}\n")

# Sum per unit and in total
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


units = {}
for path in set(line_hits) | set(branches):
    entry = units.setdefault(unit_of(path), [0, 0, 0, 0])
    entry[0] += sum(1 for c in line_hits.get(path, {}).values() if c > 0)
    entry[1] += len(line_hits.get(path, {}))
    entry[2] += sum(1 for b in branches.get(path, []) if b[3] > 0)
    entry[3] += len(branches.get(path, []))

print()
print(f"{'unit':<14} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>9}")
totals = [0, 0, 0, 0]
for unit in sorted(units):
    entry = units[unit]
    totals = [a + b for a, b in zip(totals, entry)]
    print(f"{unit:<14} {entry[0]:>6}/{entry[1]:<6} {percent(entry[0], entry[1]):>6.1f}% "
          f"{entry[2]:>6}/{entry[3]:<6} {percent(entry[2], entry[3]):>8.1f}%")
line_total = percent(totals[0], totals[1])
branch_total = percent(totals[2], totals[3])
print(f"{'total':<14} {totals[0]:>6}/{totals[1]:<6} {line_total:>6.1f}% "
      f"{totals[2]:>6}/{totals[3]:<6} {branch_total:>8.1f}%")
print()

# Judge the totals against the target
if totals[1] == 0 or totals[3] == 0:
    fail("no line or branch point of the product RTL was read")
for name, figure in (("line", line_total), ("branch", branch_total)):
    verdict = "meets" if figure >= TARGET else "misses"
    print(f"{name} coverage {figure:.1f}% {verdict} the target of {TARGET:.0f}%")
    if figure < TARGET:
        miss(f"coverage/{name}", f"{name} coverage {figure:.1f}% is under {TARGET:.0f}%")

# Check every cover property of the checkers; the plan's own are judged below
print()
print("cover properties of the checkers")
plan_labels = set()
for path, line, comment, count in sorted(user_points):
    if path.startswith("dv/coverage/"):
        plan_labels.add(comment)
        continue
    label = "" if comment == "cover" else f" {comment}"
    print(f"  {count:>9}  {path}:{line}{label}")
    if count == 0:
        miss(f"coverage/cover/{path}:{line}", f"cover property at {path}:{line}{label} never hit")
if not user_points:
    fail("no cover property was read")

# Check the plan's cover points, each from a cover property label or a count in a test log
print()
print("test plan cover points")
with open("doc/verification.rst") as handle:
    planned = re.findall(r"^\s+\* - (CP-[A-Z0-9-]+)\s*$", handle.read(), re.M)
if not planned:
    fail("no cover point found in the test plan")
listed = set()
used_labels = set()
with open(cover_file) as handle:
    for number, raw in enumerate(handle, 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        parts = raw.rstrip("\n").split("\t")
        if len(parts) < 3:
            fail(f"{cover_file}:{number}: needs an ID, a source kind and a source")
            continue
        ident, kind, source = parts[:3]
        listed.add(ident)
        count = None
        if kind == "property":
            labels = source.split(",")
            used_labels.update(labels)
            counts = [c for p, _, o, c in user_points if o in labels]
            count = sum(counts) if counts else None
        elif kind == "log" and len(parts) == 4:
            found = []
            for path in glob.glob(os.path.join(log_dir, source + ".log")):
                with open(path) as log:
                    found += re.findall(parts[3], log.read())
            count = sum(int(value) for value in found) if found else None
        else:
            fail(f"{cover_file}:{number}: source kind {kind} not understood")
            continue
        if count is None:
            print(f"  {'missing':>9}  {ident} ({source})")
            miss(f"coverage/{ident}", f"{ident} is missing from the output ({source})")
        else:
            print(f"  {count:>9}  {ident} ({source})")
            if count == 0:
                miss(f"coverage/{ident}", f"{ident} never hit ({source})")

for label in sorted(plan_labels - used_labels):
    fail(f"cover property {label} in dv/coverage is not named in {cover_file}")
for ident in planned:
    if ident not in listed:
        print(f"  {'missing':>9}  {ident} (no source in {cover_file})")
        miss(f"coverage/{ident}", f"{ident} has no source in {cover_file}")

print()
print(f"{len(known_misses)} known misses")
print(f"{len(failures)} failures")
sys.exit(1 if failures else 0)
