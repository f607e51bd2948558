#!/usr/bin/env python3
import fnmatch
import glob
import os
import re
import subprocess
import sys

def rtl_files(path):
    files = set()
    for line in open(path):
        line = line.strip()
        if not line or line.startswith(("+", "-", "//", "#")):
            continue
        files.add(os.path.normpath(line))
    return files


def read_exclusions(path):
    rules = []
    for number, line in enumerate(open(path), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 3 or not all(fields):
            sys.exit(f"{path}:{number}: expected 'file | pattern | reason'")
        rules.append((fields[0], re.compile(fields[1]), fields[2], number))
    return rules


def read_points(path):
    points = []
    for line in open(path):
        if line.startswith("#"):
            continue
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match:
            sys.exit(f"{path}: unparsed line: {line.strip()}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def span(point):
    lines = set()
    for part in point.get("S", point["l"]).split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def merge(files, target):
    subprocess.run(["verilator_coverage", "--write", target] + files, check=True,
                   stdout=subprocess.DEVNULL)
    return read_points(target)


def main():
    if len(sys.argv) < 7:
        sys.exit("usage: report.py RUNS OUT EXCLUSIONS RTL_LIST LIMIT BUILD...")
    runs, out, exclusions_path, rtl_list, limit = sys.argv[1:6]
    builds = sys.argv[6:]
    limit = float(limit)
    rtl = rtl_files(rtl_list)
    rules = read_exclusions(exclusions_path)
    sources = {}
    failures = []

    # RUNS BY BUILD
    by_build = {build: [] for build in builds}
    for build_file in sorted(glob.glob(os.path.join(runs, "**", "build"), recursive=True)):
        data = os.path.join(os.path.dirname(build_file), "coverage.dat")
        if not os.path.exists(data):
            failures.append(f"no coverage data in {os.path.dirname(build_file)}")
            continue
        for build in open(build_file).read().split():
            if build not in by_build:
                failures.append(f"run of an unknown build {build} in {os.path.dirname(build_file)}")
                continue
            by_build[build].append(data)

    report = open(os.path.join(out, "report.txt"), "w")
    summary = []
    covers = {}
    rule_hits = {rule[3]: 0 for rule in rules}

    for build in builds:
        if not by_build[build]:
            failures.append(f"no runs of the {build} build")
            continue
        points = merge(by_build[build], os.path.join(out, f"{build}.dat"))

        # RTL POINTS, ONE PER SOURCE POSITION OVER ALL INSTANCES
        merged = {}
        for point in points:
            kind = point.get("t")
            if kind in ("user", "covergroup"):
                # A cover property is named by its checker instance and label, so the
                # unit and top-level benches add up. A bin is named by covergroup,
                # coverpoint and bin.
                name = point["h"] if kind == "covergroup" else ".".join(point["h"].split(".")[-2:])
                covers[name] = covers.get(name, 0) + point["count"]
                continue
            path = os.path.normpath(point["f"])
            if path not in rtl or kind not in ("line", "branch"):
                continue
            key = (path, point["l"], point.get("n"), kind, point["o"])
            if key in merged:
                merged[key]["count"] += point["count"]
            else:
                merged[key] = dict(point, f=path)

        # EXCLUSIONS
        # A rule that names a function header takes the whole function body.
        kept = []
        for point in merged.values():
            if point["f"] not in sources:
                sources[point["f"]] = open(point["f"]).read().split("\n")
            source = sources[point["f"]]
            number = int(point["l"])
            point["text"] = source[number - 1].strip()
            header = number
            while header > 1 and not re.match(r"\s*(end)?function\b", source[header - 1]):
                header -= 1
            enclosing = [source[number - 1]]
            if re.match(r"\s*function\b", source[header - 1]):
                enclosing.append(source[header - 1])
            rule = next((r for r in rules if fnmatch.fnmatch(point["f"], r[0])
                         and any(r[1].search(text) for text in enclosing)), None)
            if rule:
                rule_hits[rule[3]] += 1
            else:
                kept.append(point)

        # FIGURES
        line_hits = {}
        for point in kept:
            for number in span(point):
                key = (point["f"], number)
                line_hits[key] = line_hits.get(key, 0) + point["count"]
        branches = [point for point in kept if point["t"] == "branch"]
        lines_hit = sum(1 for count in line_hits.values() if count)
        branches_hit = sum(1 for point in branches if point["count"])
        line_share = 100.0 * lines_hit / max(len(line_hits), 1)
        branch_share = 100.0 * branches_hit / max(len(branches), 1)
        summary.append(f"{build:8s} {len(by_build[build]):3d} runs  lines {lines_hit}/{len(line_hits)} "
                       f"{line_share:.1f}%  branches {branches_hit}/{len(branches)} {branch_share:.1f}%")
        if line_share < limit or branch_share < limit:
            failures.append(f"{build} build below {limit:.0f}% of lines or branches")

        # MISSED POINTS
        report.write(f"=== {build}\n")
        for point in sorted(kept, key=lambda p: (p["f"], int(p["l"]), p["o"])):
            if point["count"] == 0:
                report.write(f"{point['f']}:{point['l']} {point['t']} {point['o']}: {point['text']}\n")

    # COVER POINTS
    report.write("=== cover points\n")
    if not covers:
        failures.append("no cover points in the runs")
    for name in sorted(covers):
        report.write(f"{covers[name]:10d}  {name}\n")
        if covers[name] == 0:
            failures.append(f"cover point never hit: {name}")
    report.close()

    for line in summary:
        print(line)
    print(f"cover points {sum(1 for c in covers.values() if c)}/{len(covers)} hit")
    for number, hits in rule_hits.items():
        if hits == 0:
            print(f"note: {exclusions_path}:{number} matches no point")
    for failure in failures:
        print("FAILED:", failure)
    print(f"details in {os.path.join(out, 'report.txt')}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
