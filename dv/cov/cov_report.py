#!/usr/bin/env python3
"""Line, branch and cover-point report of the coverage data files of one make."""

import argparse
import collections
import pathlib
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
UNIT = re.compile(r"(?:^|(?<=/))rtl/([a-z0-9_]+)/[^/]+$")
COVER_LABEL = re.compile(r"^\s*([a-z0-9_]+_c)\s*:\s*cover\s+property\b", re.MULTILINE)
UNITS = "csr rdma wdma spad twid xform seq loc kes fix pwr".split()
TARGET = 90.0


def fail(message):
    print(f"cov_report: FAIL {message}")
    sys.exit(1)


def read_runs(folder):
    # Points are keyed by source position, so the instances of a module and the
    # builds of a unit at other parameters add up into one point
    files = sorted(pathlib.Path(folder).glob("*.dat"))
    if not files:
        fail(f"no coverage data files in {folder}")
    points = collections.defaultdict(int)
    for path in files:
        # A run whose model holds no design point (a model proof) still writes the header
        text = path.read_text(encoding="latin-1").splitlines()
        if not text:
            fail(f"{path} is empty (a run that crashed or was stopped leaves it so)")
        if not text[0].startswith("# SystemC::Coverage"):
            fail(f"{path} is not a Verilator coverage file")
        for number, line in enumerate(text[1:], start=2):
            match = POINT.match(line)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            kind = fields.get("page", "").split("/")[0]
            key = (kind, fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""),
                   fields.get("o", ""))
            points[key] += int(match.group(2))
    return files, points


def read_exclusions(path):
    # path:first[-last] | text of the first line | reason. The text must still match the
    # source, so an entry whose line has moved or changed fails rather than hides another.
    ranges = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s*\|\s*(.*?)\s*\|\s*(\S.*)$", line)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        source, first = match.group(1), int(match.group(2))
        try:
            text = pathlib.Path(source).read_text().splitlines()[first - 1].strip()
        except (OSError, IndexError):
            fail(f"{path}:{number}: {source}:{first} does not exist")
        if text != match.group(4):
            fail(f"{path}:{number}: {source}:{first} reads '{text}', not '{match.group(4)}'")
        ranges.append([source, first, int(match.group(3) or first), match.group(5), 0])
    return ranges


def read_shortfalls(path):
    # A figure (line:ev_seq, branch:all) or a cover point (cover:name), then the reason
    listed = {}
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not re.match(r"^((line|branch):(ev_[a-z]+|all)|cover:[a-z0-9_]+)$", name) or not reason:
            fail(f"{path}:{number}: unparsed line")
        listed[name] = reason.strip()
    return listed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--shortfalls", required=True)
    parser.add_argument("--covers", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--list", type=int, default=40)
    args = parser.parse_args()

    files, points = read_runs(args.runs)
    exclusions = read_exclusions(args.exclude)
    listed = read_shortfalls(args.shortfalls)
    expected_covers = COVER_LABEL.findall(pathlib.Path(args.covers).read_text())
    if not expected_covers:
        fail(f"no cover properties in {args.covers}")

    totals = collections.defaultdict(lambda: [0, 0])
    missed = collections.defaultdict(list)
    covers = {}
    for (kind, path, line, column, comment), count in sorted(points.items()):
        if kind == "v_user":
            covers[comment] = covers.get(comment, 0) + count
            continue
        if kind not in ("v_line", "v_branch"):
            continue
        match = UNIT.search(path)
        if not match:
            continue
        relative = match.group(0)
        excluded = next((r for r in exclusions if relative == r[0] and r[1] <= line <= r[2]), None)
        if excluded:
            excluded[4] += 1
            continue
        group = "line" if kind == "v_line" else "branch"
        for unit in ("ev_" + match.group(1), "all"):
            totals[(unit, group)][0] += 1
            totals[(unit, group)][1] += count > 0
        if count == 0:
            missed["ev_" + match.group(1)].append(f"{relative}:{line} {group} {comment}")

    report = []
    failures = []
    out = report.append

    def judge(name, met):
        # Note on a figure or cover point against the shortfalls list, empty when met
        reason = listed.pop(name, None)
        if met and reason is None:
            return ""
        if met:
            failures.append(f"{name} is met but listed as a shortfall")
            return f"{name} NOW MET, listed as: {reason}"
        if reason is not None:
            return f"{name} known shortfall: {reason}"
        failures.append(f"{name} misses its target")
        return f"{name} BELOW TARGET"

    out(f"Coverage of {len(files)} simulation runs, target {TARGET:.0f} % of lines and of branches")
    out("")
    out(f"  {'unit':10} {'lines':>7} {'hit':>7} {'line %':>7} {'branches':>9} {'hit':>7} {'branch %':>9}")
    units = sorted({unit for unit, _ in totals} - {"all"} | {"ev_" + u for u in UNITS})
    for unit in units + ["all"]:
        line_total, line_hit = totals[(unit, "line")]
        branch_total, branch_hit = totals[(unit, "branch")]
        if line_total == 0:
            failures.append(f"{unit} has no line points")
        line_share = 100.0 * line_hit / line_total if line_total else 0.0
        branch_share = 100.0 * branch_hit / branch_total if branch_total else 100.0
        notes = [judge(f"line:{unit}", line_share >= TARGET),
                 judge(f"branch:{unit}", branch_share >= TARGET)]
        out(f"  {unit:10} {line_total:7} {line_hit:7} {line_share:7.1f} "
            f"{branch_total:9} {branch_hit:7} {branch_share:9.1f}")
        for note in filter(None, notes):
            out(f"    {note}")

    out("")
    out(f"Cover points ({len(expected_covers)})")
    for name in expected_covers:
        if name not in covers:
            failures.append(f"cover point {name} has no data")
            out(f"  {name}: NO DATA")
            continue
        note = judge(f"cover:{name}", covers[name] > 0)
        out(f"  {name:28} {'hit ' + str(covers[name]) if covers[name] else 'missed':>12}"
            f"{'  ' + note if note else ''}")
    for name in sorted(set(covers) - set(expected_covers)):
        out(f"  {name}: {covers[name]} (not in {args.covers})")

    out("")
    out("Exclusions")
    for path, first, last, reason, count in exclusions:
        out(f"  {path}:{first}-{last}: {count} points, {reason}")
        if count == 0:
            failures.append(f"exclusion {path}:{first}-{last} matches no point")

    for name, reason in listed.items():
        failures.append(f"shortfall {name} names no figure or cover point")

    out("")
    out(f"Points never reached, the first {args.list} of each unit")
    for unit in units:
        if missed[unit]:
            out(f"  {unit}: {len(missed[unit])}")
            for text in missed[unit][:args.list]:
                out(f"    {text}")

    out("")
    for text in failures:
        out(f"FAIL {text}")
    out(f"coverage: {'FAIL' if failures else 'PASS'}")
    text = "\n".join(report) + "\n"
    pathlib.Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(args.out).write_text(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
