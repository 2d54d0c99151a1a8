"""Mutant table access shared by the draw and the runner."""

from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")
ENABLED = Path("dv/mutants/enabled.txt")
LAST_ID = "# last id:"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run
# applies to a copy of the tree under build/mutants/ID, never to rtl/, to see
# whether the unit's own test catches it. The rows were drawn by
# dv/mutants/draw, which is committed beside this file. A row leaves only when
# it does not build or its line is gone, and later draws only add rows.
# A survivor may be waived with a reason in the last column, at most two.
# Ids are never reused; the line below keeps the highest one drawn.
"""


def read_table(path=TABLE):
    """Rows of the table, and the highest id ever drawn into it."""
    rows = []
    last_id = 0
    if not path.exists():
        return rows, last_id
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith(LAST_ID):
            last_id = int(line[len(LAST_ID):].strip().lstrip("m"))
            continue
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) < len(COLUMNS) - 1 or len(fields) > len(COLUMNS):
            raise SystemExit(f"{path}:{number}: expected {len(COLUMNS)} columns, found {len(fields)}")
        fields += [""] * (len(COLUMNS) - len(fields))
        row = dict(zip(COLUMNS, fields))
        row["line"] = int(row["line"])
        rows.append(row)
        last_id = max(last_id, int(row["id"].lstrip("m")))
    return rows, last_id


def write_table(rows, last_id, path=TABLE):
    lines = [HEADER.rstrip("\n"), f"{LAST_ID} m{last_id:03d}", "\t".join(COLUMNS)]
    for row in rows:
        lines.append("\t".join(str(row[column]) for column in COLUMNS))
    path.write_text("\n".join(lines) + "\n")


def read_enabled(path=ENABLED):
    units = []
    if not path.exists():
        return units
    for line in path.read_text().splitlines():
        text = line.split("#", 1)[0].strip()
        if text:
            units.append(text)
    return units


def locate(row, root=Path(".")):
    """Line number of the row's old text, or None when the line is gone.

    The recorded line wins. When edits above it have moved the text, the
    identical line nearest to the recorded number is taken instead.
    """
    path = root / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines()
    number = row["line"]
    if 1 <= number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda match: (abs(match - number), match))


def apply(row, number, root):
    """Replace the old text at the line with the new, keeping the indent."""
    path = root / row["file"]
    lines = path.read_text().split("\n")
    text = lines[number - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
