#!/usr/bin/env python3
# Coverage of the shipped builds

import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
ARMS = ("if", "elsif", "else", "case")
KNOWN_FILE = "dv/known_failing.txt"
EXCLUSION_FILE = "dv/coverage_exclusions.txt"

results = []


def check(name, passed, figure, known):
    if passed:
        results.append("PASS " + name)
    elif name in known:
        results.append(f"KNOWN {name}: {figure} ({KNOWN_FILE})")
    else:
        results.append(f"FAIL {name}: {figure}")


def rel(path):
    return os.path.relpath(os.path.abspath(path))


def read_data(path):
    records = []
    with open(path, encoding="utf-8", errors="surrogateescape") as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", text)
            if not match:
                sys.exit(f"coverage: {path}:{number}: line not understood")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            records.append((fields, int(match.group(2)), text))
    return records


def merge(out, inputs):
    run = subprocess.run(["verilator_coverage", "--write", out] + inputs,
                         capture_output=True, text=True)
    if run.returncode != 0 or not os.path.isfile(out):
        sys.exit(f"coverage: verilator_coverage --write {out} failed:\n{run.stdout}{run.stderr}")
    return read_data(out)


# Map a record to its metrics and a key that is the same in every elaboration
def classify(fields):
    kind = fields.get("t")
    key = (rel(fields["f"]), int(fields["l"]), fields.get("n"), fields.get("o"))
    if kind == "line":
        return ["line", "branch"] if fields.get("o") in ARMS else ["line"], key
    if kind == "branch":
        return ["branch"], key
    if kind == "user":
        return ["cover"], key
    if kind == "covergroup":
        return ["cover"], key + (fields.get("h"), fields.get("bin"))
    return [], key


def read_exclusions():
    excluded = defaultdict(set)
    bins = defaultdict(dict)
    problems = []
    with open(EXCLUSION_FILE, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            if text.startswith("#") or not text.strip():
                continue
            parts = [part.strip() for part in text.split(" | ", 2)]
            if len(parts) != 3 or not all(parts):
                problems.append(f"{EXCLUSION_FILE}:{number}: needs file | pattern | reason")
                continue

            # Cover bins name their builds, because a bin can be reachable in one build only
            if parts[0].startswith("cover "):
                builds = parts[0].split()[1:]
                unknown = [b for b in builds if not os.path.isfile(f"rtl/lmg_{b}.f")]
                if not builds or unknown:
                    problems.append(f"{EXCLUSION_FILE}:{number}: unknown builds {' '.join(unknown)}")
                for build in builds:
                    bins[build][parts[1]] = number
                continue

            paths, pattern, _ = parts
            start, _, end = pattern.partition(" ... ")
            matched = False
            for path in sorted(glob.glob(paths)):
                found, inside = lines_matching(path, start, end)
                if inside:
                    problems.append(f"{EXCLUSION_FILE}:{number}: range left open in {path}")
                matched = matched or bool(found)
                excluded[rel(path)] |= found
            if not matched:
                problems.append(f"{EXCLUSION_FILE}:{number}: {pattern} matches nothing in {paths}")
    return excluded, bins, problems


# Line numbers that match a pattern, or that lie in a range from a start to an end pattern
def lines_matching(path, start, end):
    found = set()
    inside = False
    with open(path, encoding="utf-8") as source:
        for number, line in enumerate(source, 1):
            if not inside and re.search(start, line):
                inside = bool(end)
                found.add(number)
            elif inside:
                found.add(number)
                inside = not re.search(end, line)
    return found, inside


def build_files(build):
    with open(f"rtl/lmg_{build}.f", encoding="utf-8") as listing:
        return {rel(line.strip()) for line in listing
                if line.strip() and not line.startswith(("+", "-", "//"))}


def measure(build, names, logs, out, known, known_tests, excluded, bins, problems):
    top = [n for n in names if n.startswith(f"top_{build}_")]
    units = [n for n in names if n.startswith("unit_")]
    missing = [n for n in top + units if not os.path.isfile(f"{logs}/{n}.dat")]
    excused = [n for n in missing if n in known_tests]
    unexcused = [n for n in missing if n not in known_tests]
    print(f"coverage: {build} build, {len(top)} top-level and {len(units)} unit tests, "
          f"{len(missing)} without data")
    for name in excused:
        print(f"coverage:   no data from {name}, a known failing test, so its coverage is not counted")
    for name in unexcused:
        print(f"coverage:   no data from {name}")
    top_found = [f"{logs}/{n}.dat" for n in top if n not in missing]
    unit_found = [f"{logs}/{n}.dat" for n in units if n not in missing]
    check(f"coverage_{build}_data", not unexcused and top_found,
          f"{len(unexcused)} of {len(top) + len(units)} data files missing", set())
    if not top_found:
        for metric in ("line", "branch", "cover"):
            check(f"coverage_{build}_{metric}", False, "no top-level data", known)
        return

    # Merge the top-level data and the unit data
    os.makedirs(f"{out}/{build}", exist_ok=True)
    top_records = merge(f"{out}/{build}/top.dat", top_found)
    unit_records = merge(f"{out}/{build}/unit.dat", unit_found) if unit_found else []

    # Points come from the top-level data, hits from every test at the same place
    files = build_files(build)
    points = defaultdict(dict)
    for fields, _, _ in top_records:
        metrics, key = classify(fields)
        for metric in metrics:
            if metric == "cover" or (key[0] in files and key[1] not in excluded[key[0]]):
                points[metric][key] = False
    kept = []
    for fields, count, text in top_records + unit_records:
        metrics, key = classify(fields)
        if any(key in points[metric] for metric in metrics):
            for metric in metrics:
                if key in points[metric] and count > 0:
                    points[metric][key] = True
            if fields.get("t") in ("line", "branch"):
                kept.append(text)

    # Annotated sources of the points counted
    with open(f"{out}/{build}/rtl.dat", "w", encoding="utf-8", errors="surrogateescape") as data:
        data.write("# SystemC::Coverage-3\n" + "".join(kept))
    with open(f"{out}/{build}/annotate.log", "w", encoding="utf-8") as log:
        run = subprocess.run(["verilator_coverage", "--annotate-all", "--annotate",
                              f"{out}/{build}/annotate", f"{out}/{build}/rtl.dat"],
                             stdout=log, stderr=subprocess.STDOUT)
    if run.returncode != 0:
        sys.exit(f"coverage: verilator_coverage --annotate failed, see {out}/{build}/annotate.log")

    # Figures and the files with the most missed points
    missed = defaultdict(lambda: [0, 0])
    for column, metric in enumerate(("line", "branch")):
        total = len(points[metric])
        hit = sum(points[metric].values())
        figure = 100.0 * hit / total if total else 0.0
        print(f"coverage: {build} {metric}: {figure:.1f}% ({hit} of {total} points)")
        check(f"coverage_{build}_{metric}", total and figure >= TARGET,
              f"{figure:.1f}%, target {TARGET:.0f}%", known)
        for key, was_hit in points[metric].items():
            if not was_hit:
                missed[key[0]][column] += 1
    print(f"coverage: {build} files with the most missed points (line, branch), "
          f"annotated in {out}/{build}/annotate")
    for path, (line, branch) in sorted(missed.items(), key=lambda item: -sum(item[1]))[:10]:
        print(f"coverage:   {path:36s} {line:5d} {branch:5d}")

    # Excluded bins leave the count, and each must exist in the build and never be hit
    cover = points["cover"]
    for name, number in sorted(bins[build].items()):
        keys = [key for key in cover if len(key) > 4 and key[4] == name]
        if not keys:
            problems.append(f"{EXCLUSION_FILE}:{number}: bin {name} not found in the {build} build")
        for key in keys:
            if cover.pop(key):
                problems.append(f"{EXCLUSION_FILE}:{number}: excluded bin {name} was hit in the {build} build")
            else:
                print(f"coverage:   excluded: {key[0]}:{key[1]} {name}")

    # Every other cover point and covergroup bin must be hit
    never = sorted(key for key, was_hit in cover.items() if not was_hit)
    print(f"coverage: {build} cover points: {len(cover) - len(never)} of {len(cover)} hit")
    for key in never:
        print(f"coverage:   never hit: {key[0]}:{key[1]} {key[4] if len(key) > 4 else 'cover property'}")
    check(f"coverage_{build}_cover", cover and not never,
          f"{len(never)} of {len(cover)} cover points never hit" if cover
          else "no cover points in the data", known)


def main():
    if len(sys.argv) < 5:
        sys.exit("usage: dv/coverage.py TEST_LIST LOG_DIR OUT_DIR BUILD...")
    test_list, logs, out = (os.path.abspath(path) for path in sys.argv[1:4])
    builds = sys.argv[4:]
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

    with open(test_list, encoding="utf-8") as listing:
        names = [line.split()[0] for line in listing if line.strip() and not line.startswith("#")]
    with open(KNOWN_FILE, encoding="utf-8") as table:
        listed = [line.split()[0] for line in table if line.strip() and not line.startswith("#")]
    known = {name for name in listed if name.startswith("coverage_")}

    # Exclusions must each match a whole range of their file or a bin of their build
    excluded, bins, problems = read_exclusions()
    for build in builds:
        measure(build, names, logs, out, known, set(listed), excluded, bins, problems)
    for problem in problems:
        print("coverage: " + problem)
    check("coverage_exclusions", not problems, f"{len(problems)} bad exclusions", set())

    print("\n".join(results))
    sys.exit(1 if any(line.startswith("FAIL") for line in results) else 0)


if __name__ == "__main__":
    main()
