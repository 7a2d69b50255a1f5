#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of rtl/ and run its test.

Only the mutants of the units listed for CI run, unless --all is given. A
mutant is killed when its test fails. A build error or a wall-clock time-out
is not a kill. With --prune, rows that do not build or whose line is gone
leave the table.
"""

import argparse
import pathlib
import re
import shutil
import subprocess
import sys


def read_table(path):
    lines = path.read_text().splitlines()
    header = lines[0].split("\t")
    return header, [dict(zip(header, line.split("\t"))) for line in lines[1:] if line]


def apply(row, source, target):
    """Writes the mutated copy; returns False if the line is gone."""
    path = target / pathlib.Path(row["file"]).relative_to("rtl")
    original = source / pathlib.Path(row["file"]).relative_to("rtl")
    if not original.exists():
        return False
    lines = original.read_text().splitlines(True)
    number = int(row["line"]) - 1
    if not (0 <= number < len(lines) and lines[number].strip() == row["old"]):
        # The file has changed since the draw: take the copy of the old text
        # nearest the drawn line, and call the line gone if two are as near
        found = sorted((abs(i - number), i) for i, line in enumerate(lines)
                       if line.strip() == row["old"])
        if not found or (len(found) > 1 and found[0][0] == found[1][0]):
            return False
        number = found[0][1]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def relocated(listing, folder):
    """The file list with nested lists expanded and rtl/ moved to the copy."""
    lines = []
    for line in listing.read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] == "-f":
            lines += relocated(pathlib.Path(words[1]), folder)
        elif len(words) == 1 and words[0].startswith("rtl/"):
            lines.append(str(folder / words[0]))
        else:
            lines.append(line)
    return lines


def prepare(name, test, folder, mutant=None):
    """A copy of rtl/, optionally mutated, and the test's file list on it."""
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree("rtl", folder / "rtl")
    if mutant and not apply(mutant, pathlib.Path("rtl"), folder / "rtl"):
        return False
    listing = pathlib.Path("dv") / test.split(".")[0] / "tb.f"
    if not listing.exists():
        return False
    (folder / "test.f").write_text("\n".join(relocated(listing, folder)) + "\n")
    (folder / "test").write_text(test + "\n")
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("units")
    parser.add_argument("build")
    parser.add_argument("--make", default="make")
    parser.add_argument("--jobs", default="2")
    parser.add_argument("--least-timeout", type=int, default=120)
    parser.add_argument("--all", action="store_true")
    parser.add_argument("--prune", action="store_true")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    header, rows = read_table(table)
    units_file = pathlib.Path(args.units)
    enabled = set(units_file.read_text().split()) if units_file.exists() else set()
    chosen = [row for row in rows
              if args.all or row["test"].split(".")[0] in enabled]
    if not chosen:
        print("no mutants enabled")
        print("0 killed, 0 survived")
        return 0

    listed = subprocess.run(["scripts/list_tests.sh", "dv"], text=True,
                            capture_output=True, check=True).stdout
    names = set(re.findall(r"^TESTS \+= (\S+)$", listed, re.M))

    build = pathlib.Path(args.build)
    make = [args.make, "-j", args.jobs, "--no-print-directory"]

    def result(folder):
        path = folder / f"{folder.name}.result"
        return path.read_text().strip() if path.exists() else "FAIL not run"

    # Unmutated baselines first; a mutant may take ten times its baseline
    bases = []
    for test in sorted({row["test"] for row in chosen} & names):
        if prepare(test, test, build / f"base.{test}"):
            bases.append(f"mutant-run-base.{test}")
    subprocess.run(make + bases)
    longest = 0
    for target in bases:
        words = result(build / target.removeprefix("mutant-run-")).split()
        if words[0] == "PASS" and words[-1] == "s":
            longest = max(longest, int(words[-2]))
    limit = max(args.least_timeout, 10 * longest)

    outcome = {}
    targets = []
    for row in chosen:
        if row["test"] not in names:
            outcome[row["id"]] = "unknown test"
        elif prepare(row["id"], row["test"], build / row["id"], row):
            targets.append(f"mutant-run-{row['id']}")
        else:
            outcome[row["id"]] = "gone"
    subprocess.run(make + [f"MUTANT_TIMEOUT={limit}", *targets])

    failures = 0
    counts = {}
    for row in chosen:
        base = result(build / f"base.{row['test']}")
        if row["id"] not in outcome:
            seen = result(build / row["id"])
            if not base.startswith("PASS"):
                outcome[row["id"]] = "baseline fails"
            elif seen.startswith("NO-BUILD"):
                outcome[row["id"]] = "no build"
            elif seen.startswith("PASS"):
                outcome[row["id"]] = "survived"
            elif "timed out" in seen:
                outcome[row["id"]] = "timed out"
            else:
                outcome[row["id"]] = "killed"
        state = outcome[row["id"]]
        waived = row["status"].startswith(("waived", "equivalent"))
        if state != "killed" and not (state == "survived" and waived):
            failures += 1
        counts[state] = counts.get(state, 0) + 1
        print(f"{row['id']:5} {row['file']:32} {row['operator']:20} {row['test']:20} {state}")

    (build / "outcome.tsv").write_text(
        "".join(f"{key}\t{value}\n" for key, value in sorted(outcome.items())))
    if args.prune:
        keep = [row for row in rows if outcome.get(row["id"]) not in ("gone", "no build")]
        table.write_text("\t".join(header) + "\n" + "".join(
            "\t".join(row[column] for column in header) + "\n" for row in keep))
        print(f"{len(rows) - len(keep)} rows left the table")

    others = ", ".join(f"{count} {state}" for state, count in sorted(counts.items())
                       if state not in ("killed", "survived"))
    if others:
        print(others)
    print(f"{counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
