#!/usr/bin/env python3
"""Moves each planted-fault row to the line its text moved to since the rows last held.

An edit above a drawn line moves it. The newest commit on which a row's line holds the row's
old text is the tree the row was drawn or last moved on, so a line that the diff from that
tree to the work tree leaves unchanged is the same line, and the row follows it with its fault
unchanged. Each row takes its own such commit, so a row whose line is gone does not hold the
others back. A line that left its file, as when a module is split, is followed to the one
line of the RTL that holds exactly its text, where no other line of the RTL does and that
file did not hold the text before. A row whose line was changed or removed is left as it is,
and run.sh reports it as line gone.
"""
import difflib
import subprocess
import sys
from pathlib import Path

TABLE = Path("dv/mutants/table.tsv")


def git(*args):
    return subprocess.run(["git", *args], check=True, capture_output=True, text=True).stdout


def line_map(base, path):
    old = git("show", f"{base}:{path}").splitlines()
    new = Path(path).read_text().splitlines()
    moves = {}
    matcher = difflib.SequenceMatcher(None, old, new, autojunk=False)
    for tag, i1, i2, j1, _ in matcher.get_opcodes():
        if tag == "equal":
            for k in range(i2 - i1):
                moves[i1 + k + 1] = j1 + k + 1
    return moves, new


def moved_to_other_file(base, path, old):
    """The one line of another RTL file that holds the text, where the RTL has no other copy.

    The text must be new in that file since the row's commit, because a copy that was there
    already is another line that happens to read the same.
    """
    hits = []
    for other in sorted(Path("rtl").rglob("*.v")):
        for number, text in enumerate(other.read_text().splitlines(), 1):
            if text == old:
                hits.append((str(other), number))
    if len(hits) == 1 and hits[0][0] != path:
        before = shown(base, hits[0][0]) or []
        if old not in before:
            return hits[0]
    return None


SHOWN = {}


def shown(commit, path):
    key = (commit, path)
    if key not in SHOWN:
        try:
            SHOWN[key] = git("show", f"{commit}:{path}").splitlines()
        except subprocess.CalledProcessError:
            SHOWN[key] = None
    return SHOWN[key]


def row_base(commits, path, line, old):
    """The newest commit whose file holds the row's old text on the row's line."""
    for commit in commits:
        lines = shown(commit, path)
        if lines is not None and line <= len(lines) and lines[line - 1] == old:
            return commit
    return None


def main():
    commits = git("rev-list", "HEAD").split()
    maps = {}
    out = []
    for row in TABLE.read_text().splitlines():
        fields = row.split("\t")
        if row.startswith("#") or fields[0] == "id":
            out.append(row)
            continue
        ident, path, line, old = fields[0], fields[1], int(fields[2]), fields[3]
        base = row_base(commits, path, line, old)
        if base is None:
            print(f"{ident} {path}: line {line} held by no commit, left as it is", file=sys.stderr)
            out.append(row)
            continue
        if (base, path) not in maps:
            maps[(base, path)] = line_map(base, path)
        moves, new = maps[(base, path)]
        target = moves.get(line)
        if target and new[target - 1] == old:
            if target != line:
                print(f"{ident} {path}: line {line} -> {target}", file=sys.stderr)
            fields[2] = str(target)
        elif moved := moved_to_other_file(base, path, old):
            print(f"{ident} {path}: line {line} -> {moved[0]} line {moved[1]}", file=sys.stderr)
            fields[1], fields[2] = moved[0], str(moved[1])
        else:
            print(f"{ident} {path}: line {line} changed, left as it is", file=sys.stderr)
        out.append("\t".join(fields))
    TABLE.write_text("\n".join(out) + "\n")


if __name__ == "__main__":
    main()
