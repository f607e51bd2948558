#!/usr/bin/env python3
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "beq_eq_regs.h"
INCLUDE = ROOT / "rtl" / "include" / "beq_regs.vh"
SPEC = ROOT / "doc" / "eq_interface.rst"

# header field: (register, label fragment of the specification field)
FIELDS = {
    "BUILD_LANES": ("BUILD", "LANES"),
    "BUILD_FFE_POST": ("BUILD", "FFE_POST"),
    "BUILD_MLSD": ("BUILD", "MLSD built"),
    "BUILD_TAPS": ("BUILD", "FFE taps"),
    "CTRL_THR_EN": ("CTRL", "THR_EN"),
    "MODE_MODE": ("MODE", "MODE"),
    "STATUS_MODE": ("STATUS", "mode in use"),
    "STATUS_SWITCH": ("STATUS", "switch in progress"),
    "COEF": ("LEVEL", "``L``"),
}


def spec_registers():
    lines = SPEC.read_text().splitlines()
    start = next(i for i, line in enumerate(lines) if line.startswith("offset  name"))
    rows, current = {}, None
    for line in lines[start + 2:]:
        if line.startswith("======"):
            break
        match = re.match(r"0x([0-9A-F]{3})\s+(\S+)\s+(RO|RW|WO)\s+(.*)", line)
        if match:
            current = {"offset": int(match.group(1), 16), "text": match.group(4)}
            rows[re.sub(r"0\.\.\d+$", "", match.group(2))] = current
        elif current is not None and line.strip():
            current["text"] += " " + line.strip()
    return rows


def spec_field(text, label):
    for match in re.finditer(r"\[(\d+)(?::(\d+))?\]\s+([^\[]*)", text):
        if label in match.group(3):
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            return low, (1 << (high - low + 1)) - 1
    return None


def main():
    header = {m.group(1): m.group(2) for m in re.finditer(
        r"#define\s+BEQ_(\w+)(?:\([a-z]\))?\s+\(?(0x[0-9A-Fa-f]+|\d+)u?", HEADER.read_text())}
    include = {m.group(1): int(m.group(2), 16) for m in re.finditer(
        r"localparam\s+\[11:0\]\s+BEQ_REG_(\w+)\s*=\s*12'h([0-9A-Fa-f]+)", INCLUDE.read_text())}
    spec = spec_registers()
    errors = []

    for name, row in spec.items():
        key = "TAP" if name == "TAP" else name
        found = int(header.get(key, "-1"), 0)
        if found != row["offset"]:
            errors.append(f"{name}: header offset {found:#x}, specification {row['offset']:#05x}")
        vh_name = "TAP0" if name == "TAP" else name
        if include.get(vh_name) != row["offset"]:
            errors.append(f"{name}: include {include.get(vh_name)}, specification {row['offset']:#05x}")

    id_text = re.search(r"0x([0-9A-F]{8})", spec["ID"]["text"]).group(1)
    if int(header.get("ID_VALUE", "-1"), 0) != int(id_text, 16):
        errors.append(f"ID_VALUE: header {header.get('ID_VALUE')}, specification 0x{id_text}")

    for field, (register, label) in FIELDS.items():
        expected = spec_field(spec[register]["text"], label)
        found = (int(header.get(f"{field}_SHIFT", "-1"), 0), int(header.get(f"{field}_MASK", "-1"), 0))
        if expected is None or found != expected:
            errors.append(f"{field}: header shift and mask {found}, specification {expected}")

    for error in errors:
        print(error)
    print(f"{len(spec)} registers and {len(FIELDS)} fields checked, {len(errors)} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
