#!/usr/bin/env python3
"""Move mutant rows to the lines their text moved to since a given revision.

usage: dv/mutants/relocate.py REV [ID...]

Each row's line is followed through the diff of its file between REV and the work tree. A row whose
line was changed or deleted is reported as gone and left for removal; nothing else is rewritten.
"""
import difflib
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"


def line_map(rev, path):
    old = subprocess.run(["git", "show", f"{rev}:{path}"], capture_output=True, text=True, check=True)
    old_lines = old.stdout.split("\n")
    with open(path) as handle:
        new_lines = handle.read().split("\n")
    mapping = {}
    matcher = difflib.SequenceMatcher(None, old_lines, new_lines, autojunk=False)
    for tag, i1, i2, j1, _ in matcher.get_opcodes():
        if tag == "equal":
            for offset in range(i2 - i1):
                mapping[i1 + offset + 1] = j1 + offset + 1
    return mapping, new_lines


def main():
    if len(sys.argv) < 2:
        sys.exit(__doc__)
    rev, wanted = sys.argv[1], set(sys.argv[2:])
    with open(TABLE) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle]
    maps = {}
    gone = []
    for row in rows[1:]:
        ident, _, path, line, old = row[:5]
        if wanted and ident not in wanted:
            continue
        if path not in maps:
            maps[path] = line_map(rev, path)
        mapping, new_lines = maps[path]
        target = mapping.get(int(line))
        if target is None or old not in new_lines[target - 1]:
            gone.append(ident)
            continue
        if target != int(line):
            print(f"{ident} {path} {line} -> {target}")
            row[3] = str(target)
    with open(TABLE, "w") as handle:
        handle.write("".join("\t".join(row) + "\n" for row in rows))
    for ident in gone:
        print(f"{ident} line gone")
    return 1 if gone else 0


if __name__ == "__main__":
    sys.exit(main())
