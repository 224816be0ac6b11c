"""Register addresses, fields and model item addresses, read from the C register header."""

import pathlib
import re

HEADER = pathlib.Path(__file__).resolve().parents[3] / "sw" / "ashl_bdt_regs.h"
PREFIX = "ASHL_BDT_"
GUARD = PREFIX + "REGS_H"
WORD = 0xFFFFFFFF

TOKEN = re.compile(r"\s*(?:(0[xX][0-9A-Fa-f]+|\d+)[uU]?|(\(uint32_t\))|([A-Za-z_]\w*)"
                   r"|(<<|>>|&&|\|\||[<>]=?|==|[-+*/&|(),]))")
DEFINE = re.compile(r"#define\s+(\w+)(\(([\w\s,]*)\))?(?:\s+(.*))?$")
FIXED = (re.compile(r"#ifndef\s+" + GUARD + "$"), re.compile(r"#define\s+" + GUARD + "$"),
         re.compile(r"#endif$"), re.compile(r"#include\s+<stdint\.h>$"))


class HeaderError(Exception):
    """A line of the register header that the model cannot read."""


def logical_lines(text):
    """Yield (line number, line) with comments removed and continuations joined."""
    text = re.sub(r"/\*.*?\*/", lambda match: "\n" * match.group().count("\n"), text, flags=re.S)
    pending, first = "", None
    for number, line in enumerate(text.split("\n"), 1):
        if first is None:
            first = number
        if line.rstrip().endswith("\\"):
            pending += line.rstrip()[:-1] + " "
            continue
        yield first, (pending + line).strip()
        pending, first = "", None
    if pending:
        raise HeaderError(f"line {first}: continuation runs off the end")


def check_precedence(operator, levels, where):
    """Refuse a comparison that shares its parentheses with & or |, or with another comparison."""
    # Python binds & and | tighter than a comparison and chains comparisons, where C does neither
    if operator == "(":
        levels.append(set())
    elif operator == ")":
        if len(levels) == 1:
            raise HeaderError(f"{where}: unbalanced parentheses")
        levels.pop()
    elif operator in ("&&", "||"):
        levels[-1].clear()
    elif operator in ("<", ">", "<=", ">=", "=="):
        if levels[-1]:
            raise HeaderError(f"{where}: comparison needs parentheses")
        levels[-1].add("compare")
    elif operator in ("&", "|"):
        if "compare" in levels[-1]:
            raise HeaderError(f"{where}: comparison needs parentheses")
        levels[-1].add("bitwise")


def translate(expression, parameters, known, where):
    """C expression of the header to a Python expression over the names in known."""
    out, position = [], 0
    levels = [set()]
    expression = expression.strip()
    while position < len(expression):
        match = TOKEN.match(expression, position)
        if not match:
            raise HeaderError(f"{where}: cannot read '{expression[position:]}'")
        literal, cast, name, operator = match.groups()
        if literal:
            out.append(str(int(literal, 0)))
        elif name:
            short = name[len(PREFIX):] if name.startswith(PREFIX) else None
            if name in parameters:
                out.append(name)
            elif short in known:
                out.append(f"known[{short!r}]")
            else:
                raise HeaderError(f"{where}: unknown name {name}")
        elif operator:
            out.append({"/": "//", "&&": " and ", "||": " or "}.get(operator, operator))
            check_precedence(operator, levels, where)
        elif not cast:
            raise HeaderError(f"{where}: cannot read '{expression[position:]}'")
        position = match.end()
    if not out:
        raise HeaderError(f"{where}: empty value")
    return " ".join(out)


def parse(text):
    """Every define of the header by its name without the prefix, and the names under each section comment."""
    # A parameterised macro becomes a function, any other define an int
    known, sections, section = {}, {}, None
    titles = {text.count("\n", 0, match.start()) + 1: " ".join(match.group(1).split())
              for match in re.finditer(r"/\*(.*?)\*/", text, flags=re.S)}

    for number, line in logical_lines(text):
        if number in titles:
            section = titles[number]
            sections.setdefault(section, [])
        if not line or any(pattern.match(line) for pattern in FIXED):
            continue
        match = DEFINE.match(line)
        if not match or not match.group(1).startswith(PREFIX) or match.group(4) is None:
            raise HeaderError(f"line {number}: cannot read '{line}'")
        name = match.group(1)[len(PREFIX):]
        where = f"line {number} ({match.group(1)})"
        if name in known:
            raise HeaderError(f"{where}: defined twice")
        parameters = [p.strip() for p in match.group(3).split(",")] if match.group(2) else []
        if not all(re.fullmatch(r"[A-Za-z_]\w*", p) for p in parameters):
            raise HeaderError(f"{where}: bad parameter list")
        body = translate(match.group(4), parameters, known, where)
        try:
            function = eval(f"lambda {', '.join(parameters)}: ({body})", {"known": known})
            value = None if parameters else function()
        except Exception as error:
            raise HeaderError(f"{where}: {error}") from error
        if parameters:
            known[name] = lambda *args, function=function: int(function(*args)) & WORD
            known[name].parameters = len(parameters)
        else:
            known[name] = int(value) & WORD
        if section is None:
            raise HeaderError(f"{where}: no section comment above it")
        sections[section].append(name)
    return known, sections


def base_stride(name):
    """Base address and one stride per parameter of a linear macro (for example LANE_ERR)."""
    macro = DEFINES[name]
    count = macro.parameters
    base = macro(*([0] * count))
    strides = []
    for index in range(count):
        one = [0] * count
        one[index] = 1
        two = [0] * count
        two[index] = 2
        stride = macro(*one) - base
        if macro(*two) - base != 2 * stride:
            raise HeaderError(f"{PREFIX}{name} is not a base and a stride")
        strides.append(stride)
    return base, tuple(strides)


def bit_of(name):
    """Bit number of a one-bit define such as IRQ_REFUSED."""
    value = DEFINES[name]
    if value <= 0 or value & (value - 1):
        raise HeaderError(f"{PREFIX}{name} is not a single bit")
    return value.bit_length() - 1


def shift_of(name):
    """Shift of the field NAME_MASK, which must agree with NAME_SHIFT where the header has one."""
    mask = DEFINES[name + "_MASK"]
    shift = (mask & -mask).bit_length() - 1
    if mask == 0 or DEFINES.get(name + "_SHIFT", shift) != shift:
        raise HeaderError(f"{PREFIX}{name}_MASK and _SHIFT disagree")
    return shift


def field(value, name):
    """Field NAME of a register value, by NAME_MASK."""
    return (value & DEFINES[name + "_MASK"]) >> shift_of(name)


def place(value, name):
    """A field value moved to its place in the register, by NAME_MASK."""
    return (value << shift_of(name)) & DEFINES[name + "_MASK"]


DEFINES, SECTIONS = parse(HEADER.read_text())
REGISTER_SECTION = "Register byte offsets"
if REGISTER_SECTION not in SECTIONS:
    raise HeaderError(f"no '{REGISTER_SECTION}' section")
REGISTER_NAMES = tuple(SECTIONS[REGISTER_SECTION])
globals().update(DEFINES)
