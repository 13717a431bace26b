"""Register tables of the interface specification against the testbench map and the C header"""

import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", ".."))

from env import regs  # noqa: E402
from env.params import DFI_REGS, MR_RESET, RESET_PART, TIMING_BITS, TIMING_NAMES, TIMING_RESET  # noqa: E402

ROOT = os.path.join(os.path.dirname(__file__), "..", "..", "..")
SPEC = os.path.join(ROOT, "doc", "interface.rst")
HEADER = os.path.join(ROOT, "sw", "include", "bfy_dmc_regs.h")


def section(text, title):
    lines = text.splitlines()
    for index, line in enumerate(lines):
        if line.strip() == title and index + 1 < len(lines) and set(lines[index + 1].strip()) <= set("-~="):
            return "\n".join(lines[index + 2:])
    raise AssertionError(f"no section {title} in the specification")


def list_table(text):
    """Rows of the first list-table in text, header row included, each cell as one line of text"""
    start = text.index(".. list-table::")
    rows = []
    for line in text[start:].splitlines()[1:]:
        stripped = line.strip()
        if stripped.startswith(":") or not stripped:
            continue
        if not line.startswith("   "):
            break
        if stripped.startswith("* - "):
            rows.append([stripped[4:]])
        elif stripped == "-" or stripped.startswith("- "):
            rows[-1].append(stripped[2:])
        else:
            rows[-1][-1] += " " + stripped
    return rows


def spec_text():
    with open(SPEC, encoding="utf-8") as handle:
        return handle.read()


def register_rows():
    rows = list_table(section(spec_text(), "Registers"))
    assert rows[0] == ["Offset", "Name", "Access", "Reset", "Fields"], rows[0]
    return rows[1:]


def timing_rows():
    rows = list_table(section(spec_text(), "Timing registers"))
    assert rows[0] == ["i", "Name", "Bits", "Reset", "Note"], rows[0]
    return rows[1:]


def header_macros():
    macros = {}
    with open(HEADER, encoding="utf-8") as handle:
        text = handle.read().replace("\\\n", " ")
    for match in re.finditer(r"^#define\s+(\w+)(\(([^)]*)\))?\s+(.+)$", text, re.M):
        name, params, body = match.group(1), match.group(3), match.group(4)
        body = re.sub(r"/\*.*?\*/", "", body).strip()
        macros[name] = ([item.strip() for item in params.split(",")] if params else None, body)
    return macros


def header_value(macros, name, *args):
    params, body = macros[name]
    expression = body.replace("(unsigned)", "")
    expression = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", expression)
    if params:
        for param, value in zip(params, args):
            expression = re.sub(rf"\b{param}\b", str(value), expression)
    for other in sorted(set(re.findall(r"\b[A-Z_][A-Z0-9_]+\b", expression))):
        if other in macros:
            expression = re.sub(rf"\b{other}\b", str(header_value(macros, other)), expression)
    expression = expression.replace("/", "//")
    return eval(expression, {"__builtins__": {}})  # noqa: S307


def number(text):
    text = text.strip("` ").replace(",", "")
    return int(text, 0)


FIXED_ROWS = {"ID", "CTRL", "STATUS", "ERR", "ERR_IRQ_EN", "VIOL", "VIOL_IRQ_EN", "IRQ_STATUS", "REF_MAX", "REF_LIMIT",
              "TPHY_WRLAT", "TPHY_WRDATA", "TRDDATA_EN", "TPHY_RDLAT"}


def field_mask(fields):
    match = re.match(r"(\d+):(\d+)\b", fields)
    if match:
        high, low = int(match.group(1)), int(match.group(2))
        return ((1 << (high + 1)) - 1) & ~((1 << low) - 1)
    bits = [int(item) for item in re.findall(r"(?:^|, )(\d+) ``", fields)]
    return sum(1 << bit for bit in bits)


def test_fixed_registers():
    rows = {row[1].strip("`"): row for row in register_rows() if row[1].strip("`") in FIXED_ROWS}
    assert set(rows) == FIXED_ROWS, sorted(FIXED_ROWS - set(rows))
    macros = header_macros()
    problems = []
    for name, (offset, _, access, reset, fields) in rows.items():
        kind = access.split(",")[0].strip()
        if regs.offset(name) != number(offset):
            problems.append(f"{name}: testbench offset 0x{regs.offset(name):03x}, specification {offset}")
        if header_value(macros, f"BFY_DMC_{name}_OFFSET") != number(offset):
            problems.append(f"{name}: header offset differs from {offset}")
        if regs.ACCESS[name] != kind:
            problems.append(f"{name}: testbench access {regs.ACCESS[name]}, specification {kind}")
        if (name in regs.DRAIN_ONLY) != ("drain-only" in access):
            problems.append(f"{name}: drain-only flag differs from the specification ({access})")
        if regs.RESET[name] != number(reset):
            problems.append(f"{name}: testbench reset 0x{regs.RESET[name]:x}, specification {reset}")
        if header_value(macros, f"BFY_DMC_{name}_RESET") != number(reset):
            problems.append(f"{name}: header reset differs from {reset}")
        if name == "ID":
            continue
        mask = field_mask(fields)
        if regs.FIELDS[name] != mask:
            problems.append(f"{name}: testbench fields 0x{regs.FIELDS[name]:x}, specification 0x{mask:x} ({fields})")
        least = re.search(r"at least (\d+)", fields)
        if regs.MINIMUM[name] != (int(least.group(1)) if least else 0):
            problems.append(f"{name}: testbench minimum {regs.MINIMUM[name]}, specification {fields}")
        header_mask = f"BFY_DMC_{name}_MASK"
        if header_mask in macros and header_value(macros, header_mask) != mask:
            problems.append(f"{name}: header mask 0x{header_value(macros, header_mask):x}, specification 0x{mask:x}")
        if least and header_value(macros, f"BFY_DMC_{name}_MIN") != int(least.group(1)):
            problems.append(f"{name}: header minimum differs from {fields}")
    assert not problems, "\n".join(problems)


def test_bit_positions():
    rows = {row[1].strip("`"): row[4] for row in register_rows()}
    macros = header_macros()
    problems = []
    for register in ("CTRL", "STATUS", "ERR"):
        for bit, field in re.findall(r"(?:^|, )(\d+) ``(\w+)``", rows[register]):
            constant = f"{register}_{field}"
            if getattr(regs, constant, None) != int(bit):
                problems.append(f"{constant}: testbench {getattr(regs, constant, None)}, specification {bit}")
            if header_value(macros, f"BFY_DMC_{constant}_SHIFT") != int(bit):
                problems.append(f"BFY_DMC_{constant}_SHIFT differs from bit {bit}")
            if header_value(macros, f"BFY_DMC_{constant}_MASK") != 1 << int(bit):
                problems.append(f"BFY_DMC_{constant}_MASK differs from bit {bit}")
    assert not problems, "\n".join(problems)


def test_indexed_registers():
    rows = {row[1].strip("`").split(",")[0]: row for row in register_rows()}
    macros = header_macros()
    cases = [
        ("TIMING[i]", "TIMING", "BFY_DMC_TIMING_OFFSET", [(i,) for i in range(25)]),
        ("MR[m]", "MR", "BFY_DMC_MR_OFFSET", [(m,) for m in range(7)]),
        ("PART[r]", "PART", "BFY_DMC_PART_OFFSET", [(r,) for r in range(8)]),
        ("BOUND[r][k]", "BOUND", "BFY_DMC_BOUND_OFFSET", [(r, k) for r in range(8) for k in range(4)]),
        ("MAXLAT[r][k]", "MAXLAT", "BFY_DMC_MAXLAT_OFFSET", [(r, k) for r in range(8) for k in range(4)]),
        ("VIOL_CNT[r]", "VIOL_CNT", "BFY_DMC_VIOL_CNT_OFFSET", [(r,) for r in range(8)]),
    ]
    problems = []
    for key, base, macro, indices in cases:
        row = next((row for name, row in rows.items() if name.startswith(key)), None)
        assert row is not None, f"no {key} row in the specification's register table"
        formula = row[0].strip("`")
        for index in indices:
            names = dict(zip("imrk" if len(index) == 1 else "rk", index))
            if len(index) == 1:
                names = {letter: index[0] for letter in "imr"}
            expected = eval(re.sub(r"(\d+) ([a-z])", r"\1 * \2", formula), {"__builtins__": {}}, names)  # noqa: S307
            label = f"{base}[" + "][".join(str(item) for item in index) + "]"
            if regs.offset(label) != expected:
                problems.append(f"{label}: testbench offset 0x{regs.offset(label):03x}, specification 0x{expected:03x}")
            if header_value(macros, macro, *index) != expected:
                problems.append(f"{label}: header offset 0x{header_value(macros, macro, *index):03x}, specification 0x{expected:03x}")
            kind = row[2].split(",")[0]
            if regs.ACCESS[label] != kind or (label in regs.DRAIN_ONLY) != ("drain-only" in row[2]):
                problems.append(f"{label}: testbench access {regs.ACCESS[label]}, specification {row[2]}")
            mask = field_mask(row[4])
            if mask and regs.FIELDS[label] != mask:
                problems.append(f"{label}: testbench fields 0x{regs.FIELDS[label]:x}, specification {row[4]}")
        if row[3].startswith("0x") and header_value(macros, f"BFY_DMC_{base}_RESET") != number(row[3]):
            problems.append(f"{key}: header reset differs from {row[3]}")
    assert not problems, "\n".join(problems)


def header_timing_name(name):
    return {"T_RESET_CYC": "RESET_CYC", "T_CKE_CYC": "CKE_CYC"}.get(name, name[1:].upper() if name.startswith("t") else name)


def test_timing_table():
    macros = header_macros()
    problems = []
    rows = timing_rows()
    assert len(rows) == len(TIMING_NAMES), f"{len(rows)} timing rows"
    for index, name, bits, reset, note in rows:
        index, name = int(index), name.strip("`")
        short = header_timing_name(name)
        if TIMING_NAMES[index] != name:
            problems.append(f"TIMING[{index}]: testbench name {TIMING_NAMES[index]}, specification {name}")
        if TIMING_BITS[index] != int(bits) or TIMING_RESET[index] != number(reset):
            problems.append(f"{name}: testbench {TIMING_BITS[index]} bits reset {TIMING_RESET[index]}, specification {bits} bits reset {reset}")
        if header_value(macros, f"BFY_DMC_TIMING_{short}") != index:
            problems.append(f"{name}: header index differs from {index}")
        if header_value(macros, f"BFY_DMC_TIMING_{short}_MASK") != (1 << int(bits)) - 1:
            problems.append(f"{name}: header mask differs from {bits} bits")
        if header_value(macros, f"BFY_DMC_TIMING_{short}_RESET") != number(reset):
            problems.append(f"{name}: header reset differs from {reset}")
        least = re.search(r"at least (\d+)", note)
        if regs.MINIMUM[f"TIMING[{index}]"] != (int(least.group(1)) if least else 0):
            problems.append(f"{name}: testbench minimum {regs.MINIMUM[f'TIMING[{index}]']}, specification note {note!r}")
        if least and header_value(macros, f"BFY_DMC_TIMING_{short}_MIN") != int(least.group(1)):
            problems.append(f"{name}: header minimum differs from {note!r}")
    assert not problems, "\n".join(problems)


def test_mode_register_and_partition_resets():
    text = " ".join(section(spec_text(), "Timing registers").split())
    found = dict(re.findall(r"MR(\d) (0x[0-9A-Fa-f]{4})", text))
    assert sorted(found) == [str(m) for m in range(7)], found
    macros = header_macros()
    for m in range(7):
        assert MR_RESET[m] == int(found[str(m)], 16), f"MR{m}: testbench 0x{MR_RESET[m]:04x}, specification {found[str(m)]}"
        assert header_value(macros, f"BFY_DMC_MR{m}_RESET") == int(found[str(m)], 16), f"MR{m}: header differs"
    for r in range(8):
        # bank group r mod 4, bank addresses 2 (r div 4) and one above
        expected = sum(1 << (4 * (r % 4) + 2 * (r // 4) + bit) for bit in (0, 1))
        assert RESET_PART[r] == expected and regs.RESET[f"PART[{r}]"] == expected
        assert header_value(macros, "BFY_DMC_PART_RESET", r) == expected, f"PART[{r}]: header reset differs"
    assert DFI_REGS == [row[1].strip("`") for row in register_rows() if row[1].strip("`") in DFI_REGS]
