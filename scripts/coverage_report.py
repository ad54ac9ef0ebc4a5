#!/usr/bin/env python3
"""Merge the tests' coverage counts and check the RTL's line, branch and cover point figures."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Lists whose tests write no counts, with the reason in dv/run_tests.sh.
UNCOUNTED_LISTS = {"dv/formal/tests.list"}


# TESTS
def listed_tests(pattern):
    """Names of the tests that must have written counts."""
    known = set()
    known_file = ROOT / "dv" / "known_failures.txt"
    if known_file.exists():
        for text in known_file.read_text().splitlines():
            words = text.split()
            if words and not words[0].startswith("#"):
                known.add(words[0])
    names = []
    for listing in sorted((ROOT / "dv").glob("*/tests.list")):
        if str(listing.relative_to(ROOT)) in UNCOUNTED_LISTS:
            continue
        for text in listing.read_text().splitlines():
            text = text.strip()
            if not text or text.startswith("#") or ":" not in text:
                continue
            name = text.split(":", 1)[0].strip()
            if name in known or (pattern and not re.search(pattern, name)):
                continue
            names.append(name)
    return names


def known_unhit():
    """Cover points listed as never hit, each with its reason, like the known failures."""
    known = {}
    listing = ROOT / "dv" / "cover" / "known_unhit.txt"
    if listing.exists():
        for text in listing.read_text().splitlines():
            words = text.split(None, 1)
            if words and not words[0].startswith("#"):
                known[words[0]] = words[1] if len(words) > 1 else "no reason given"
    return known


# COUNTS
def parse_key(key):
    fields = {}
    for part in key.split("\x01"):
        if part:
            name, _, value = part.partition("\x02")
            fields[name] = value
    return fields


def read_counts(path):
    """Points of a Verilator coverage file as (fields, count)."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for text in path.read_text(errors="replace").splitlines():
        match = pattern.match(text)
        if match:
            points.append((parse_key(match.group(1)), int(match.group(2))))
    return points


def line_set(text):
    """Source lines of a point, from its S field ("47", "48-53", "60,63-65")."""
    lines = set()
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def rtl_name(path):
    """rtl/<file> for a source of the RTL, None for testbench and library files."""
    parts = Path(path).parts
    if len(parts) >= 2 and parts[-2] == "rtl" and parts[-1].endswith(".sv"):
        return f"rtl/{parts[-1]}"
    return None


# EXCLUSIONS
def read_exclusions(path):
    """Rows of file pattern, kind, source text and reason."""
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 4 or not all(field.strip() for field in fields):
            raise SystemExit(f"{path}:{number}: want file, kind, source text and reason, "
                             "separated by tabs")
        files, kind, source, reason = (field.strip() for field in fields)
        if kind not in ("line", "branch", "if", "section"):
            raise SystemExit(f"{path}:{number}: kind {kind} is not line, branch, if or section")
        rows.append({"number": number, "files": files, "kind": kind, "source": source,
                     "reason": reason, "used": 0})
    return rows


def excluded_lines(rows, files):
    """For each file and kind, the source lines that the rows exclude. A line row
    or branch row excludes each line whose text is the row's text, and an if row
    only the taken arm of the if on that line. A section row excludes from each
    such line to the end of its module."""
    result = defaultdict(set)
    for row in rows:
        for name in files:
            if not fnmatch.fnmatch(name, row["files"]):
                continue
            text = (ROOT / name).read_text().splitlines()
            for number, source in enumerate(text, 1):
                if source.strip() != row["source"]:
                    continue
                row["used"] += 1
                if row["kind"] == "section":
                    end = next((n for n in range(number, len(text) + 1)
                                if text[n - 1].startswith("endmodule")), len(text))
                    for kind in ("line", "branch"):
                        result[(name, kind)].update(range(number, end + 1))
                else:
                    result[(name, row["kind"])].add(number)
    return result


# MAIN
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--counts", type=Path, required=True,
                        help="folder with one folder of counts per test")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "cover" / "exclusions.tsv")
    parser.add_argument("--tests", default="", help="only tests whose names match")
    parser.add_argument("--merged", type=Path, help="merged counts to write")
    args = parser.parse_args()
    problems = []

    # every test that ran must have left its counts
    names = listed_tests(args.tests)
    files = []
    for name in names:
        found = sorted((args.counts / name).glob("*.dat"))
        if not found:
            problems.append(f"test {name} left no coverage counts in {args.counts / name}")
        files += found
    if not files:
        print("coverage: no counts to merge")
        print("coverage: failed")
        return 1

    merged = args.merged or args.counts / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        print(result.stdout + result.stderr)
        print("coverage: verilator_coverage could not merge the counts")
        print("coverage: failed")
        return 1

    # points of the RTL by source position, summed over instances
    lines = defaultdict(int)
    branches = defaultdict(int)
    cover_points = defaultdict(int)
    for fields, count in read_counts(merged):
        kind = fields.get("t")
        if kind in ("user", "covergroup"):
            source = Path(fields.get("f", ""))
            if source.parent.name != "cover":
                continue
            if kind == "user":
                label = f"{source.stem}.{fields.get('o', '')}"
            else:
                label = f"{source.stem}.{fields.get('h', '')}"
            cover_points[label] += count
            continue
        name = rtl_name(fields.get("f", ""))
        if name is None:
            continue
        if kind == "line":
            for number in line_set(fields.get("S", fields.get("l", ""))):
                lines[(name, number)] += count
        elif kind == "branch":
            position = (name, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches[position] += count

    rows = read_exclusions(args.exclusions)
    sources = sorted({name for name, _ in lines} | {position[0] for position in branches})
    excluded = excluded_lines(rows, sources)
    for row in rows:
        if not row["used"]:
            problems.append(f"exclusion on line {row['number']} of {args.exclusions.name} "
                            f"matches no source line: {row['source']}")

    def branch_excluded(position):
        name, number, _, arm = position
        return (number in excluded[(name, "branch")]
                or (arm == "if" and number in excluded[(name, "if")]))

    # FIGURES PER FILE
    table = {}
    for name in sources:
        line_hits = [count for (file, number), count in lines.items()
                     if file == name and number not in excluded[(name, "line")]]
        branch_hits = [count for position, count in branches.items()
                       if position[0] == name and not branch_excluded(position)]
        table[name] = (sum(c > 0 for c in line_hits), len(line_hits),
                       sum(c > 0 for c in branch_hits), len(branch_hits))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'file':<26} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    for name, (line_hit, line_total, branch_hit, branch_total) in table.items():
        print(f"{name:<26} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):>6.1f} "
              f"{branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):>6.1f}")
    line_hit = sum(row[0] for row in table.values())
    line_total = sum(row[1] for row in table.values())
    branch_hit = sum(row[2] for row in table.values())
    branch_total = sum(row[3] for row in table.values())

    # uncovered lines and branches, for the test writer
    report = args.counts / "uncovered.txt"
    with report.open("w") as output:
        for (name, number), count in sorted(lines.items()):
            if count == 0 and number not in excluded[(name, "line")]:
                output.write(f"line   {name}:{number}\n")
        for position, count in sorted(branches.items()):
            if count == 0 and not branch_excluded(position):
                output.write(f"branch {position[0]}:{position[1]} {position[3]}\n")

    # COVER POINTS
    print()
    print(f"{'cover point':<64} {'hits':>10}")
    for label, count in sorted(cover_points.items()):
        print(f"{label:<64} {count:>10}")
    missed = [label for label, count in cover_points.items() if count == 0]
    known = known_unhit()
    if not cover_points:
        problems.append("no cover point was counted")
    for label in sorted(missed):
        reason = next((why for name, why in known.items() if name in label), None)
        if reason is None:
            problems.append(f"cover point {label} was never hit")
        else:
            print(f"known unhit cover point {label}: {reason}")
    for name in sorted(known):
        if not any(name in label for label in missed):
            print(f"known unhit cover point {name} was hit or is gone; take it off the list")

    print()
    print(f"tests merged: {len(names)}, count files: {len(files)}, uncovered list: {report}")
    for text in problems:
        print(text)
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    if line_percent < LINE_TARGET:
        print(f"coverage: lines below {LINE_TARGET:.0f}%")
    if branch_percent < BRANCH_TARGET:
        print(f"coverage: branches below {BRANCH_TARGET:.0f}%")
    print(f"coverage lines: {line_hit}/{line_total} {line_percent:.1f}%")
    print(f"coverage branches: {branch_hit}/{branch_total} {branch_percent:.1f}%")
    print(f"coverage points: {len(cover_points) - len(missed)}/{len(cover_points)} hit")
    print(f"coverage points known unhit: {sum(1 for label in missed if any(n in label for n in known))}")
    failed = problems or line_percent < LINE_TARGET or branch_percent < BRANCH_TARGET
    print("coverage: failed" if failed else "coverage: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
