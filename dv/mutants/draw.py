#!/usr/bin/env python3
"""Draw the mutant lines once and write the table of deliberate test bugs.

Lines are drawn with shuf from each unit's RTL, half from control logic and
half from data logic, and each line gets the first fault of a fixed operator
list that applies to it. Later draws only add rows.
"""
import argparse
import pathlib
import re
import subprocess

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("le-to-lt", r"(?<![<])<=(?=\s*[^\s])", "<"),
    ("plus-to-minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("minus-to-plus", r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("invert-if", r"if \((.*)\) begin", r"if (!(\1)) begin"),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|grant|full|empty|locked|last|done|busy|expired)\b")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|parameter|localparam|typedef|input|output|assert|assume|cover|bind|for\b|`)")


def is_assignment(code):
    """A non-blocking assignment: the first <= sits outside every bracket."""
    head = code.split("<=", 1)[0]
    return (code.rstrip().endswith(";") and not code.lstrip().startswith("assign")
            and head.count("(") == head.count(")") and "?" not in head)


def candidates(path):
    rows = []
    in_block_comment = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if "/*" in text:
            in_block_comment = True
        if in_block_comment:
            if "*/" in text:
                in_block_comment = False
            continue
        if SKIP.match(text) or not text.strip():
            continue
        code = text.split("//")[0]
        for name, pattern, replacement in OPERATORS:
            if name == "le-to-lt" and is_assignment(code):
                continue
            if re.search(pattern, code):
                new = re.sub(pattern, replacement, code, count=1) + text[len(code):]
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((number, text, new, name, kind))
                break
    return rows


def changed_lines(path, since):
    """Numbers of the lines of a file added or changed since a revision."""
    if since is None:
        return None
    diff = subprocess.run(["git", "diff", "-U0", since, "--", str(path)],
                          capture_output=True, check=True, text=True).stdout
    numbers = set()
    for start, length in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        count = 1 if length == "" else int(length)
        numbers.update(range(int(start), int(start) + count))
    return numbers


def shuf(lines, count, seed):
    if count <= 0 or not lines:
        return []
    listing = "".join(f"{index}\n" for index in range(len(lines)))
    result = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input=listing, capture_output=True, check=True, text=True)
    return [lines[int(index)] for index in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, help="unit folder under rtl/")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="command that must catch the mutants")
    parser.add_argument("--seed", default="akeley")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--files", nargs="+", default=["*.sv"],
                        help="file patterns within the unit folder")
    parser.add_argument("--since", help="draw only lines added or changed since this revision")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    rows = [row for row in existing if row and not row.startswith("#") and not row.startswith("id\t")]
    taken = {tuple(row.split("\t")[1:3]) for row in rows}
    # Ids of rows that left the table are never given again
    retired = [line for line in existing if line.startswith("# Retired: ")]
    used = [int(row.split("\t")[0][1:]) for row in rows]
    used += [int(ident[1:]) for line in retired for ident in re.findall(r"M\d+", line)]
    next_id = max(used, default=0) + 1

    pool = {"control": [], "data": []}
    paths = sorted({path for pattern in args.files
                    for path in pathlib.Path("rtl", args.unit).glob(pattern)})
    for path in paths:
        if path.name.endswith("_checker.sv") or path.name.endswith("_if.sv"):
            continue
        changed = changed_lines(path, args.since)
        for number, old, new, name, kind in candidates(path):
            if changed is not None and number not in changed:
                continue
            if (str(path), str(number)) not in taken:
                pool[kind].append((str(path), number, old, new, name))

    control_count = (args.count + 1) // 2
    drawn = shuf(pool["control"], control_count, args.seed + "-control")
    drawn += shuf(pool["data"], args.count - len(drawn), args.seed + "-data")

    lines = existing or ["# Deliberate test bugs: each row is a one-line fault applied to a copy "
                         "of the RTL by dv/mutants/run.py, never to the product.",
                         "id\tfile\tline\toperator\told\tnew\ttest"]
    for path, number, old, new, name in drawn:
        lines.append("\t".join([f"M{next_id:02d}", path, str(number), name, old.strip(),
                                new.strip(), args.test]))
        next_id += 1
    table.write_text("\n".join(lines) + "\n")
    print(f"{len(drawn)} rows added to {table}")


if __name__ == "__main__":
    main()
