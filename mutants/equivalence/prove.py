#!/usr/bin/env python3
# =============================================================================
# prove.py : sequential equivalence proof of one mutant row
# =============================================================================

import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "mutants" / "mutants.tsv"
CONFIGS = ROOT / "mutants" / "equivalence"
WORK = ROOT / "build" / "mutants" / "equivalence"


def read_row(identifier):
    lines = [line for line in TABLE.read_text().splitlines()
             if line and not line.startswith("#")]
    columns = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(columns, line.split("\t")))
        if row["id"] == identifier:
            return row
    raise SystemExit(f"prove.py: no row {identifier} in the mutant table")


# The faulty line replaces the table's line in a copy, as the mutant runs do
def write_gate(row, folder):
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        raise SystemExit(f"prove.py: {row['file']} line {number} no longer holds the row's text")
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    gate = folder / "gate" / source.name
    gate.parent.mkdir(parents=True, exist_ok=True)
    gate.write_text("".join(lines))
    return gate


def main():
    # A second row names the proof to use, so that a proof can be run on a
    # row known to differ, as a control that must fail
    if len(sys.argv) not in (2, 3):
        raise SystemExit("usage: prove.py ID [PROOF_ID]")
    identifier = sys.argv[1]
    proof = sys.argv[-1]
    template = CONFIGS / f"{proof}.eqy"
    if not template.is_file():
        raise SystemExit(f"prove.py: no proof set up for {proof}")
    row = read_row(identifier)
    folder = WORK / (identifier if proof == identifier else f"{identifier}_by_{proof}")
    gate = write_gate(row, folder)
    config = folder / f"{identifier}.eqy"
    config.write_text(template.read_text().replace("@ROOT@", str(ROOT)).replace("@GATE@", str(gate)))

    start = time.monotonic()
    result = subprocess.run(["eqy", "-f", "-j", "2", "-d", str(folder / "run"), str(config)],
                            cwd=folder, capture_output=True, text=True)
    seconds = time.monotonic() - start
    (folder / "eqy.log").write_text(result.stdout + result.stderr)
    marks = [name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR") if (folder / "run" / name).exists()]
    status = marks[0] if marks else "none"
    print(f"{identifier} by the proof of {proof}: eqy exit code {result.returncode}, status {status}, {seconds:.0f} s")
    return 0 if result.returncode == 0 and status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
