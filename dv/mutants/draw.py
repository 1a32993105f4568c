#!/usr/bin/env python3
"""Draw mutant lines across the RTL units and append them to mutants.tsv.

Lines are drawn with shuf from a fixed random source, half from control
logic and half from datapath logic. Each drawn line gets the first fault
from the operator list that applies to its code. Rows already in the table
are kept, so a later draw only adds rows. With --each, every listed file
gets at least one of the drawn rows.
"""
import argparse
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = "id\tfile\tline\tclass\told\tnew\ttest\n"

# Fixed fault operators, tried in this order on a line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", None),  # assignment or compare, handled below
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"\s&\s", " | "),
    (r"\s\|\s", " & "),
]

# Identifier parts that mark a line as datapath; every other line is control
DATAPATH_PARTS = {
    "data", "addr", "address", "key", "rule", "mask", "match", "tag", "row",
    "priority", "index", "position", "result", "payload", "header", "differ",
    "port", "proto", "level", "best", "merged", "spill", "select", "above",
    "rank", "action", "len", "entry", "chain", "target", "ok", "room", "hit"}


def is_datapath(code):
    parts = set()
    for name in re.findall(r"[A-Za-z_][A-Za-z0-9_]*", code):
        parts.update(part.lower() for part in name.split("_"))
    return bool(parts & DATAPATH_PARTS)


RESET_TEST = re.compile(r"^if \(!?rst_n\)")


def squeeze(text):
    return " ".join(text.split())


def candidate_lines(path):
    """Lines of logic, not declarations, comments or assertions."""
    lines = path.read_text().splitlines()
    picked = []
    for number, text in enumerate(lines, start=1):
        code = text.split("//")[0].strip()
        if not code or code.startswith(("module", "endmodule", "import",
                                        "localparam", "parameter", "logic",
                                        "typedef", "input", "output",
                                        "assert", "assume", "cover",
                                        "`", "function", "end", "begin",
                                        "case", "default", "genvar", "for",
                                        "always", "initial", ")", "(", "."
                                        )):
            continue
        if RESET_TEST.match(code) or mutate(code) is None:
            continue
        # A guard of an elaboration-time report can only break the build
        following = [line.strip() for line in lines[number:] if line.strip()]
        if following and following[0].startswith(("$error", "$fatal")):
            continue
        picked.append((number, text))
    return picked


def mutate(text):
    for pattern, replacement in OPERATORS:
        if replacement is None:
            match = re.search(r"(?<=\S)\s<=\s", text)
            if match and not re.match(r"^\s*\w[\w\.\[\]]*\s*<=", text):
                return text[:match.start()] + " < " + text[match.end():]
            continue
        match = re.search(pattern, text)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def mutate_line(text):
    """Fault in the code of a line, leaving its trailing comment alone."""
    code, marker, comment = text.partition("//")
    stripped = code.rstrip()
    changed = mutate(stripped)
    if changed is None:
        return None
    return changed + code[len(stripped):] + marker + comment


def shuf(items, count, seed):
    with tempfile.TemporaryDirectory() as folder:
        source = pathlib.Path(folder) / "random"
        source.write_bytes(hashlib.sha256(seed.encode()).digest() * 4096)
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}"],
            input="\n".join(items) + "\n", capture_output=True, text=True,
            check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw_each(control, datapath, count, seed, files):
    """Both pools in shuf order, every file served once before any twice.

    Picks alternate between datapath and control. While some file has no row
    yet, a pick goes to the first such file in the pool's order, and a file
    that has lines of this class only is served ahead of the others.
    """
    half = count // 2
    quota = {"control": half, "datapath": count - half}
    order = {"control": shuf(control, len(control), seed + "c"),
             "datapath": shuf(datapath, len(datapath), seed + "d")}
    kinds = {name: {kind for kind in order
                    if any(key.rsplit(":", 1)[0] == name for key in order[kind])}
             for name in files}
    uncovered = [name for name in files if kinds[name]]
    if len(uncovered) > count:
        sys.exit(f"draw: {count} rows cannot cover {len(uncovered)} files")

    drawn, used = [], set()
    turn = ["datapath", "control"]
    while len(drawn) < count:
        progress = False
        for kind in turn:
            if quota[kind] == 0:
                continue
            pool = [key for key in order[kind] if key not in used]
            if uncovered:
                only = [name for name in uncovered if kinds[name] == {kind}]
                wanted = only or [name for name in uncovered if kind in kinds[name]]
                pool = [key for key in pool if key.rsplit(":", 1)[0] in wanted]
            if not pool:
                continue
            key = pool[0]
            drawn.append((key, kind))
            used.add(key)
            quota[kind] -= 1
            name = key.rsplit(":", 1)[0]
            if name in uncovered:
                uncovered.remove(name)
            progress = True
        if not progress:
            break
    if uncovered or len(drawn) < count:
        sys.exit("draw: the quotas of control and datapath lines leave a file "
                 f"without a row ({', '.join(uncovered) or 'pools too small'})")
    return drawn


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--units", nargs="+", required=True,
                        help="file=test pairs")
    parser.add_argument("--each", action="store_true",
                        help="give every listed file at least one row")
    parser.add_argument("--table", default=str(TABLE),
                        help="table to extend, mutants.tsv by default")
    parser.add_argument("--prefix", default="M", help="letter of the row ids")
    args = parser.parse_args()
    table_path = pathlib.Path(args.table).resolve()

    existing = table_path.read_text().splitlines()[1:] if table_path.exists() else []
    taken = set()
    for row in existing:
        fields = row.split("\t")
        taken.add((fields[1], fields[2]))
        taken.add((fields[1], squeeze(fields[4])))
    next_id = max([int(row.split("\t")[0][1:]) for row in existing], default=0) + 1

    control, datapath = [], []
    tests = {}
    for pair in args.units:
        file_name, test = pair.split("=")
        tests[file_name] = test
        for number, text in candidate_lines(ROOT / file_name):
            if {(file_name, str(number)), (file_name, squeeze(text))} & taken:
                continue
            key = f"{file_name}:{number}"
            code = text.split("//")[0]
            (datapath if is_datapath(code) else control).append(key)

    if args.each:
        drawn = draw_each(control, datapath, args.count, args.seed, list(tests))
    else:
        half = args.count // 2
        drawn = [(key, "control") for key in shuf(control, half, args.seed + "c")]
        drawn += [(key, "datapath")
                  for key in shuf(datapath, args.count - half, args.seed + "d")]

    rows = []
    for key, kind in drawn:
        file_name, number = key.rsplit(":", 1)
        text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
        old = text.strip()
        new = mutate_line(old)
        rows.append(f"{args.prefix}{next_id:02d}\t{file_name}\t{number}\t{kind}\t{old}\t"
                    f"{new}\t{tests[file_name]}")
        next_id += 1

    with table_path.open("a" if existing else "w") as table:
        if not existing:
            table.write(HEADER)
        for row in rows:
            table.write(row + "\n")
    for row in rows:
        print(row)
    print(f"{len(rows)} rows added to {table_path.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
