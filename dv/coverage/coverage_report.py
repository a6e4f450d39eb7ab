#!/usr/bin/env python3

import argparse
import itertools
import os
import re
import sys

FLOOR = 90.0

# Instance paths of each top in the testbenches that hold it
TOPS = {
    "cnmp_rank_top": re.compile(r"^(cnmp_tb_rank\.u_dut|(cnmp_tb_system|tb_host_chan_port)\..*\bu_rank)(\.|$)"),
    "cnmp_host_top": re.compile(r"^cnmp_tb_system\.u_host(\.|$)"),
}

# Arms of an if, else-if, else or case item that Verilator counts as line points
LINE_ARMS = {"if", "elsif", "else", "case"}

LABEL = re.compile(r"^\s*(\w+)\s*:\s*(cover\s+property\b.*)?$")
COVER_PROPERTY = re.compile(r"^\s*cover\s+property\b")
COVERGROUP = re.compile(r"^\s*covergroup\s+(\w+)")
COVERPOINT = re.compile(r"^\s*(\w+)\s*:\s*coverpoint\b[^{]*\{(.*)\}")
CROSS = re.compile(r"^\s*(\w+)\s*:\s*cross\s+([\w\s,]+);")
BIN = re.compile(r"\bbins\s+(\w+)")


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            if not text.startswith("C '"):
                continue
            key, _, count = text.rstrip("\n").rpartition("' ")
            fields = {}
            for item in key[3:].split("\x01"):
                if "\x02" in item:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
            fields["count"] = int(count)
            points.append(fields)
    return points


def point_lines(point):
    span = point.get("S")
    if not span:
        return [int(point["l"])]
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_tsv(path, fields):
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            if not text.strip() or text.startswith("#"):
                continue
            cells = text.rstrip("\n").split("\t")
            if len(cells) != fields or not cells[-1].strip():
                sys.exit(f"{path}:{number}: expected {fields} tab-separated fields with a reason")
            rows.append((number, cells))
    return rows


def expected_covers(sources):
    names = []
    for source in sources:
        group = None
        bins = {}
        label = None
        with open(source, encoding="utf-8") as text:
            for line in text:
                labelled = LABEL.match(line)
                if labelled and labelled.group(2):
                    names.append(labelled.group(1))
                elif label and COVER_PROPERTY.match(line):
                    names.append(label)
                elif match := COVERGROUP.match(line):
                    group, bins = match.group(1), {}
                elif group and (match := COVERPOINT.match(line)):
                    bins[match.group(1)] = BIN.findall(match.group(2))
                    names.extend(f"{group}.{match.group(1)}.{b}" for b in bins[match.group(1)])
                elif group and (match := CROSS.match(line)):
                    parts = [bins[p.strip()] for p in match.group(2).split(",")]
                    names.extend(f"{group}.{match.group(1)}." + "_x_".join(c) for c in itertools.product(*parts))
                elif re.match(r"^\s*endgroup\b", line):
                    group = None
                label = labelled.group(1) if labelled and not labelled.group(2) else None
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--runs", nargs="*", default=[],
                        help="data file of each test run, for the testbench of each cover hit")
    parser.add_argument("sources", nargs="+")
    args = parser.parse_args()

    # CHECK LIST
    # The manifest is written first, so that every check counts as failed if the data is missing.
    covers = expected_covers(args.sources)
    known = {cells[0]: cells[1] for _, cells in read_tsv(args.known, 2)}
    checks = [(f"{kind}-{top}", 0) for top in TOPS for kind in ("lines", "branches")]
    checks += [(f"cover-{name}", 1 if name in known else 0) for name in covers]
    with open(os.path.join(args.out, "checks.manifest"), "w", encoding="utf-8") as manifest:
        for name, flag in checks:
            manifest.write(f"{name}\t{flag}\t-\t-\t-\n")
    for name in known:
        if name not in covers:
            print(f"coverage: known-issue row {name} names no cover point")

    def verdict(name, passed, flag=0):
        status = ("PASS" if passed else "FAIL") if not flag else ("KNOWN-PASS" if passed else "KNOWN-FAIL")
        with open(os.path.join(args.out, f"{name}.status"), "w", encoding="utf-8") as out:
            out.write(status + "\n")

    if not os.path.exists(args.data):
        print(f"coverage: no merged data file {args.data}, every check fails")
        return
    missing_runs = [run for run in args.runs if not os.path.exists(run)]
    if missing_runs:
        print(f"coverage: no run data file {missing_runs[0]}, every check fails")
        return
    points = read_points(args.data)

    # EXCLUSIONS
    exclusions = read_tsv(args.exclusions, 3)
    excluded_files = {cells[0]: cells[2] for _, cells in exclusions if cells[1] == "*"}
    excluded_lines = {(cells[0], int(cells[1])) for _, cells in exclusions if cells[1] != "*"}
    matched = set()

    def counted_file(name):
        return name.startswith("rtl/") and "/chk/" not in name

    # LINES AND BRANCHES
    # Points are merged by source position over every instance in every testbench, and a
    # top owns the positions that appear inside one of its instances.
    hits = {}
    owners = {top: set() for top in TOPS}
    for point in points:
        if point.get("t") not in ("line", "branch") or not counted_file(point.get("f", "")):
            continue
        key = (point["f"], point["l"], point.get("n", ""), point["t"], point.get("o", ""))
        hits[key] = hits.get(key, 0) + point["count"]
        hits.setdefault(("S",) + key, point)
        for top, pattern in TOPS.items():
            if pattern.match(point.get("h", "")):
                owners[top].add(key)

    failed_lines = False
    for top, keys in owners.items():
        lines = {}
        branches = {}
        excluded = {"lines": set(), "branches": set(), "file_lines": set(), "file_branches": set()}
        for key in keys:
            point = hits[("S",) + key]
            count = hits[key]
            file_name = key[0]
            is_branch = key[3] == "branch" or key[4] in LINE_ARMS
            positions = [(file_name, line) for line in point_lines(point)]
            if file_name in excluded_files:
                matched.add((file_name, "*"))
                excluded["file_lines"].update(positions)
                if is_branch:
                    excluded["file_branches"].add(key)
                continue
            hit_exclusions = [p for p in positions if p in excluded_lines]
            matched.update(hit_exclusions)
            for position in positions:
                if position in excluded_lines:
                    excluded["lines"].add(position)
                else:
                    lines[position] = lines.get(position, 0) or count
            if is_branch:
                if hit_exclusions:
                    excluded["branches"].add(key)
                else:
                    branches[key] = count
        line_hit = sum(1 for c in lines.values() if c)
        branch_hit = sum(1 for c in branches.values() if c)
        line_pct = 100.0 * line_hit / len(lines) if lines else 0.0
        branch_pct = 100.0 * branch_hit / len(branches) if branches else 0.0
        files = len({k[0] for k in keys} - set(excluded_files))
        print(f"{top}: {files} files, lines {line_hit}/{len(lines)} = {line_pct:.1f}%, "
              f"branches {branch_hit}/{len(branches)} = {branch_pct:.1f}% (floor {FLOOR:.0f}%)")
        print(f"{top}: excluded by line {len(excluded['lines'])} lines and {len(excluded['branches'])} "
              f"branches, by file {len(excluded['file_lines'])} lines and "
              f"{len(excluded['file_branches'])} branches")
        verdict(f"lines-{top}", line_pct >= FLOOR and lines)
        verdict(f"branches-{top}", branch_pct >= FLOOR and branches)
        with open(os.path.join(args.out, f"{top}.missed"), "w", encoding="utf-8") as missed:
            for key in sorted(k for k, c in branches.items() if not c):
                missed.write(f"branch {key[0]}:{key[1]} {key[4]}\n")
            for position in sorted(p for p, c in lines.items() if not c):
                missed.write(f"line {position[0]}:{position[1]}\n")
    for number, cells in exclusions:
        position = (cells[0], "*") if cells[1] == "*" else (cells[0], int(cells[1]))
        if position not in matched:
            print(f"coverage: exclusion on line {number} of {args.exclusions} matches no point")
            failed_lines = True
    if failed_lines:
        for top in TOPS:
            verdict(f"lines-{top}", False)
            verdict(f"branches-{top}", False)

    # COVER POINTS
    # A covergroup bin is named by its group, coverpoint and bin, a cover property by its label.
    # A point counts for its top only in runs where its cover module sits inside that top, so
    # a unit testbench that binds the module with other ports tied off adds nothing. Each run
    # comes from one testbench, and covergroup bins carry no instance, so a run's bins take
    # the instance of the cover properties of the same file in that run.
    def cover_name(point):
        return point.get("h", "") if point["t"] == "covergroup" else point.get("o", "")

    def cover_top(source):
        match = re.search(r"cnmp_(\w+?)_cover\.sv$", source)
        return f"cnmp_{match.group(1)}_top" if match else None

    counts = {}
    elsewhere = {}
    runs = args.runs or [args.data]
    for run in runs:
        run_points = [p for p in read_points(run) if p.get("t") in ("covergroup", "user")]
        inside = {}
        bench = {}
        for point in run_points:
            if point["t"] != "user":
                continue
            top = cover_top(point.get("f", ""))
            instance = point.get("h", "")
            bench[point.get("f", "")] = instance.split(".")[0]
            ok = top in TOPS and bool(TOPS[top].match(instance))
            inside[point.get("f", "")] = inside.get(point.get("f", ""), True) and ok
        for point in run_points:
            name = cover_name(point)
            source = point.get("f", "")
            if inside.get(source, False):
                counts[name] = counts.get(name, 0) + point["count"]
            else:
                counts.setdefault(name, 0)
                if point["count"]:
                    where = elsewhere.setdefault(name, {})
                    tb = bench.get(source, "unknown")
                    where[tb] = where.get(tb, 0) + point["count"]
    width = max((len(n) for n in covers), default=10)
    for name in covers:
        count = counts.get(name)
        others = ", ".join(f"{tb} {n}" for tb, n in sorted(elsewhere.get(name, {}).items()))
        note = f"  not counted: {others}" if others else ""
        note += f"  known issue: {known[name]}" if name in known else ""
        shown = "absent" if count is None else str(count)
        print(f"cover {name:<{width}} {shown:>9}{note}")
        verdict(f"cover-{name}", bool(count), 1 if name in known else 0)

if __name__ == "__main__":
    main()
