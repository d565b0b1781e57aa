#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
COVER_SOURCE = ROOT / "dv" / "cover" / "tic_cover.sv"

# files of the equalizer, whose figures are given apart from the engine's; the solve
# borrows the engine's divider, which stays with the engine
BLOCKS = [("equalizer", re.compile(r"^rtl/tic_eq_")), ("engine", re.compile(r""))]


def block_of(source):
    return next(name for name, pattern in BLOCKS if pattern.match(source))


def read_exclusions(path):
    regions = defaultdict(list)
    for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", text)
        if not match:
            sys.exit(f"coverage: {path}:{number}: expected 'file:first[-last] reason'")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        regions[match.group(1)].append((first, last))
    return regions


def read_info(path):
    lines = defaultdict(dict)
    branches = defaultdict(list)
    source = None
    for text in Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            source = text[3:]
            match = re.search(r"(rtl/[^/]+\.sv)$", source)
            source = match.group(1) if match else None
        elif source and text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            lines[source][int(line)] = max(lines[source].get(int(line), 0), int(count))
        elif source and text.startswith("BRDA:"):
            line, _, _, count = text[5:].split(",")
            branches[source].append((int(line), 0 if count == "-" else int(count)))
    return lines, branches


def read_cover_names(path):
    names = []
    for text in Path(path).read_text().splitlines():
        match = re.match(r"^\s*(cp_\w+)\s*:", text)
        if match:
            names.append(match.group(1))
    if not names:
        sys.exit(f"coverage: {path}: no cover point found")
    repeated = sorted({n for n in names if names.count(n) > 1})
    if repeated:
        sys.exit(f"coverage: {path}: cover point named twice: {', '.join(repeated)}")
    return names


# a record reads C '<sep>key<sep>value...' count, with \001 before a key and \002 before its value;
# instances of one module are merged under one name, so the counts are summed by label
def read_cover_counts(path):
    counts = defaultdict(int)
    for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
        if not text.startswith("C "):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", text)
        if not match:
            sys.exit(f"coverage: {path}:{number}: unparsed record")
        fields = dict(item.split("\002", 1) for item in match.group(1).split("\001") if item)
        if fields.get("t") == "user" and fields.get("o", "").startswith("cp_"):
            counts[fields["o"]] += int(match.group(2))
    return counts


def ranges(numbers):
    spans = []
    for n in numbers:
        if spans and n == spans[-1][1] + 1:
            spans[-1][1] = n
        else:
            spans.append([n, n])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def excluded(regions, source, line):
    return any(first <= line <= last for first, last in regions.get(source, []))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--dat", help="merged coverage data, by default the --info path with .dat")
    parser.add_argument("--covers", nargs="+", default=[str(COVER_SOURCE)], help="sources of the cover points")
    args = parser.parse_args()
    dat = args.dat or str(Path(args.info).with_suffix(".dat"))

    regions = read_exclusions(args.exclude)
    lines, branches = read_info(args.info)
    if not lines:
        sys.exit("coverage: no rtl/ source in the coverage data")

    totals = {"lines": [0, 0], "branches": [0, 0]}
    blocks = {name: {"lines": [0, 0], "branches": [0, 0]} for name, _ in BLOCKS}
    print(f"{'file':<26}{'lines':>16}{'branches':>16}")
    for source in sorted(set(lines) | set(branches)):
        hit_lines = [c for n, c in lines[source].items() if not excluded(regions, source, n)]
        hit_branches = [c for n, c in branches[source] if not excluded(regions, source, n)]
        row = []
        for name, counts in (("lines", hit_lines), ("branches", hit_branches)):
            covered = sum(1 for c in counts if c > 0)
            totals[name][0] += covered
            totals[name][1] += len(counts)
            blocks[block_of(source)][name][0] += covered
            blocks[block_of(source)][name][1] += len(counts)
            row.append(f"{covered}/{len(counts)}")
        print(f"{source:<26}{row[0]:>16}{row[1]:>16}")
        missed = [n for n, c in sorted(lines[source].items()) if c == 0 and not excluded(regions, source, n)]
        if missed:
            print("  lines not covered: " + ranges(missed))

    status = 0
    for block, figures in blocks.items():
        for name, (covered, total) in figures.items():
            if total:
                print(f"{block} {name}: {covered}/{total} = {100.0 * covered / total:.1f}%")
    for name, (covered, total) in totals.items():
        percent = 100.0 * covered / total if total else 0.0
        verdict = "ok" if percent >= args.min else f"below {args.min:g}%"
        print(f"{name}: {covered}/{total} = {percent:.1f}% {verdict}")
        if percent < args.min:
            status = 1

    names = []
    sources = {}
    for path in args.covers:
        sources[path] = read_cover_names(path)
        names += sources[path]
    repeated = sorted({n for n in names if names.count(n) > 1})
    if repeated:
        sys.exit(f"coverage: cover point named twice: {', '.join(repeated)}")
    counts = read_cover_counts(dat)
    print(f"{'cover point':<34}{'hits':>12}")
    for name in names:
        print(f"{name:<34}{counts.get(name, 0):>12}")
    for name in sorted(set(counts) - set(names)):
        print(f"{name:<34}{counts[name]:>12}  not in {', '.join(Path(p).name for p in args.covers)}")
    unmet = [n for n in names if counts.get(n, 0) == 0]
    hit = len(names) - len(unmet)
    if len(sources) > 1:
        for path, listed in sources.items():
            print(f"{Path(path).name}: {sum(1 for n in listed if n not in unmet)}/{len(listed)} hit")
    print(f"cover points: {hit}/{len(names)} hit" + ("" if not unmet else ", not hit: " + ", ".join(unmet)))
    if unmet:
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
