"""Rows of dv/mutants.tsv that the runner would no longer mutate on the line they were drawn on.

Usage: python3 scripts/mutants_follow.py BASE [TABLE], with BASE a revision where every row applies.
Git's diff can pair a line with an identical one elsewhere (a reset branch, a loop header), so each
printed row is checked by hand.
"""
import re
import subprocess
import sys

TABLE = "dv/mutants.tsv"


def runner_line(lines, line, old):
    """Line that the runner mutates, or None when it reports the row gone."""
    if 0 < line <= len(lines) and lines[line - 1] == old:
        return line
    hits = [i + 1 for i, text in enumerate(lines) if text == old]
    return hits[0] if len(hits) == 1 else None


def follow(base, path, line):
    """Line of the working tree that git's diff keeps for line of BASE, or None if it changed."""
    diff = subprocess.run(["git", "diff", "-U0", base, "--", path], capture_output=True,
                          text=True, check=True).stdout
    shift = 0
    for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff, re.M):
        old_start, old_count = int(hunk[1]), int(hunk[2] or 1) if hunk[2] != "0" else 0
        new_start, new_count = int(hunk[3]), int(hunk[4] or 1) if hunk[4] != "0" else 0
        # A hunk without old lines sits after old_start, one with them starts at it
        first = old_start if old_count else old_start + 1
        if line < first:
            break
        if line < first + old_count:
            return None
        shift = (new_start + new_count) - (first + old_count) if new_count else \
            (new_start + 1) - (first + old_count)
    return line + shift


def main():
    base = sys.argv[1]
    table = sys.argv[2] if len(sys.argv) > 2 else TABLE
    rows = open(table).read().splitlines()[1:]
    bad = 0
    for number, row in enumerate(rows, 1):
        unit, path, line, old = row.split("\t")[:4]
        shown = subprocess.run(["git", "show", f"{base}:{path}"], capture_output=True, text=True)
        if shown.returncode != 0:
            print(f"{number} {path}: not in {base}")
            bad += 1
            continue
        at_base = runner_line(shown.stdout.split("\n"), int(line), old)
        now = runner_line(open(path).read().split("\n"), int(line), old)
        if at_base is None:
            print(f"{number} {path}:{line}: not found in {base}")
            bad += 1
            continue
        kept = follow(base, path, at_base)
        if now is None or kept != now:
            where = "gone" if now is None else f"found on line {now}"
            drawn = "changed" if kept is None else f"now line {kept}"
            print(f"{number} {unit} {path}:{line}: its line is {drawn}, the runner's text is {where}")
            bad += 1
    print(f"{len(rows)} rows, {bad} not followed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
