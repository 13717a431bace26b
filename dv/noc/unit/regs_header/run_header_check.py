#!/usr/bin/env python3
# NoC register header check runner

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[3]
PACKAGE = ROOT / "rtl" / "noc" / "bfy_noc_pkg.sv"
BUILD = ROOT / "build" / "noc_header"

# package values the header must match, by the name the C check uses
SCALARS = (
    "NOC_NX", "NOC_NY", "NOC_NUM_NODE", "NOC_NUM_REQ", "NOC_NUM_CH", "NOC_NUM_CONN",
    "NOC_NUM_FLOW", "NOC_SLOTS", "NOC_SLOT_W", "NOC_PERIOD_W", "NOC_PEER_W", "NOC_ENTRY_W",
    "NOC_NODE_W", "NOC_PORT_W", "NOC_CONN_W", "NOC_CHAN_POS_W", "NOC_CHAN_POS_MIN",
    "NOC_CHAN_POS_MAX", "NOC_CHAN_POS_RESET", "NOC_LAT_W", "NOC_VIOL_CNT_W",
    "NOC_REG_ID", "NOC_REG_CTRL", "NOC_REG_STATUS", "NOC_REG_ERR", "NOC_REG_CHECK_INFO",
    "NOC_REG_COLL_INFO", "NOC_REG_PERIOD", "NOC_REG_CHAN_POS", "NOC_REG_VIOL_BITS",
    "NOC_REG_TABLE", "NOC_REG_BOUND", "NOC_REG_MAXLAT", "NOC_REG_VIOL_CNT", "NOC_ID_VALUE",
    "NOC_TABLE_ENTRIES_PER_WORD", "NOC_TABLE_WORDS",
    "CTRL_RUN", "CTRL_MON_EN", "CTRL_MON_CLEAR", "CTRL_IE_CHECK", "CTRL_IE_COLL",
    "CTRL_IE_VIOL", "STATUS_RUNNING", "STATUS_IDLE", "STATUS_CHECK_BUSY", "ERR_CHECK",
    "ERR_COLL",
    "PORT_LOCAL", "PORT_EAST", "PORT_WEST", "PORT_SOUTH", "PORT_NORTH",
    "CHECK_NONE", "CHECK_COLLISION", "CHECK_NO_REQUEST", "CHECK_NO_RESPONSE",
    "CHECK_KIND_W", "NOC_PERIOD_RESET",
)

LITERAL = re.compile(r"(\d+)?'([hdbo])([0-9a-fA-F_xzXZ]+)")


def literal_value(match):
    base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)]
    return str(int(match.group(3).replace("_", ""), base))


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def evaluate(expression, values):
    """Value of a constant expression of literals, known names and + - * /, or None."""
    text = LITERAL.sub(literal_value, expression)
    if "$" in text or "'" in text:
        return None
    names = re.findall(r"[A-Za-z_]\w*", text)
    for name in names:
        if name not in values:
            return None
    text = re.sub(r"[A-Za-z_]\w*", lambda match: str(values[match.group(0)]), text)
    if not re.fullmatch(r"[\d\s+\-*/()]+", text):
        return None
    return eval(text.replace("/", "//"), {"__builtins__": {}})


def struct_width(body, values):
    """Width of a packed struct of logic fields, or None."""
    total = 0
    for field in body.split(";"):
        field = field.strip()
        if not field:
            continue
        match = re.fullmatch(r"logic\s*(\[(.+?):(.+?)\])?\s*\w+", field)
        if match is None:
            return None
        if match.group(1) is None:
            total += 1
            continue
        high = evaluate(match.group(2), values)
        low = evaluate(match.group(3), values)
        if high is None or low is None:
            return None
        total += high - low + 1
    return total


def read_package(path):
    text = strip_comments(path.read_text(encoding="utf-8"))
    values = {}

    # enums: members and the width of the base type
    for enum in re.finditer(r"typedef\s+enum\s+logic\s*\[(\d+):0\]\s*\{(.*?)\}\s*(\w+)\s*;", text, re.S):
        for name, value in re.findall(r"(\w+)\s*=\s*([^,]+)", enum.group(2)):
            number = evaluate(value.strip(), values)
            if number is not None:
                values[name] = number
        if enum.group(3) == "bfy_noc_check_e":
            values["CHECK_KIND_W"] = int(enum.group(1)) + 1

    # structs, for $bits of the table entry
    structs = {}
    for struct in re.finditer(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", text, re.S):
        structs[struct.group(2)] = struct.group(1)

    # scalar localparams in file order
    for match in re.finditer(r"localparam\s+(?:int\s+unsigned|logic(?:\s*\[[^\]]*\])?)\s+(\w+)\s*=\s*([^;]*);",
                             text):
        name, expression = match.group(1), match.group(2).strip()
        bits = re.fullmatch(r"\$bits\((\w+)\)", expression)
        if bits:
            body = structs.get(bits.group(1))
            width = struct_width(body, values) if body is not None else None
            if width is not None:
                values[name] = width
            continue
        number = evaluate(expression, values)
        if number is not None:
            values[name] = number

    # generated reset schedule
    tables = None
    table_match = re.search(r"NOC_TABLE_RESET\s*=\s*'\{(.*?)\};", text, re.S)
    if table_match:
        tables = {int(node): int(value.replace("_", ""), 16)
                  for node, value in re.findall(r"(\d+)\s*:\s*(?:\w+'\()?\d+'h([0-9a-fA-F_]+)", table_match.group(1))}
    bounds = None
    bound_match = re.search(r"NOC_BOUND_RESET\s*=\s*'\{(.*?)\};", text, re.S)
    if bound_match:
        bounds = {int(flow): int(value)
                  for flow, value in re.findall(r"(\d+)\s*:\s*(?:\w+'\()?\d+'d(\d+)", bound_match.group(1))}
    return values, tables, bounds


def expected_header(values, tables, bounds):
    lines = ["/* Expected register values, written by run_header_check.py from the package */", ""]
    for name in SCALARS:
        lines.append(f"#define EXP_{name} {values[name]}ul")
    lines.append("")
    lines.append("static const unsigned long exp_table_reset[EXP_NOC_NUM_NODE][EXP_NOC_TABLE_WORDS] = {")
    for node in range(values["NOC_NUM_NODE"]):
        words = [(tables[node] >> (32 * word)) & 0xFFFFFFFF for word in range(values["NOC_TABLE_WORDS"])]
        lines.append("    {" + ", ".join(f"0x{word:08X}ul" for word in words) + "},")
    lines.append("};")
    lines.append("")
    lines.append("static const unsigned long exp_bound_reset[EXP_NOC_NUM_FLOW] = {")
    for flow in range(values["NOC_NUM_FLOW"]):
        lines.append(f"    {bounds[flow]}ul,")
    lines.append("};")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Check sw/include/bfy_noc_regs.h against the NoC package")
    parser.add_argument("--package", type=Path, default=PACKAGE, help="package to read")
    parser.add_argument("--build", type=Path, default=BUILD, help="build folder")
    args = parser.parse_args()

    # read the package
    print(f"reading {args.package.name}", flush=True)
    if not args.package.is_file():
        print(f"package {args.package} not found")
        print("0 passed, 1 failed")
        return 1
    values, tables, bounds = read_package(args.package)
    missing = [name for name in SCALARS if name not in values]
    if tables is None:
        missing.append("NOC_TABLE_RESET")
    elif "NOC_NUM_NODE" in values and sorted(tables) != list(range(values["NOC_NUM_NODE"])):
        missing.append("NOC_TABLE_RESET entries of every node")
    if bounds is None:
        missing.append("NOC_BOUND_RESET")
    elif "NOC_NUM_FLOW" in values and sorted(bounds) != list(range(values["NOC_NUM_FLOW"])):
        missing.append("NOC_BOUND_RESET entries of every flow")
    if missing:
        for name in missing:
            print(f"FAIL missing in the package: {name}")
        print(f"0 passed, {len(missing)} failed")
        return 1
    print(f"read {len(SCALARS)} constants, {len(tables)} reset tables and {len(bounds)} reset bounds",
          flush=True)

    # write the expected values
    args.build.mkdir(parents=True, exist_ok=True)
    (args.build / "noc_expected.h").write_text(expected_header(values, tables, bounds), encoding="utf-8")

    # compile the check
    compiler = shutil.which("gcc")
    if compiler is None:
        print("gcc not found")
        print("0 passed, 1 failed")
        return 1
    binary = args.build / "check_header"
    command = [compiler, "-O2", "-Wall", "-Wextra", "-Werror", "-std=c99",
               f"-I{ROOT / 'sw' / 'include'}", f"-I{args.build}", str(HERE / "check_header.c"),
               "-o", str(binary)]
    print("compiling: " + " ".join(command[:6]) + " check_header.c", flush=True)
    build = subprocess.run(command, text=True, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    print(build.stdout, end="", flush=True)
    if build.returncode != 0:
        print("0 passed, 1 failed")
        return 1

    # run it
    print("running the header check", flush=True)
    run = subprocess.run([str(binary)], text=True, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    print(run.stdout, end="", flush=True)
    lines = run.stdout.splitlines()
    if not lines or " passed, " not in lines[-1]:
        print(f"header check ended without a summary, exit code {run.returncode}")
        print("0 passed, 1 failed")
        return 1
    return 1 if run.returncode else 0


if __name__ == "__main__":
    sys.exit(main())
