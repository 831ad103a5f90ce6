#!/usr/bin/env python3
# =============================================================================
# gen_regs.py : C header and testbench package from the register map
# =============================================================================
"""Write sw/include/blr_regs.h and dv/env/blr_regs_tb_pkg.sv from
rtl/regs/blr_regs.csv, or check them."""

import argparse
import csv
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
SOURCE = "rtl/regs/blr_regs.csv"
PACKAGE = "rtl/pkg/blr_pkg.sv"
HEADER = "sw/include/blr_regs.h"
TB_PACKAGE = "dv/env/blr_regs_tb_pkg.sv"
ACCESS = {"RO", "RW", "W1C", "WO"}
MAP_COLUMNS = ("register", "offset", "count", "stride", "access", "field",
               "msb", "lsb", "reset", "description")
CODE_COLUMNS = ("register", "field", "enum", "name", "value", "description")


def read_tables(path):
    # Tables are separated by blank lines, each headed by its column names
    tables = {}
    current = None
    for line in path.read_text().splitlines() + [""]:
        if line.startswith("#"):
            continue
        if not line.strip():
            current = None
            continue
        if current is None:
            columns = tuple(next(csv.reader([line])))
            if columns not in (MAP_COLUMNS, CODE_COLUMNS) or columns in tables:
                sys.exit(f"{SOURCE}: unexpected table header {line}")
            current = tables.setdefault(columns, [])
            continue
        row = next(csv.reader([line]))
        if len(row) != len(columns):
            sys.exit(f"{SOURCE}: {len(row)} cells in {line}")
        current.append(dict(zip(columns, row)))
    if MAP_COLUMNS not in tables:
        sys.exit(f"{SOURCE}: no register map")
    return tables[MAP_COLUMNS], tables.get(CODE_COLUMNS, [])


def read_map(rows):
    registers = {}
    for row in rows:
        name = row["register"]
        if row["access"] not in ACCESS:
            sys.exit(f"{SOURCE}: {name}.{row['field']}: bad access {row['access']}")
        msb, lsb = int(row["msb"]), int(row["lsb"])
        if not 0 <= lsb <= msb <= 31:
            sys.exit(f"{SOURCE}: {name}.{row['field']}: bad bit range")
        reg = registers.setdefault(name, {
            "offset": int(row["offset"], 0),
            "count": int(row["count"]),
            "stride": int(row["stride"]),
            "fields": [],
        })
        if reg["offset"] != int(row["offset"], 0):
            sys.exit(f"{SOURCE}: {name}: offsets differ between rows")
        bits = ((1 << (msb - lsb + 1)) - 1) << lsb
        if any(bits & field[4] for field in reg["fields"]):
            sys.exit(f"{SOURCE}: {name}.{row['field']}: fields overlap")
        reg["fields"].append((row["field"], row["reset"], lsb, row["access"], bits, []))
    owner = {}
    for name, reg in registers.items():
        for index in range(reg["count"]):
            address = reg["offset"] + reg["stride"] * index
            if address % 4 or address in owner:
                sys.exit(f"{SOURCE}: {name} at 0x{address:03X} is unaligned or taken")
            owner[address] = name
    return registers


def read_enum(path, name):
    text = re.sub(r"//[^\n]*", "", path.read_text())
    pattern = r"typedef\s+enum\s+logic\s*\[(\d+):0\]\s*\{([^}]*)\}\s*" + name + r"\s*;"
    found = re.findall(pattern, text)
    if len(found) != 1:
        sys.exit(f"{PACKAGE}: no single enum {name}")
    msb, body = found[0]
    members = {}
    for item in body.split(","):
        match = re.fullmatch(r"\s*(\w+)\s*=\s*\d+'d(\d+)\s*", item)
        if not match:
            sys.exit(f"{PACKAGE}: {name}: cannot read member {item.strip()}")
        members[match.group(1)] = int(match.group(2))
    return int(msb) + 1, members


def add_codes(registers, rows):
    # Every code of a field must be exactly the RTL enum that it names
    fields = {}
    for row in rows:
        where = f"{SOURCE}: {row['register']}.{row['field']}"
        reg = registers.get(row["register"])
        field = next((f for f in reg["fields"] if f[0] == row["field"]), None) if reg else None
        if field is None:
            sys.exit(f"{where}: no such field")
        value = int(row["value"], 0)
        if value < 0 or (value << field[2]) & ~field[4]:
            sys.exit(f"{where}: {row['name']} does not fit the field")
        if any(code[0] == row["name"] or code[1] == value for code in field[5]):
            sys.exit(f"{where}: {row['name']} repeats a name or value")
        field[5].append((row["name"], value))
        fields.setdefault((row["register"], row["field"], row["enum"]), field)
    if len({key[:2] for key in fields}) != len(fields):
        sys.exit(f"{SOURCE}: a field names two enums")
    for (register, name, enum), field in fields.items():
        where = f"{SOURCE}: {register}.{name}"
        width, members = read_enum(ROOT / PACKAGE, enum)
        if field[4] >> field[2] != (1 << width) - 1:
            sys.exit(f"{where}: field width differs from {enum}")
        if dict(field[5]) != members:
            sys.exit(f"{where}: codes differ from {enum} in {PACKAGE}")


def render(registers):
    out = [f"/* Generated by sw/gen_regs.py from {SOURCE}. Do not edit. */",
           "#ifndef BLR_REGS_H",
           "#define BLR_REGS_H",
           ""]
    for name, reg in registers.items():
        prefix = f"BLR_{name}"
        if reg["count"] > 1:
            out.append(f"#define {prefix}_OFFSET(n) "
                       f"(0x{reg['offset']:03X}u + 0x{reg['stride']:X}u * (n))")
            out.append(f"#define {prefix}_COUNT {reg['count']}u")
        else:
            out.append(f"#define {prefix}_OFFSET 0x{reg['offset']:03X}u")
        for field, reset, lsb, _, mask, codes in reg["fields"]:
            out.append(f"#define {prefix}_{field}_SHIFT {lsb}u")
            out.append(f"#define {prefix}_{field}_MASK 0x{mask:08X}u")
            # A reset of INDEX is the array index (node map)
            if reset != "INDEX":
                out.append(f"#define {prefix}_{field}_RESET 0x{int(reset, 0):X}u")
            for code, value in codes:
                out.append(f"#define BLR_{code} {value}u")
        out.append("")
    out.append("#endif")
    macros = [line.split()[1].split("(")[0] for line in out if line.startswith("#define")]
    if len(set(macros)) != len(macros):
        sys.exit(f"{SOURCE}: two fields or codes give one macro name")
    return "\n".join(out) + "\n"


def read_addr_width(path):
    text = re.sub(r"//[^\n]*", "", path.read_text())
    found = re.findall(r"localparam\s+int\s+unsigned\s+APB_ADDR_W\s*=\s*(\d+)\s*;", text)
    if len(found) != 1:
        sys.exit(f"{PACKAGE}: no single APB_ADDR_W")
    return int(found[0])


def render_tb_package(registers, width):
    # Offsets only, because the tests hold their own field layouts and resets
    rows = []
    for name, reg in registers.items():
        last = reg["offset"] + reg["stride"] * (reg["count"] - 1)
        if last >= 1 << width:
            sys.exit(f"{SOURCE}: {name} does not fit APB_ADDR_W of {PACKAGE}")
        rows.append((f"logic [{width - 1}:0]", f"{name}_OFFSET",
                     f"{width}'h{reg['offset']:0{(width + 3) // 4}X}"))
        if reg["count"] > 1:
            rows.append(("int unsigned", f"{name}_STRIDE", str(reg["stride"])))
            rows.append(("int unsigned", f"{name}_COUNT", str(reg["count"])))
    type_w = max(len(row[0]) for row in rows)
    name_w = max(len(row[1]) for row in rows)
    rule = "// " + "=" * 77
    out = [rule,
           f"// {pathlib.Path(TB_PACKAGE).name} : register offsets generated by sw/gen_regs.py",
           rule,
           f"// Generated from {SOURCE}. Do not edit.",
           "",
           "package blr_regs_tb_pkg;",
           ""]
    for kind, name, value in rows:
        out.append(f"  localparam {kind:<{type_w}} {name:<{name_w}} = {value};")
    out += ["", "endpackage"]
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true",
                        help="fail if a committed output differs")
    args = parser.parse_args()
    map_rows, code_rows = read_tables(ROOT / SOURCE)
    registers = read_map(map_rows)
    add_codes(registers, code_rows)
    outputs = {
        HEADER: render(registers),
        TB_PACKAGE: render_tb_package(registers, read_addr_width(ROOT / PACKAGE)),
    }
    if args.check:
        status = 0
        for path, text in outputs.items():
            target = ROOT / path
            if not target.exists() or target.read_text() != text:
                print(f"FAIL {path} is not what {SOURCE} generates")
                status = 1
        if status == 0:
            print(f"PASS {HEADER} and {TB_PACKAGE} match {SOURCE}, whose codes match {PACKAGE}")
        return status
    for path, text in outputs.items():
        (ROOT / path).write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
