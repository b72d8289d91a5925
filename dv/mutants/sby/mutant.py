# Verbatim sby file section holding one row of the mutant table applied to its RTL file
import os


def mutant_file(row_id, module, name):
    table = os.environ.get("MUTANT_TABLE", "../mutants.tsv")
    row = None
    with open(table) as rows:
        for line in rows:
            fields = line.rstrip("\n").split("\t")
            if not line.startswith("#") and fields[0] == row_id:
                row = fields
    if row is None:
        raise SystemExit(f"mutant.py: no row {row_id} in {table}")

    # same rule as prove.sh: the old text must be on its line, and the new text keeps the indent
    path, number, old, new = row[3], int(row[4]), row[5], row[6]
    with open(os.path.join("../../..", path)) as rtl:
        lines = rtl.read().split("\n")
    current = lines[number - 1]
    if current.strip(" \t") != old:
        raise SystemExit(f"mutant.py: {row_id} does not apply to {path}:{number}")
    lines[number - 1] = current[: len(current) - len(current.lstrip(" \t"))] + new

    header = f"module {module} ("
    if lines.count(header) != 1:
        raise SystemExit(f"mutant.py: {path} has no single line '{header}'")
    lines[lines.index(header)] = f"module {module}_mutant ("
    return [f"[file {name}]"] + lines
