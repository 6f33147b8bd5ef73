#!/usr/bin/env python3
"""Per-unit line and toggle coverage from a merged Verilator coverage file."""

import argparse
import collections
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)\s*$")


def read_points(path):
    # Instances of one module share their source points, so a point counts as hit
    # when any instance hit it
    points = collections.defaultdict(int)
    with open(path, encoding="latin-1") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            sys.exit(f"cov_report: {path} is not a Verilator coverage file")
        for number, text in enumerate(handle, start=2):
            if not text.strip():
                continue
            match = POINT.match(text)
            if not match:
                sys.exit(f"cov_report: {path}:{number}: unparsed line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            kind = fields.get("page", "").split("/")[0]
            key = (kind, fields.get("f", ""), int(fields.get("l", 0)), fields.get("o", ""),
                   fields.get("n", ""), fields.get("S", ""))
            points[key] += int(match.group(2))
    return points


def span_lines(span, line):
    # Lines of a block, as in "117,119,126-131"; the point's own line without one
    if not span:
        return [line]
    result = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        result.extend(range(int(first), int(last or first) + 1))
    return result


def unit_of(path):
    match = re.search(r"(?:^|/)rtl/([a-z0-9_]+)/", path)
    return match.group(1) if match else None


def unreached_ranges(lines):
    # Runs of never-reached lines with no reached line between them
    ranges = []
    by_file = collections.defaultdict(list)
    for (path, line), count in lines.items():
        by_file[path].append((line, count))
    for path, entries in by_file.items():
        run = None
        for line, count in sorted(entries):
            if count == 0:
                run = [path, line, line, 1] if run is None else [path, run[1], line, run[3] + 1]
            elif run is not None:
                ranges.append(tuple(run))
                run = None
        if run is not None:
            ranges.append(tuple(run))
    return ranges


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--units", required=True)
    parser.add_argument("--detail", default="")
    parser.add_argument("--tests", default="")
    parser.add_argument("--list", type=int, default=60)
    args = parser.parse_args()

    points = read_points(args.merged)
    if not points:
        sys.exit(f"cov_report: {args.merged} holds no coverage points")

    totals = collections.defaultdict(lambda: [0, 0])
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    for (kind, path, line, _, _, span), count in points.items():
        unit = unit_of(path)
        if unit is None:
            continue
        group = "toggle" if kind == "v_toggle" else "line"
        totals[(unit, group)][0] += 1
        totals[(unit, group)][1] += count > 0
        if group == "line":
            for covered in span_lines(span, line):
                lines[unit][(path, covered)] = max(lines[unit][(path, covered)], count)

    tests = args.tests.split()
    print(f"Line and toggle coverage of {len(tests)} top-level tests: {' '.join(tests)}")
    print()
    print(f"{'unit':10} {'line points':>12} {'hit':>8} {'line %':>7} "
          f"{'toggle points':>14} {'hit':>8} {'toggle %':>9}")
    missing = []
    for unit in args.units.split():
        line_total, line_hit = totals[(unit, "line")]
        toggle_total, toggle_hit = totals[(unit, "toggle")]
        if line_total == 0 or toggle_total == 0:
            missing.append(unit)
        line_share = 100.0 * line_hit / line_total if line_total else 0.0
        toggle_share = 100.0 * toggle_hit / toggle_total if toggle_total else 0.0
        print(f"ev_{unit:7} {line_total:12} {line_hit:8} {line_share:7.1f} "
              f"{toggle_total:14} {toggle_hit:8} {toggle_share:9.1f}")

    for unit in args.detail.split():
        ranges = unreached_ranges(lines[unit])
        never = sum(count == 0 for count in lines[unit].values())
        print()
        print(f"ev_{unit}: {never} of {len(lines[unit])} source lines with a line point never "
              f"reached, in {len(ranges)} runs" +
              (f", the longest {args.list}:" if len(ranges) > args.list else ":"))
        ranges.sort(key=lambda item: (-item[3], item[0], item[1]))
        for path, first, last, size in sorted(ranges[:args.list]):
            span = f"{first}" if first == last else f"{first}-{last}"
            print(f"  {path}:{span} ({size} lines)")

    if missing:
        print()
        print(f"FAIL no line or toggle points for: {' '.join('ev_' + u for u in missing)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
