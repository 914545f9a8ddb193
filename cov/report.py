#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

FIELD_SEPARATOR = "\x01"
VALUE_SEPARATOR = "\x02"
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = RECORD.match(text)
            if not match:
                fail(f"{path}:{number}: line not understood")
            fields = {}
            for item in match.group(1).split(FIELD_SEPARATOR)[1:]:
                key, _, value = item.partition(VALUE_SEPARATOR)
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def expand_lines(spec, fallback):
    lines = set()
    for part in (spec or fallback).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# EXCLUSIONS
# A rule is "file | arm | source line | reason". It removes the points of that
# arm (or of every arm, for *) that start on a line of that text.
def read_exclusions(path):
    rules = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in text.split(" | ")]
        if len(parts) < 4 or not all(parts):
            fail(f"{path}:{number}: an exclusion needs a file, an arm, a source line and a reason")
        rules.append({"where": f"{path}:{number}", "file": parts[0], "arm": parts[1],
                      "text": " | ".join(parts[2:-1]), "reason": parts[-1], "points": set()})
    return rules


def excluded_by(rules, fields, sources):
    name = fields["f"]
    line = int(fields["l"])
    text = sources[name][line - 1].strip() if line <= len(sources[name]) else None
    for rule in rules:
        if (rule["file"] == name and rule["text"] == text
                and rule["arm"] in ("*", fields.get("o", ""))):
            return rule
    return None


# COVERAGE
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--root", default="rtl/")
    parser.add_argument("--threshold", type=float, required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--covergroups", default="dv/top/")
    parser.add_argument("--files", help="file list whose RTL files are all reported")
    args = parser.parse_args()

    points = read_points(args.data)
    listed = []
    if args.files:
        for text in Path(args.files).read_text().splitlines():
            text = text.strip()
            if text.startswith(args.root) and text.endswith(".sv"):
                listed.append(text)
    rtl = [(fields, count) for fields, count in points
           if fields.get("f", "").startswith(args.root) and fields.get("t") in ("line", "branch")]
    if not rtl:
        fail(f"no line or branch point of {args.root} in {args.data}")
    unknown = {fields.get("t") for fields, _ in points} - {"line", "branch", "covergroup"}
    if unknown:
        fail(f"point types not understood: {', '.join(sorted(map(str, unknown)))}")

    sources = {}
    for fields, _ in rtl:
        name = fields["f"]
        if name not in sources:
            if not Path(name).is_file():
                fail(f"source {name} of the coverage data not found")
            sources[name] = Path(name).read_text().splitlines()
    rules = read_exclusions(args.exclusions)

    # Points of every instance and parameter set add up by source position.
    branches = defaultdict(int)
    line_hits = defaultdict(int)
    excluded = set()
    for fields, count in rtl:
        name = fields["f"]
        lines = expand_lines(fields.get("S"), fields["l"])
        rule = excluded_by(rules, fields, sources)
        if rule:
            position = (name, fields["l"], fields["n"], fields.get("o", ""))
            rule["points"].add(position)
            excluded.add(position)
            continue
        if "S" in fields:
            for line in lines:
                line_hits[(name, line)] += count
        # Every arm of an if, case or conditional operator is a branch, the
        # implied else of an if included, whichever kind Verilator gives it.
        if fields.get("o") != "block":
            branches[(name, int(fields["l"]), int(fields["n"]), fields.get("o", ""))] += count

    stale = [rule["where"] for rule in rules if not rule["points"]]
    if stale:
        fail(f"exclusions that match no coverage point: {', '.join(stale)}")
    # A rule names one source line, so new code with the same text is not excluded unseen.
    loose = [rule["where"] for rule in rules if len({point[:2] for point in rule["points"]}) > 1]
    if loose:
        fail(f"exclusions that match more than one source line: {', '.join(loose)}")

    table = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in line_hits.items():
        table[name][1] += 1
        table[name][0] += count > 0
    for (name, *_), count in branches.items():
        table[name][3] += 1
        table[name][2] += count > 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'file':32} {'lines':>15} {'branches':>15}")
    total = [0, 0, 0, 0]
    for name in sorted(table):
        row = table[name]
        total = [a + b for a, b in zip(total, row)]
        print(f"{name:32} {row[0]:5}/{row[1]:<5} {percent(row[0], row[1]):5.1f}% "
              f"{row[2]:5}/{row[3]:<5} {percent(row[2], row[3]):5.1f}%")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"{'total':32} {total[0]:5}/{total[1]:<5} {line_percent:5.1f}% "
          f"{total[2]:5}/{total[3]:<5} {branch_percent:5.1f}%")
    for name in listed:
        if name not in table:
            print(f"{name:32} {'no point':>15} {'no point':>15}")
    print(f"{len(excluded)} points excluded by {len(rules)} rules in {args.exclusions}:")
    for rule in rules:
        print(f"  {rule['file']} {rule['arm']} '{rule['text']}': {len(rule['points'])} point{'' if len(rule['points']) == 1 else 's'}, {rule['reason']}")

    # Missed lines and branches, by file and line
    with open(args.uncovered, "w") as handle:
        missed = sorted({(name, line) for (name, line), count in line_hits.items() if count == 0})
        for name, line in missed:
            arms = sorted(o for (f, l, _, o), count in branches.items()
                          if f == name and l == line and count == 0)
            text = sources[name][line - 1].strip() if line <= len(sources[name]) else ""
            handle.write(f"{name}:{line}: {'/'.join(arms) or 'line'}: {text}\n")
        for (name, line, _, arm), count in sorted(branches.items()):
            if count == 0 and (name, line) not in missed:
                text = sources[name][line - 1].strip()
                handle.write(f"{name}:{line}: {arm} not taken: {text}\n")
    print(f"missed lines and branches listed in {args.uncovered}")

    # Covergroup bins of the top-level testbench
    bins = defaultdict(int)
    for fields, count in points:
        if fields.get("t") == "covergroup" and fields.get("f", "").startswith(args.covergroups):
            bins[fields["h"].replace("__vlAnonCG_", "")] += count
    if not bins:
        fail(f"no covergroup bin of {args.covergroups} in {args.data}")
    groups = defaultdict(list)
    for name, count in bins.items():
        group = name.rsplit(".", 1)[0]
        groups[group].append((name.rsplit(".", 1)[1], count))
    print("covergroup bins of the top-level testbench:")
    for group in sorted(groups):
        entries = groups[group]
        empty = [name for name, count in sorted(entries) if count == 0]
        line = f"  {group:32} {len(entries) - len(empty):3}/{len(entries):<3}"
        print(line + (f" empty: {' '.join(empty)}" if empty else ""))
    hit = sum(count > 0 for count in bins.values())
    print(f"  {hit} of {len(bins)} bins hit")

    verdict = "met" if min(line_percent, branch_percent) >= args.threshold else "missed"
    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"threshold {args.threshold:g}% {verdict}")
    return 0 if verdict == "met" else 1


if __name__ == "__main__":
    sys.exit(main())
