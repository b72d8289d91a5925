#!/usr/bin/env python3
"""Line, branch and cover-point report of a merged Verilator coverage file."""

import argparse
import os
import re
import sys

BRANCH_KINDS = {"if", "else", "elsif", "case"}
LINE_KINDS = BRANCH_KINDS | {"block"}


class ReportError(Exception):
    pass


def parse_lines(spec, where):
    lines = set()
    for part in spec.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise ReportError(f"{where}: cannot read line list '{spec}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


def read_points(path):
    with open(path, encoding="utf-8") as handle:
        text = handle.read().splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{path}: no coverage header")
    points = []
    for number, line in enumerate(text[1:], start=2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line[:80]}'")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        for key in ("f", "l", "t", "o"):
            if key not in fields:
                raise ReportError(f"{path}:{number}: point without '{key}'")
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


# One exclusion a line: FILE:FIRST[-LAST] | text of line FIRST | reason
def read_exclusions(path, root):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            parts = line.split(" | ")
            match = re.fullmatch(r"(rtl/\S+):(\d+)(?:-(\d+))?", parts[0].strip())
            if len(parts) < 3 or not match or not parts[-1].strip():
                raise ReportError(f"{path}:{number}: expected 'FILE:LINES | text | reason'")
            source, first = match.group(1), int(match.group(2))
            last = int(match.group(3) or first)
            text = " | ".join(parts[1:-1]).strip()
            try:
                with open(os.path.join(root, source), encoding="utf-8") as rtl:
                    rtl_lines = rtl.read().splitlines()
            except OSError as error:
                raise ReportError(f"{path}:{number}: {error}") from error
            if last < first or last > len(rtl_lines):
                raise ReportError(f"{path}:{number}: lines {first}-{last} outside {source}")

            # The text pins the entry to its code, so an edit that moves the lines fails here.
            if rtl_lines[first - 1].strip() != text:
                raise ReportError(f"{path}:{number}: {source}:{first} reads "
                                  f"'{rtl_lines[first - 1].strip()}', not '{text}'")
            exclusions.append({"file": source, "lines": set(range(first, last + 1)),
                               "where": f"{path}:{number}", "used": False})
    return exclusions


def excluded(exclusions, source, line):
    hit = False
    for entry in exclusions:
        if entry["file"] == source and line in entry["lines"]:
            entry["used"] = True
            hit = True
    return hit


def doc_cover_names(path):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    match = re.search(r"^Coverage\n-+\n(.*?)(?=^\S[^\n]*\n-+\n|\Z)", text, re.S | re.M)
    if not match:
        raise ReportError(f"{path}: no Coverage section")
    return set(re.findall(r"^\s+\* - ``(c_\w+)``", match.group(1), re.M))


# One miss a line: "lines", "branches" or "cover NAME", then its reason. Each one is also a row of
# the known issues, and a listed miss that is met again fails the run, so the list cannot go stale.
def read_known_misses(path):
    known = set()
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split()
            if words[0] in ("lines", "branches") and len(words) > 1:
                known.add(words[0])
            elif words[0] == "cover" and len(words) > 2:
                known.add(f"cover {words[1]}")
            else:
                raise ReportError(f"{path}:{number}: cannot parse {text!r}")
    return known


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("merged", help="merged coverage file of verilator_coverage")
    parser.add_argument("--root", required=True, help="repository root")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--doc", required=True, help="test plan with the Coverage section")
    parser.add_argument("--details", required=True, help="file for the uncovered lines")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--known-misses", required=True,
                        help="misses listed in the known issues of the README")
    args = parser.parse_args()

    points = read_points(args.merged)
    exclusions = read_exclusions(args.exclusions, args.root)
    documented = doc_cover_names(args.doc)

    # instances of one module are merged, so a line counts once per file
    line_hits = {}
    branch_hits = {}
    cover_hits = {}
    for point in points:
        source, kind = point["f"], point["t"]
        if kind == "user":
            key = (source, int(point["l"]), point["o"])
            cover_hits[key] = cover_hits.get(key, 0) + point["count"]
            continue
        if kind != "line" or not source.startswith("rtl/"):
            continue
        if point["o"] not in LINE_KINDS:
            raise ReportError(f"{args.merged}: unknown line point '{point['o']}' in {source}")
        where = f"{source}:{point['l']}"
        for line in parse_lines(point.get("S", point["l"]), where):
            if not excluded(exclusions, source, line):
                key = (source, line)
                line_hits[key] = line_hits.get(key, 0) + point["count"]
        if point["o"] in BRANCH_KINDS and not excluded(exclusions, source, int(point["l"])):
            key = (source, int(point["l"]), point.get("n", ""), point["o"])
            branch_hits[key] = branch_hits.get(key, 0) + point["count"]

    if not line_hits or not branch_hits:
        raise ReportError(f"{args.merged}: no line or branch points of rtl/")
    if not cover_hits:
        raise ReportError(f"{args.merged}: no cover points")
    unused = [entry["where"] for entry in exclusions if not entry["used"]]

    # per file
    files = sorted({key[0] for key in line_hits} | {key[0] for key in branch_hits})
    print(f"{'file':<36} {'lines':>15} {'branches':>15}")
    for source in files:
        lines = [count for key, count in line_hits.items() if key[0] == source]
        branches = [count for key, count in branch_hits.items() if key[0] == source]
        line_hit = sum(1 for count in lines if count)
        branch_hit = sum(1 for count in branches if count)
        print(f"{source:<36} {line_hit:>5}/{len(lines):<5}{percent(line_hit, len(lines)):5.1f}%"
              f" {branch_hit:>5}/{len(branches):<5}{percent(branch_hit, len(branches)):5.1f}%")

    # uncovered lines and branches go to the details file
    with open(args.details, "w", encoding="utf-8") as details:
        for source, line in sorted(key for key, count in line_hits.items() if not count):
            details.write(f"line {source}:{line}\n")
        for source, line, column, kind in sorted(key for key, count in branch_hits.items()
                                                 if not count):
            details.write(f"branch {source}:{line} {kind} (column {column})\n")

    # cover points
    print()
    cover_names = {name for (_, _, name) in cover_hits}
    missed = sorted(f"{name} ({source}:{line})" for (source, line, name), count
                    in cover_hits.items() if not count)
    for (source, line, name), count in sorted(cover_hits.items(), key=lambda item: item[0][2]):
        print(f"cover {name:<36} {count:>10}")
    for name in missed:
        print(f"cover point never hit: {name}")
    for name in sorted(documented - cover_names):
        print(f"cover point in the test plan but not in the checkers: {name}")
    for name in sorted(cover_names - documented):
        print(f"cover point missing from the test plan: {name}")
    for where in unused:
        print(f"exclusion matches no instrumented line: {where}")

    line_total = len(line_hits)
    line_hit = sum(1 for count in line_hits.values() if count)
    branch_total = len(branch_hits)
    branch_hit = sum(1 for count in branch_hits.values() if count)
    cover_hit = sum(1 for count in cover_hits.values() if count)
    line_pct = percent(line_hit, line_total)
    branch_pct = percent(branch_hit, branch_total)
    known = read_known_misses(args.known_misses)
    misses = {f"cover {name}" for (_, _, name), count in cover_hits.items() if not count}
    if line_pct < args.minimum:
        misses.add("lines")
    if branch_pct < args.minimum:
        misses.add("branches")
    for miss in sorted(misses - known):
        print(f"miss not in the known list: {miss}")
    for miss in sorted(known - misses):
        print(f"known miss no longer missed, take it off the list: {miss}")
    failed = bool(unused or documented != cover_names or misses != known)

    print()
    print(f"rtl lines: {line_hit}/{line_total} ({line_pct:.1f}%), "
          f"{sum(len(e['lines']) for e in exclusions)} excluded")
    print(f"rtl branches: {branch_hit}/{branch_total} ({branch_pct:.1f}%)")
    print(f"cover points: {cover_hit}/{len(cover_hits)} hit")
    verdict = "FAIL" if failed else "PASS"
    if misses and not failed:
        verdict = "PASS with the known misses " + ", ".join(sorted(misses))
    print(f"coverage: {verdict} (minimum {args.minimum:.0f}%)")
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError) as error:
        print(f"coverage: FAIL, {error}")
        sys.exit(1)
