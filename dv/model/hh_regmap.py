import collections
import pathlib
import re

SPEC = pathlib.Path(__file__).resolve().parents[2] / "doc" / "interface.rst"

Register = collections.namedtuple("Register", "offset name access reset description")
Field = collections.namedtuple("Field", "name lsb width")

_BORDER = re.compile(r"^=+(?: +=+)+\s*$")
_NAMED_BIT = re.compile(r"\bbit (\d+) ([A-Z][A-Z0-9_]*)")
_RANGE = re.compile(r"([\w-]+) \[(\d+):(\d+)\]")


def _cells(line, starts):
    bounds = list(starts[1:]) + [None]
    return [line[start:end].strip() for start, end in zip(starts, bounds)]


def simple_tables(lines):
    """Yield (caption, header, rows) of every simple table. The caption is the last text
    line above the table."""
    index = 0
    caption = ""
    while index < len(lines):
        line = lines[index]
        if not _BORDER.match(line):
            if line.strip():
                caption = line.strip()
            index += 1
            continue

        starts = [match.start() for match in re.finditer(r"=+", line)]
        borders = [end for end in range(index + 1, len(lines)) if _BORDER.match(lines[end])][:2]
        if len(borders) < 2:
            raise ValueError(f"line {index + 1}: table without its closing border")
        header = _cells(lines[index + 1], starts)
        rows = []
        for body in lines[borders[0] + 1:borders[1]]:
            if not body.strip():
                continue
            # a blank first cell continues the row above
            cells = _cells(body, starts)
            if cells[0] or not rows:
                rows.append(cells)
            else:
                rows[-1] = [" ".join(part for part in pair if part)
                            for pair in zip(rows[-1], cells)]
        yield caption, header, rows
        index = borders[1] + 1
        caption = ""


def _spec_tables(path):
    return list(simple_tables(pathlib.Path(path).read_text().splitlines()))


def registers(path=SPEC):
    """Rows of the register table, in table order."""
    for _, header, rows in _spec_tables(path):
        if header == ["offset", "name", "access", "reset", "description"]:
            return [Register(int(row[0], 16), row[1], row[2], int(row[3], 0), row[4])
                    for row in rows]
    raise ValueError(f"{path}: register table not found")


def fields(path=SPEC):
    """Fields of each register, keyed by the tuple of registers that share them.

    A bit range in a description is named by the word before it. A range above bit 31
    is an address slice, placed from bit 0 of its register, and a range of all 32 bits
    is the register itself and is left out."""
    tables = _spec_tables(path)
    names = {register.name for register in registers(path)}
    groups = collections.defaultdict(list)

    for register in registers(path):
        for match in _NAMED_BIT.finditer(register.description):
            groups[(register.name,)].append(Field(match.group(2), int(match.group(1)), 1))
        for match in _RANGE.finditer(register.description):
            high, low = int(match.group(2)), int(match.group(3))
            width = high - low + 1
            lsb = 0 if high >= 32 else low
            if width < 32:
                groups[(register.name,)].append(Field(match.group(1), lsb, width))

    for caption, header, rows in tables:
        if header[:2] != ["bit", "name"]:
            continue
        owners = tuple(word for word in re.findall(r"[A-Z][A-Z0-9_]*", caption) if word in names)
        if not owners:
            raise ValueError(f"{path}: bit table under '{caption}' names no register")
        for row in rows:
            high, _, low = row[0].partition(":")
            low = low or high
            groups[owners].append(Field(row[1], int(low), int(high) - int(low) + 1))
    return dict(groups)
