import os
import pathlib
import re
import shutil
import subprocess

import pytest

import hh_regmap

ROOT = pathlib.Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "hh_regs.h"
CFLAGS = ["-std=c99", "-pedantic", "-Wall", "-Wextra", "-Werror"]

# Header names of the fields that the table gives as bit ranges. Every HI register
# shares one mask.
RANGE_STEMS = {"index": "HH_RING_INDEX", "entries": "HH_RING_SIZE", "reads": "HH_OUTST_M_RD",
               "writes": "HH_OUTST_M_WR"}

_OBJECT_MACRO = re.compile(r"^[ \t]*#[ \t]*define[ \t]+(HH_\w+)[ \t]+\S", re.M)
_REGISTER_MACRO = re.compile(r"HH_REG_(\w+)$")
_RESET_MACRO = re.compile(r"HH_(\w+)_(RESET|VALUE)$")


def compiler():
    name = os.environ.get("CC", "gcc")
    path = shutil.which(name)
    assert path, f"no C compiler '{name}' on PATH, so the register header cannot be checked"
    return path


@pytest.fixture(scope="module")
def macros(tmp_path_factory):
    """Value of every object-like HH_ macro, as the C compiler evaluates it."""
    names = _OBJECT_MACRO.findall(HEADER.read_text())
    folder = tmp_path_factory.mktemp("regs_header")
    source = folder / "dump.c"
    lines = ["#include <stdio.h>", '#include "hh_regs.h"', "int main(void) {"]
    lines += [f'  printf("{name} %llu\\n", (unsigned long long)({name}));' for name in names]
    lines += ["  return 0;", "}"]
    source.write_text("\n".join(lines) + "\n")

    binary = folder / "dump"
    build = subprocess.run([compiler(), *CFLAGS, "-I", str(HEADER.parent), "-o", str(binary),
                            str(source)], capture_output=True, text=True)
    assert build.returncode == 0, build.stderr
    run = subprocess.run([str(binary)], capture_output=True, text=True, check=True)
    values = {}
    for line in run.stdout.splitlines():
        name, value = line.split()
        values[name] = int(value)
    assert len(values) == len(names)
    return values


@pytest.fixture(scope="module")
def table():
    return hh_regmap.registers()


def stem_of(owners, field):
    if field.name.isupper():
        return "HH_" + os.path.commonprefix(owners).rstrip("_") + "_" + field.name
    if all(owner.endswith("_HI") for owner in owners):
        return "HH_HI"
    return RANGE_STEMS.get(field.name)


def field_problems(macros, owners, field):
    """Problems of one field's macros, and the macros it uses."""
    stem = stem_of(owners, field)
    where = f"{'/'.join(owners)} {field.name}"
    if stem is None:
        return [f"{where}: no header name is known for this field"], set()

    mask = ((1 << field.width) - 1) << field.lsb
    if field.width == 1 and stem + "_MASK" not in macros:
        if stem not in macros:
            return [f"{where}: header lacks {stem}"], set()
        if macros[stem] != mask:
            return [f"{stem} is {macros[stem]:#x}, the table gives bit {field.lsb}"], {stem}
        return [], {stem}

    problems = []
    used = {stem + "_MASK", stem + "_SHIFT"} & macros.keys()
    if stem + "_MASK" not in macros:
        problems.append(f"{where}: header lacks {stem}_MASK")
    elif macros[stem + "_MASK"] != mask:
        problems.append(f"{stem}_MASK is {macros[stem + '_MASK']:#x}, the table gives {mask:#x}")
    if stem + "_SHIFT" in macros:
        if macros[stem + "_SHIFT"] != field.lsb:
            problems.append(f"{stem}_SHIFT is {macros[stem + '_SHIFT']}, "
                            f"the table gives {field.lsb}")
    elif field.lsb:
        problems.append(f"{where}: header lacks {stem}_SHIFT")
    return problems, used


def test_header_compiles_alone():
    result = subprocess.run([compiler(), *CFLAGS, "-fsyntax-only", "-x", "c", str(HEADER)],
                            capture_output=True, text=True)
    assert result.returncode == 0, result.stderr


def test_table_and_bit_tables_are_found(table):
    groups = hh_regmap.fields()
    assert [register.name for register in table[:2]] == ["ID", "VERSION"]
    assert ("STATUS",) in groups and ("IRQ_STATUS", "IRQ_ENABLE") in groups


def test_register_offsets(macros, table):
    problems = []
    for register in table:
        name = "HH_REG_" + register.name
        if name not in macros:
            problems.append(f"{register.name}: header lacks {name}")
        elif macros[name] != register.offset:
            problems.append(f"{name} is {macros[name]:#05x}, the table gives "
                            f"{register.offset:#05x}")

    known = {register.name for register in table}
    for name in macros:
        match = _REGISTER_MACRO.match(name)
        if match and match.group(1) not in known:
            problems.append(f"{name} names no register of the table")
    assert not problems, "\n".join(problems)


def test_reset_values(macros, table):
    resets = {register.name: register.reset for register in table}
    problems = []
    for name, value in macros.items():
        match = _RESET_MACRO.match(name)
        if not match:
            continue
        register = match.group(1)
        if register not in resets:
            problems.append(f"{name} names no register of the table")
        elif value != resets[register]:
            problems.append(f"{name} is {value:#010x}, the table gives {resets[register]:#010x}")
    assert not problems, "\n".join(problems)


def test_register_fields(macros, table):
    problems = []
    used = set()
    prefixes = set()
    for owners, group in hh_regmap.fields().items():
        prefixes.add("HH_" + os.path.commonprefix(owners).rstrip("_") + "_")
        for field in group:
            found, names = field_problems(macros, owners, field)
            problems += found
            used |= names

    # field macros the table lacks
    for name in macros:
        if any(name.startswith(prefix) for prefix in prefixes) and name not in used \
                and not _RESET_MACRO.match(name):
            problems.append(f"{name} names no field of the table")
    assert not problems, "\n".join(problems)


def spec_table(first_header, holding):
    """Rows of the one interface table whose header starts with first_header and whose
    rows name holding in some column."""
    lines = hh_regmap.SPEC.read_text().splitlines()
    found = [rows for _, header, rows in hh_regmap.simple_tables(lines)
             if header[:len(first_header)] == first_header
             and any(holding in row for row in rows)]
    assert len(found) == 1, f"interface.rst: no single table with {holding} under {first_header}"
    return found[0]


def named_codes(macros, prefix, rows, base):
    """Problems of the code macros against a table of (code, name) rows."""
    problems = []
    named = set()
    for row in rows:
        name = prefix + row[1]
        named.add(name)
        if name not in macros:
            problems.append(f"header lacks {name}")
        elif macros[name] != int(row[0], base):
            problems.append(f"{name} is {macros[name]}, the table gives {row[0]}")
    for name in macros:
        if name.startswith(prefix) and name != prefix + "NONE" and name not in named:
            problems.append(f"{name} names no row of the table")
    return problems


def test_error_codes(macros):
    problems = named_codes(macros, "HH_ERR_", spec_table(["code", "name"], "DESC_READ"), 16)
    assert not problems, "\n".join(problems)


def test_parse_checks(macros):
    problems = named_codes(macros, "HH_MAL_", spec_table(["sub", "name"], "OPCODE"), 10)
    assert not problems, "\n".join(problems)


@pytest.mark.parametrize("letter, holding", [("D", "OPCODE"), ("C", "SUBCODE")])
def test_entry_fields(macros, letter, holding):
    """Fields of the descriptor and completion words 0 to 7 that the header names. A
    field of a whole word has no macro, and the reserved bits of a word share one."""
    problems = []
    reserved = {}
    for row in spec_table(["word", "bits"], holding):
        if not row[0].isdigit() or int(row[0]) > 7:
            continue
        word = int(row[0])
        high, _, low = row[1].partition(":")
        low = low or high
        width = int(high) - int(low) + 1
        mask = ((1 << width) - 1) << int(low)
        if row[2] == "reserved":
            reserved[word] = reserved.get(word, 0) | mask
            continue
        if width == 32:
            continue
        stem = f"HH_{letter}{word}_{row[2]}"
        if width == 1 and stem in macros:
            if macros[stem] != mask:
                problems.append(f"{stem} is {macros[stem]:#x}, the table gives {mask:#x}")
            continue
        if stem + "_MASK" not in macros:
            problems.append(f"header lacks {stem}_MASK")
        elif macros[stem + "_MASK"] != mask:
            problems.append(f"{stem}_MASK is {macros[stem + '_MASK']:#x}, the table gives "
                            f"{mask:#x}")
        if int(low) and macros.get(stem + "_SHIFT") != int(low):
            problems.append(f"{stem}_SHIFT should be {low}")
    if letter == "D":
        for word, mask in reserved.items():
            name = f"HH_D{word}_RESERVED_MASK"
            if macros.get(name) != mask:
                problems.append(f"{name} should be {mask:#010x}")
        for name in macros:
            match = re.match(r"HH_D(\d)_RESERVED_MASK$", name)
            if match and int(match.group(1)) not in reserved:
                problems.append(f"{name}: word {match.group(1)} has no reserved bits")
    assert not problems, "\n".join(problems)


def spec_entry(term):
    """Body of one definition-list entry of the memory layouts, on one line."""
    lines = hh_regmap.SPEC.read_text().splitlines()
    starts = [index for index, line in enumerate(lines) if line == term]
    assert len(starts) == 1, f"interface.rst: no single entry '{term}'"
    body = []
    for line in lines[starts[0] + 1:]:
        if line.strip() and not line.startswith(" "):
            break
        body.append(line.strip())
    return " ".join(" ".join(body).split())


def spec_number(text, pattern, what):
    match = re.search(pattern, text)
    assert match, f"interface.rst: {what} not found"
    return [int(group.replace(",", "")) for group in match.groups()]


def spec_alignments():
    """Alignment in bytes of every base that the register notes list, by name. A name
    without a size of its own takes the size that follows it."""
    text = " ".join(hh_regmap.SPEC.read_text().split())
    match = re.search(r"The base registers must be aligned \(([^)]*)\)", text)
    assert match, "interface.rst: list of base alignments not found"
    sizes = {}
    waiting = []
    for item in re.split(r",\s*|\s+and\s+", match.group(1)):
        sized = re.fullmatch(r"(.*?)\s+([\d,]+) (bytes|KB)", item)
        if not sized:
            waiting.append(item)
            continue
        size = int(sized.group(2).replace(",", "")) * (1024 if sized.group(3) == "KB" else 1)
        for name in waiting + [sized.group(1)]:
            sizes[name] = size
        waiting = []
    assert not waiting, f"interface.rst: no alignment for {', '.join(waiting)}"
    return sizes


def header_block(title):
    """Object-like and function-like macro names of one titled block of the header."""
    text = HEADER.read_text()
    start = text.index(f"/* {title} */")
    after = re.compile(r"^/\*|^#endif", re.M).search(text, start + 1)
    return set(re.findall(r"^#define[ \t]+(HH_\w+)", text[start:after.start()], re.M))


def record_address(folder, macro, base, index):
    """The macro's address for a base and an index held in the narrowest C types."""
    base_type = "uint32_t" if base >> 32 == 0 else "uint64_t"
    source = folder / "rec_addr.c"
    binary = folder / "rec_addr"
    source.write_text("\n".join([
        "#include <stdint.h>", "#include <stdio.h>", '#include "hh_regs.h"', "int main(void) {",
        f"  {base_type} base = {base:#x}ull;", "  uint8_t index = " + f"{index}u;",
        f'  printf("%llu\\n", (unsigned long long)({macro}(base, index)));',
        "  return 0;", "}"]) + "\n")
    build = subprocess.run([compiler(), *CFLAGS, "-I", str(HEADER.parent), "-o", str(binary),
                            str(source)], capture_output=True, text=True)
    assert build.returncode == 0, build.stderr
    run = subprocess.run([str(binary)], capture_output=True, text=True, check=True)
    return int(run.stdout)


def test_base_alignments(macros):
    names = {"descriptor ring": "HH_DRING_ALIGN", "completion ring": "HH_CRING_ALIGN",
             "pools": "HH_POOL_ALIGN", "the tree-mask table": "HH_MASK_ALIGN",
             "the frequency table": "HH_ROPE_ALIGN", "the logit table": "HH_LOGIT_ALIGN"}
    sizes = spec_alignments()
    problems = []
    for base, name in names.items():
        if base not in sizes:
            problems.append(f"interface.rst gives no alignment for {base}")
        elif macros.get(name) != sizes[base]:
            problems.append(f"{name} should be {sizes[base]}")
    assert not problems, "\n".join(problems)


def test_frequency_record(macros, tmp_path):
    entry = spec_entry("Frequency records")
    record_bytes, = spec_number(entry, r"holds records of ([\d,]+) bytes", "record size")
    stride, = spec_number(entry, r"record i is at ROPE_BASE \+ ([\d,]+) i", "record address")
    word_bits, word_stride = spec_number(entry, r"(\d+)-bit word at byte (\d+) i", "word place")
    high, low = spec_number(entry, r"bits (\d+):(\d+) hold F_i", "phase step bits")
    assert stride == record_bytes and word_stride == word_bits // 8

    expected = {
        "HH_ROPE_ALIGN": spec_alignments()["the frequency table"],
        "HH_ROPE_REC_BYTES": record_bytes,
        "HH_ROPE_WORD_BYTES": word_stride,
        "HH_ROPE_STEP_MASK": ((1 << (high - low + 1)) - 1) << low,
    }
    problems = []
    for name, value in expected.items():
        if name not in macros:
            problems.append(f"header lacks {name}")
        elif macros[name] != value:
            problems.append(f"{name} is {macros[name]:#x}, the specification gives {value:#x}")

    # A base below 2^32 is held in 32 bits, so a sum that the macro does not widen fails.
    for base, index in [(0, 0), (0xBC_0000_0000, 1), (0xFFFF_F000, 255),
                        (0xFFFF_FFFF_F000, 255)]:
        got = record_address(tmp_path, "HH_ROPE_REC_ADDR", base, index)
        if got != base + stride * index:
            problems.append(f"HH_ROPE_REC_ADDR({base:#x}, {index}) is {got:#x}, "
                            f"the specification gives {base + stride * index:#x}")

    unchecked = header_block("FREQUENCY RECORD") - set(expected) - {"HH_ROPE_REC_ADDR"}
    problems += [f"{name} is not checked against the specification" for name in sorted(unchecked)]
    assert not problems, "\n".join(problems)


def test_logit_record(macros, tmp_path):
    entry = spec_entry("Logit records")
    record_bytes, = spec_number(entry, r"holds records of ([\d,]+) bytes", "record size")
    stride, = spec_number(entry, r"record i is at LOGIT_BASE \+ ([\d,]+) i", "record address")
    cap_first, cap_last = spec_number(entry, r"Bytes (\d+) to (\d+) hold CAP", "CAP bytes")
    slope_base, slope_step = spec_number(entry, r"at byte (\d+) \+ (\d+) q", "slope place")
    heads, = spec_number(entry, r"q is below (\d+)", "query heads")
    assert stride == record_bytes and cap_last - cap_first + 1 == slope_step == 4

    expected = {
        "HH_LOGIT_ALIGN": spec_alignments()["the logit table"],
        "HH_LOGIT_REC_BYTES": record_bytes,
        "HH_LOGIT_CAP_BYTE": cap_first,
        "HH_LOGIT_SLOPE_BYTE": slope_base,
        "HH_LOGIT_SLOPE_BYTES": slope_step,
        "HH_LOGIT_HEADS": heads,
    }
    problems = []
    for name, value in expected.items():
        if name not in macros:
            problems.append(f"header lacks {name}")
        elif macros[name] != value:
            problems.append(f"{name} is {macros[name]:#x}, the specification gives {value:#x}")

    # The last slope lies inside the record's first 2,080 bytes, which the entry states.
    used, = spec_number(entry, r"at most its first ([\d,]+) bytes", "used bytes")
    if slope_base + slope_step * heads != used:
        problems.append(f"slopes of {heads} heads end at byte {slope_base + slope_step * heads}, "
                        f"the specification gives {used}")

    for base, index in [(0, 0), (0xBC_0000_0000, 1), (0xFFFF_F000, 255),
                        (0xFFFF_FFFF_F000, 255)]:
        got = record_address(tmp_path, "HH_LOGIT_REC_ADDR", base, index)
        if got != base + stride * index:
            problems.append(f"HH_LOGIT_REC_ADDR({base:#x}, {index}) is {got:#x}, "
                            f"the specification gives {base + stride * index:#x}")

    unchecked = header_block("LOGIT RECORD") - set(expected) - {"HH_LOGIT_REC_ADDR"}
    problems += [f"{name} is not checked against the specification" for name in sorted(unchecked)]
    assert not problems, "\n".join(problems)


@pytest.mark.parametrize("field, prefix", [("DTYPE", "HH_DTYPE_"), ("BLOCK_FMT", "HH_BLOCK_FMT_")])
def test_field_codes(macros, field, prefix):
    """Codes that the descriptor table gives a field as "N NAME" pairs, against the
    header's macros under the field's prefix."""
    rows = [row for row in spec_table(["word", "bits"], "OPCODE") if row[2] == field]
    assert len(rows) == 1, f"interface.rst: no single descriptor row {field}"
    meaning = rows[0][3].split(":")[-1]
    codes = {}
    for item in meaning.split(","):
        words = item.split()
        assert len(words) >= 2 and words[0].isdigit(), f"{field}: cannot read '{item}'"
        codes[prefix + words[1]] = int(words[0])
    problems = []
    for name, value in codes.items():
        if macros.get(name) != value:
            problems.append(f"{name} should be {value}")
    for name in macros:
        if name.startswith(prefix) and name not in codes:
            problems.append(f"{name} names no code of {field}")
    assert not problems, "\n".join(problems)
