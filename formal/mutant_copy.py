#!/usr/bin/env python3
"""Write a copy of one RTL file with a mutant row applied and its module renamed."""

import argparse
import csv
import re
from pathlib import Path

parser = argparse.ArgumentParser(description=__doc__)
parser.add_argument("--table", type=Path, required=True)
parser.add_argument("--id", required=True)
parser.add_argument("--root", type=Path, required=True)
parser.add_argument("--suffix", default="_mutant")
parser.add_argument("--out", type=Path, required=True)
args = parser.parse_args()

lines = [line for line in args.table.read_text().splitlines() if not line.startswith("#")]
rows = [row for row in csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE)
        if row["id"] == args.id]
if len(rows) != 1:
    raise SystemExit(f"{args.table}: {len(rows)} rows named {args.id}")
row = rows[0]

# The row's old text is found nearest its line number, as the mutant run does.
text = (args.root / row["file"]).read_text().splitlines(keepends=True)
old = " ".join(row["old"].split())
matches = [i for i, line in enumerate(text) if " ".join(line.split()) == old]
if not matches:
    raise SystemExit(f"{row['file']}: the old text of {args.id} is gone")
index = min(matches, key=lambda i: abs(i + 1 - int(row["line"])))
indent = text[index][:len(text[index]) - len(text[index].lstrip())]
text[index] = indent + row["new"] + "\n"

source = "".join(text)
module = re.search(r"^module\s+(\w+)", source, re.MULTILINE).group(1)
source = re.sub(rf"^module\s+{module}\b", f"module {module}{args.suffix}", source, count=1,
                flags=re.MULTILINE)
args.out.parent.mkdir(parents=True, exist_ok=True)
args.out.write_text(source)
print(f"{args.id}: {row['file']} line {index + 1} changed, module {module}{args.suffix}")
