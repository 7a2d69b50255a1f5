#!/usr/bin/env python3
"""Prove a surviving mutant equal to the unmutated unit with eqy."""

import argparse
import importlib.util
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]

spec = importlib.util.spec_from_file_location("run_mutants", ROOT / "scripts/run_mutants.py")
run_mutants = importlib.util.module_from_spec(spec)
spec.loader.exec_module(run_mutants)

# The unit is the module of the mutated file, seen through its own ports.
# Ports and flip-flops of like names are matched, and the sat strategy proves
# every partition by induction from an arbitrary state.
CONFIG = """\
[gold]
read_slang -D SYNTHESIS --top {top} -F {gold}
prep -top {top}

[gate]
read_slang -D SYNTHESIS --top {top} -F {gate}
prep -top {top}
{match}
[strategy sat]
use sat
depth {depth}
"""

# A changed reset value makes the register itself differ, so it is left
# unmatched, with the wires computed from it before its use is gated, and
# the proof has to show that the difference never reaches an output or a
# matched register.
NOMATCH = """
gold-nomatch {name}
gate-nomatch {name}
"""

# Registers whose driving flip-flop is pulled into every partition that reads
# them, where the proof needs their reset relation
AMEND = """
[partition {top}]
{lines}
"""


def file_list(rtl, folder, name):
    listing = folder / name
    listing.write_text("".join(f"{rtl.resolve() / pathlib.Path(line).name}\n"
                               for line in (ROOT / "rtl/elt_tsu.f").read_text().split()))
    return listing


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--build", default=str(ROOT / "build/mutants/eqy"))
    parser.add_argument("--depth", type=int, default=5)
    parser.add_argument("--jobs", default="3")
    parser.add_argument("--nomatch", action="append", default=[])
    parser.add_argument("--amend", action="append", default=[])
    args = parser.parse_args()

    _, rows = run_mutants.read_table(pathlib.Path(args.table))
    rows = {row["id"]: row for row in rows}
    failures = 0
    for ident in args.ids:
        row = rows[ident]
        folder = pathlib.Path(args.build).resolve() / ident
        if folder.exists():
            shutil.rmtree(folder)
        folder.mkdir(parents=True)
        shutil.copytree(ROOT / "rtl", folder / "gold")
        shutil.copytree(ROOT / "rtl", folder / "gate")
        if not run_mutants.apply(row, ROOT / "rtl", folder / "gate"):
            print(f"{ident}: line gone")
            failures += 1
            continue

        top = pathlib.Path(row["file"]).stem
        unmatched = list(args.nomatch)
        if row["operator"] == "reset-value":
            unmatched.insert(0, re.match(r"(\w+)", row["old"]).group(1))
        match = ""
        if unmatched:
            match = f"\n[match {top}]" + "".join(NOMATCH.format(name=name) for name in unmatched)
        if args.amend:
            match += AMEND.format(top=top, lines="\n".join(f"amend {name}" for name in args.amend))
        config = folder / f"{ident}.eqy"
        config.write_text(CONFIG.format(top=top, depth=args.depth, match=match,
                                        gold=file_list(folder / "gold", folder, "gold.f"),
                                        gate=file_list(folder / "gate", folder, "gate.f")))

        with open(folder / "eqy.log", "w") as log:
            done = subprocess.run(["eqy", "-f", "-j", args.jobs, "-d", str(folder / "work"),
                                   str(config)], cwd=folder, stdout=log, stderr=subprocess.STDOUT)
        text = (folder / "eqy.log").read_text()
        proved = done.returncode == 0 and "Successfully proved designs equivalent" in text
        print(f"{ident}: {'proved equivalent' if proved else 'not proved'} ({folder / 'eqy.log'})")
        failures += not proved
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
