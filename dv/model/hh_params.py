import pathlib
import re

INCLUDE_DIR = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "include"
INCLUDE_FILES = ("hh_defs.vh", "hh_desc.vh", "hh_regs.vh", "hh_arith.vh", "hh_pipe.vh",
                 "hh_stream.vh")

_LOCALPARAM = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
_SIZED = re.compile(r"\b\d*'([dhbDHB])([0-9a-fA-F_xXzZ]+)")


def _literal(match):
    base = {"d": 10, "h": 16, "b": 2}[match.group(1).lower()]
    return str(int(match.group(2).replace("_", ""), base))


def _evaluate(expr, names):
    expr = _SIZED.sub(_literal, expr)
    expr = re.sub(r"(?<=\d)_(?=\d)", "", expr)
    if "?" in expr:
        return None
    try:
        return int(eval(expr, {"__builtins__": {}}, names))  # noqa: S307
    except (NameError, SyntaxError, TypeError):
        return None


def load(extra=None):
    names = dict(extra or {})
    for file_name in INCLUDE_FILES:
        for line in (INCLUDE_DIR / file_name).read_text().splitlines():
            line = line.split("//")[0]
            match = _LOCALPARAM.match(line)
            if match:
                value = _evaluate(match.group(2), names)
                if value is not None:
                    names[match.group(1)] = value
    return names


P = load({"NUM_ROWS": 8, "DOT_WIDTH": 128})
