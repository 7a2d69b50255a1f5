#!/usr/bin/env python3
"""Draw one-line RTL mutants with shuf and add them to the mutant table.

Half the lines are drawn from control logic (conditions, case items, state
and enable updates) and half from the datapath. Rows already in the table
are kept as they are, so a later draw only adds rows.
"""

import argparse
import hashlib
import pathlib
import re
import subprocess
import tempfile

COLUMNS = ["id", "file", "line", "old", "new", "operator", "test", "status"]
CONTROL = re.compile(r"\b(if|case|unique|priority)\b|state|_en\b|enable|valid|ready")


def operators(text):
    """Each applicable fault of the fixed list, as (name, new text)."""
    found = []

    def sub(name, pattern, replacement):
        new = re.sub(pattern, replacement, text, count=1)
        if new != text:
            found.append((name, new))

    sub("invert-condition", r"\bif \((.*)\) begin", r"if (!(\1)) begin")
    sub("eq-to-ne", r"==", "!=")
    sub("ne-to-eq", r"!=", "==")
    sub("add-to-sub", r"(?<=[\w)\]]) \+ (?=[\w(])", " - ")
    sub("sub-to-add", r"(?<=[\w)\]]) - (?=[\w(])", " + ")
    sub("and-to-or", r"&&", "||")
    sub("or-to-and", r"\|\|", "&&")
    term = r"!?[\w.\[\]]+(?=\s*(\)|&&|\|\||;|\?|$))"
    sub("drop-and-term", r" && " + term, "")
    sub("drop-or-term", r" \|\| " + term, "")
    sub("swap-mux", r"\? ([\w.'\[\]:]+) : ([\w.'\[\]]+)", r"? \2 : \1")
    sub("less-to-less-equal", r"(?<![<=]) < (?!=)", " <= ")
    sub("constant-plus-one", r"'d(\d+)\b", lambda m: f"'d{int(m.group(1)) + 1}")
    sub("constant-plus-one", r"(?<![\w'.\[:])([1-9]\d*)(?=\s*[;)])",
        lambda m: str(int(m.group(1)) + 1))
    sub("reset-value", r"<= '0;", "<= '1;")
    sub("reset-value", r"<= 1'b0;", "<= 1'b1;")
    sub("reset-value", r"<= 1'b1;", "<= 1'b0;")
    sub("invert-value", r"(<=|=) (~?)([a-z][\w.]*);",
        lambda m: f"{m.group(1)} {'' if m.group(2) else '~'}{m.group(3)};")
    return found


def logic_lines(path):
    """Lines of logic outside assertions, comments and declarations."""
    lines = path.read_text().splitlines()
    skip = 0
    for number, raw in enumerate(lines, 1):
        text = raw.strip()
        if text.startswith("`ifndef SYNTHESIS"):
            skip += 1
        elif text.startswith("`endif") and skip:
            skip -= 1
        if skip or "rst_n" in text or not text or text.startswith((
                "//", "`", ".", "module", "import",
                "parameter", "localparam", "input", "output", "logic",
                "typedef", "for (genvar")):
            continue
        if operators(text):
            yield number, raw


def stream(seed):
    """A fixed byte stream that seeds shuf."""
    data = bytearray()
    for block in range(4096):
        data += hashlib.sha256(f"{seed}:{block}".encode()).digest()
    return bytes(data)


def shuffled(items, seed):
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream(seed))
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"],
                                input="\n".join(items) + "\n", text=True,
                                capture_output=True, check=True)
    return result.stdout.splitlines()


def unit_test(path, tests, names):
    """The first test of the unit that owns the file, else of one that lists
    it, else of the top level."""
    stem = path.stem.removeprefix("elt_")
    owner = "top"
    for unit, files in sorted(tests.items()):
        if str(path) in files and unit != "top":
            owner = unit
    for unit in sorted(tests, key=len, reverse=True):
        if stem == unit or stem.startswith(unit + "_"):
            owner = unit
            break
    for name in names:
        if name == owner or name.startswith(owner + "."):
            return name
    return owner


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--files", default="rtl/elt_tsu.f")
    parser.add_argument("--dv", default="dv")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = []
    if table.exists():
        rows = [line.split("\t") for line in table.read_text().splitlines()[1:]
                if line.strip()]
    taken = {(row[1], row[3].strip()) for row in rows}

    tests = {}
    for listing in pathlib.Path(args.dv).glob("*/tb.f"):
        tests[listing.parent.name] = listing.read_text().split()
    listed = subprocess.run(["scripts/list_tests.sh", args.dv], text=True,
                            capture_output=True, check=True).stdout
    names = re.findall(r"^TESTS \+= (\S+)$", listed, re.M)

    control, data = [], []
    for path in sorted(map(pathlib.Path, pathlib.Path(args.files).read_text().split())):
        if path.stem.endswith("_pkg"):
            continue
        for number, raw in logic_lines(path):
            if (str(path), raw.strip()) in taken:
                continue
            key = f"{path}:{number}"
            (control if CONTROL.search(raw) else data).append(key)

    wanted = args.count // 2
    draw_seed = f"{args.seed}:{len(rows)}"
    picked = (shuffled(control, draw_seed + ":control")[:wanted] +
              shuffled(data, draw_seed + ":data")[:args.count - wanted])

    # Pruned rows leave gaps, so number on from the highest id
    next_id = max((int(row[0][1:]) for row in rows), default=0) + 1
    for key in picked:
        name, number = key.rsplit(":", 1)
        path = pathlib.Path(name)
        raw = path.read_text().splitlines()[int(number) - 1]
        choices = operators(raw.strip())
        digest = hashlib.sha256(f"{args.seed}:{key}".encode()).digest()
        operator, new = choices[digest[0] % len(choices)]
        rows.append([f"m{next_id:02d}", name, number, raw.strip(), new,
                     operator, unit_test(path, tests, names), "drawn"])
        next_id += 1

    table.parent.mkdir(parents=True, exist_ok=True)
    table.write_text("\n".join("\t".join(row) for row in [COLUMNS] + rows) + "\n")
    print(f"{len(picked)} mutants added, {len(rows)} in {table}")


if __name__ == "__main__":
    main()
