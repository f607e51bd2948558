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
    "H1_VALUE": ("H1", "``h1``"),
    "COMMIT_GO": ("COMMIT", "to commit"),
    "COMMIT_RESET": ("COMMIT", "to reset every coefficient"),
    "ADAPT_CTRL_EN": ("ADAPT_CTRL", "EN adaptation enable"),
    "ADAPT_CTRL_U_LOG2": ("ADAPT_CTRL", "U_LOG2"),
    "ADAPT_GEAR_MU_FAST": ("ADAPT_GEAR", "MU_FAST"),
    "ADAPT_GEAR_MU_SLOW": ("ADAPT_GEAR", "MU_SLOW"),
    "ADAPT_GEAR_FAST_SETS": ("ADAPT_GEAR", "FAST_SETS"),
    "ADAPT_MASK_COEFS": ("ADAPT_MASK", "coefficient index"),
    "ADAPT_STATUS_ADAPTING": ("ADAPT_STATUS", "ADAPTING"),
    "ADAPT_STATUS_SLOW": ("ADAPT_STATUS", "SLOW"),
    "ADAPT_STATUS_SETTLED": ("ADAPT_STATUS", "SETTLED"),
    "LIMIT_FLAGS_COEFS": ("LIMIT_FLAGS", "coefficient index"),
    "SETTLE_CTRL_SETS": ("SETTLE_CTRL", "SETS"),
    "MON_CTRL_EN": ("MON_CTRL", "EN monitor enable"),
    "MON_CTRL_WIN_LOG2": ("MON_CTRL", "WIN_LOG2"),
    "MON_CTRL_PERIOD_LOG2": ("MON_CTRL", "PERIOD_LOG2"),
    "IRQ_SETTLED": ("IRQ_STATUS", "SETTLED"),
    "IRQ_LIMIT": ("IRQ_STATUS", "LIMIT"),
    "IRQ_MSE": ("IRQ_STATUS", "MSE"),
    "IRQ_ENABLE_ALL": ("IRQ_ENABLE", "IRQ_STATUS bit"),
    "MSE_SUM": ("MSE", "sum of squared errors"),
    "DISAGREE_COUNT": ("DISAGREE", "disagreements"),
    "MSE_THR_VALUE": ("MSE_THR", "threshold"),
    "MON_STATUS_WINDOWS": ("MON_STATUS", "WINDOWS"),
    "LIMIT_LOWER": ("LIMIT", "lower limit"),
    "LIMIT_UPPER": ("LIMIT", "upper limit"),
    "LIMIT_H1_LOWER": ("LIMIT", "lower and"),
    "LIMIT_H1_UPPER": ("LIMIT", "upper, signed"),
}

# Registers whose reset value the header gives as <name>_RESET
RESET_REGISTERS = ("CTRL", "ADAPT_CTRL", "ADAPT_GEAR", "ADAPT_MASK", "SETTLE_CTRL", "MON_CTRL",
                   "IRQ_ENABLE", "MSE_THR")

# Registers whose words repeat: the specification names the first word.
FIRST_WORD = {"TAP": "TAP0", "LIMIT": "LIMIT0"}


def spec_registers():
    lines = SPEC.read_text().splitlines()
    start = next(i for i, line in enumerate(lines) if line.startswith("offset  name"))
    rows, current = {}, None
    for line in lines[start + 2:]:
        if line.startswith("======"):
            break
        match = re.match(r"0x([0-9A-F]{3})\s+(\S+)\s+(RO|RW|WO|W1C)\s+(.*)", line)
        if match:
            current = {"offset": int(match.group(1), 16), "type": match.group(3), "text": match.group(4)}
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


def spec_reset(text):
    """Reset value of a register from the values in parentheses after its fields."""
    value, found = 0, False
    for match in re.finditer(r"\[(\d+)(?::(\d+))?\]\s+([^\[]*)", text):
        low = int(match.group(2)) if match.group(2) else int(match.group(1))
        field_reset = re.search(r"\((0x[0-9A-F]+|\d+)\)", match.group(3))
        if field_reset:
            value |= int(field_reset.group(1), 0) << low
            found = True
    return value if found else None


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
        vh_name = FIRST_WORD.get(name, name)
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

    # Reset values, and the limit words by their signed and unsigned values
    resets = 0
    for name in RESET_REGISTERS:
        expected = spec_reset(spec[name]["text"])
        found = int(header.get(f"{name}_RESET", "-1"), 0)
        resets += 1
        if expected is None or found != expected:
            shown = "not found" if expected is None else f"{expected:#x}"
            errors.append(f"{name}_RESET: header {found:#x}, specification {shown}")
    limits = re.search(r"signed for taps.*?\((0x[0-9A-F]+)\).*?unsigned for ``L``.*?\((0x[0-9A-F]+)\)"
                       r".*?for ``h1``.*?\((0x[0-9A-F]+)\)", spec["LIMIT"]["text"])
    if limits is None:
        errors.append("LIMIT reset words not found in the specification")
    else:
        for macro, text in (("LIMIT_TAP_RESET", limits.group(1)), ("LIMIT_LEVEL_RESET", limits.group(2)),
                            ("LIMIT_H1_RESET", limits.group(3))):
            resets += 1
            if int(header.get(macro, "-1"), 0) != int(text, 16):
                errors.append(f"{macro}: header {header.get(macro)}, specification {text}")

    # Coefficient index of L and h1 in the register bits and words.
    index = re.search(r"(\d+)\s+for\s+``L``\s+and\s+(\d+)\s+for\s+``h1``", SPEC.read_text())
    if index is None:
        errors.append("coefficient index of L and h1 not found in the specification")
    else:
        for macro, text in (("COEF_L", index.group(1)), ("COEF_H1", index.group(2))):
            if int(header.get(macro, "-1"), 0) != int(text):
                errors.append(f"{macro}: header {header.get(macro)}, specification {text}")

    for error in errors:
        print(error)
    types = ", ".join(f"{sum(row['type'] == kind for row in spec.values())} {kind}"
                      for kind in ("RW", "RO", "WO", "W1C"))
    print(f"{len(spec)} registers ({types}), {len(FIELDS)} fields and {resets} reset values checked, "
          f"{len(errors)} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
