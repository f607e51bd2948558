#!/usr/bin/env python3
"""Check the C register header against the register include and the register
table of the interface specification. Exits 1 on any mismatch."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "blt_lt_regs.h"
INCLUDE = ROOT / "rtl" / "include" / "blt_regs.vh"
SPEC = ROOT / "doc" / "interface.rst"

errors = []


def fail(text):
    errors.append(text)


# SPECIFICATION TABLE

def spec_registers():
    lines = SPEC.read_text().splitlines()
    start = next(i for i, line in enumerate(lines) if line.startswith("offset  name"))
    rows = {}
    current = None
    for line in lines[start + 2:]:
        if line.startswith("======"):
            break
        match = re.match(r"0x([0-9A-F]{3})\s+(\S+)\s+(RO|RW|W1C|RC)\s+(.*)", line)
        if match:
            offset, name, kind, text = match.groups()
            current = {"offset": int(offset, 16), "type": kind, "text": text.strip()}
            for base in re.findall(r"^(\w+?)0\.\.(\d)$", name):
                current["array"] = base
            rows[re.sub(r"0\.\.\d$", "", name)] = current
        elif current is not None and line.strip():
            current["text"] += " " + line.strip()
    return rows


def spec_fields(text):
    """Bit ranges of a register's fields, in order, with label and reset value."""
    fields = []
    for match in re.finditer(r"\[(\d+)(?::(\d+))?\]\s+([^\[;]*)", text):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        body = match.group(3)
        reset = re.search(r"\((\d+)\)", body)
        fields.append({"high": high, "low": low, "label": body.strip().rstrip(","),
                       "reset": int(reset.group(1)) if reset else None})
    return fields


def spec_small_table(first_column):
    lines = SPEC.read_text().splitlines()
    start = next(i for i, line in enumerate(lines) if line.startswith(first_column))
    rows = []
    for line in lines[start + 2:]:
        if line.startswith("====="):
            break
        rows.append(line.split())
    return rows


def code7(value):
    return value & 0x7F


# HEADER AND INCLUDE

def header_defines():
    values = {}
    for match in re.finditer(r"#define\s+(BLT_\w+(?:\([a-z]\))?)\s+(.+?)\s*(?:/\*.*)?$", HEADER.read_text(), re.M):
        values[match.group(1)] = match.group(2).strip()
    return values


def c_value(text):
    text = text.strip()
    match = re.fullmatch(r"\(?\s*(0x[0-9A-Fa-f]+|\d+)u?\s*\)?", text)
    if match:
        return int(match.group(1), 0)
    match = re.fullmatch(r"\(1u << (\d+)\)", text)
    if match:
        return 1 << int(match.group(1))
    return None


def include_values():
    values = {}
    for match in re.finditer(r"localparam\s+(?:\[[^\]]+\]|integer)?\s*(\w+)\s*=\s*([^;]+);",
                             INCLUDE.read_text()):
        text = match.group(2).strip().replace("_", "")
        number = re.fullmatch(r"(?:\d+)?'([hd])([0-9A-Fa-f]+)|(\d+)", text)
        if number:
            values[match.group(1)] = int(number.group(2), 16 if number.group(1) == "h" else 10) \
                if number.group(2) else int(number.group(3))
    return values


# CHECKS

def check_offsets(spec, header, include):
    for name, row in spec.items():
        offset = row["offset"]
        if "array" in row:
            macro = header.get(f"BLT_{name}(t)") or header.get(f"BLT_{name}(p)") or header.get(f"BLT_{name}(k)")
            found = None
            for key, text in header.items():
                if key.startswith(f"BLT_{name}"):
                    base = re.search(r"\(0x([0-9A-Fa-f]+)u \+ 4u", text)
                    if base:
                        found = int(base.group(1), 16)
            if found != offset:
                fail(f"{name}: header base {found if found is None else hex(found)}, specification {offset:#05x}")
            vh_name = f"REG_{name}0"
        else:
            value = c_value(header.get(f"BLT_{name}", "none"))
            if value != offset:
                fail(f"{name}: header offset {value}, specification {offset:#05x}")
            vh_name = f"REG_{name}"
        if include.get(vh_name) != offset:
            fail(f"{name}: include {vh_name} = {include.get(vh_name)}, specification {offset:#05x}")


# header field prefix: (register, label fragment of the specification field)
FIELDS = {
    "BUILD_BG_MONITOR": ("BUILD", "BG_MONITOR"),
    "BUILD_CM2_SEARCH": ("BUILD", "CM2_SEARCH"),
    "BUILD_LANES": ("BUILD", "lanes"),
    "BUILD_COEF_W": ("BUILD", "coefficient width"),
    "BUILD_FRAME_WORDS": ("BUILD", "frame words"),
    "CTRL_START": ("CTRL", "START"),
    "CTRL_RESTART": ("CTRL", "RESTART"),
    "CTRL_STOP": ("CTRL", "STOP"),
    "CTRL_AUTO": ("CTRL", "AUTO"),
    "CTRL_CLIMB_EN": ("CTRL", "CLIMB_EN"),
    "CTRL_FAULT_EN": ("CTRL", "FAULT_EN"),
    "CTRL_BG_EN": ("CTRL", "BG_EN"),
    "STATUS_STATE": ("STATUS", "supervisor state"),
    "STATUS_CAUSE": ("STATUS", "last restart cause"),
    "STATUS_LOCK": ("STATUS", "lock"),
    "STATUS_PARTNER_READY": ("STATUS", "partner READY seen"),
    "STATUS_TX_READY": ("STATUS", "transmit ready"),
    "STATUS_TX_MISSION": ("STATUS", "transmit mission"),
    "STATUS_REQ_BUSY": ("STATUS", "request engine busy"),
    "STATUS_EYE_BUSY": ("STATUS", "eye monitor busy"),
    "STATUS_HCL_BUSY": ("STATUS", "hill climber busy"),
    "STATUS_COEF_VALID": ("STATUS", "coefficients valid"),
    "STATUS_RESTARTS": ("STATUS", "restart count"),
    "RESTART_CFG_MAX": ("RESTART_CFG", "MAX_RESTARTS"),
    "TRAIN_TIMER": ("TRAIN_TIMER", "TRAIN_TIMEOUT"),
    "LOCK_TIMER": ("LOCK_TIMER", "LOCK_TIMEOUT"),
    "REQ_TIMER_TIMEOUT": ("REQ_TIMER", "REQ_TIMEOUT"),
    "REQ_TIMER_RETRIES": ("REQ_TIMER", "REQ_RETRIES"),
    "HOLD_CFG_HOLD_MIN": ("HOLD_CFG", "HOLD_MIN"),
    "HOLD_CFG_BLIND": ("HOLD_CFG", "BLIND_SLOTS"),
    "HOLD_CFG_WAIT": ("HOLD_CFG", "WAIT_SLOTS"),
    "DONE_TIMER": ("DONE_TIMER", "DONE_TIMEOUT"),
    "FAULT_TIMER": ("FAULT_TIMER", "FAULT_SLOTS"),
    "LOCK_CFG_GOOD": ("LOCK_CFG", "LOCK_GOOD"),
    "LOCK_CFG_LOSS": ("LOCK_CFG", "LOSS_BAD"),
    "FALLBACK_CFG_SLOTS": ("FALLBACK_CFG", "FALLBACK_SLOTS"),
    "TAP_LIMIT_MIN": ("TAP_LIMIT", "minimum"),
    "TAP_LIMIT_MAX": ("TAP_LIMIT", "maximum"),
    "SUM_LIMIT": ("SUM_LIMIT", "SUM_MAX"),
    "COEF_CM2": ("PRESET", "c(-2)"),
    "COEF_CM1": ("PRESET", "c(-1)"),
    "COEF_C0": ("PRESET", "c(0)"),
    "COEF_CP1": ("PRESET", "c(+1)"),
    "LOCAL_STS_TAPS": ("LOCAL_STS", "responder tap statuses"),
    "LOCAL_STS_VALID": ("LOCAL_STS", "coefficients valid"),
    "FIELDS_REQ": ("RX_FIELDS", "last good request"),
    "FIELDS_STS": ("RX_FIELDS", "last good status"),
    "SW_REQ_TAP": ("SW_REQ", "tap"),
    "SW_REQ_CMD": ("SW_REQ", "command"),
    "SW_REQ_PIDX": ("SW_REQ", "preset index"),
    "SW_RESULT_CODE": ("SW_RESULT", "result"),
    "SW_RESULT_BUSY": ("SW_RESULT", "busy"),
    "EYE_CFG_EXP": ("EYE_CFG", "target exponent"),
    "EYE_CFG_SCALE": ("EYE_CFG", "dwell"),
    "EYE_CFG_SETTLE": ("EYE_CFG", "settle cycles"),
    "EYE_MASK_GROUPS": ("EYE_MASK", "lane-group mask"),
    "EYE_HEIGHT0": ("EYE_HEIGHT", "eye 0"),
    "EYE_HEIGHT1": ("EYE_HEIGHT", "eye 1"),
    "EYE_HEIGHT2": ("EYE_HEIGHT", "eye 2"),
    "EYE_HEIGHT_MIN": ("EYE_HEIGHT", "minimum"),
    "EYE_CLOSED_FIG": ("EYE_CLOSED", "closed-eye figure"),
    "EYE_CLOSED_WORST": ("EYE_CLOSED", "worst eye"),
    "EYE_EDGE_UPPER": ("EYE_EDGE", "upper"),
    "EYE_EDGE_LOWER": ("EYE_EDGE", "lower edge"),
    "HCL_CFG_WINDOWS": ("HCL_CFG", "window budget"),
    "HCL_CFG_HANDSHAKES": ("HCL_CFG", "handshake"),
    "HCL_RESULT_PRESET": ("HCL_RESULT", "best preset"),
    "HCL_RESULT_REASON": ("HCL_RESULT", "reason"),
    "HCL_RESULT_MIN": ("HCL_RESULT", "final minimum height"),
    "HCL_RESULT_LOCK": ("HCL_RESULT", "lock-breaking preset mask"),
    "HCL_OFFSET_CM2": ("HCL_OFFSET", "c(-2)"),
    "HCL_OFFSET_CM1": ("HCL_OFFSET", "c(-1)"),
    "HCL_OFFSET_CP1": ("HCL_OFFSET", "c(+1)"),
    "HCL_COUNT_WINDOWS": ("HCL_COUNT", "windows used"),
    "HCL_COUNT_HSHAKES": ("HCL_COUNT", "handshakes used"),
    "BG_CFG_THRESHOLD": ("BG_CFG", "low-eye threshold"),
    "BG_CFG_INTERVAL": ("BG_CFG", "slots between"),
}

# single-bit fields given in the header as bit masks
BITS = {
    "SW_REQ_GO": ("SW_REQ", "GO"),
    "EYE_CMD_START": ("EYE_CMD", "START"),
    "IRQ_MISSION": ("IRQ_STATUS", "mission entered"),
    "IRQ_FAILED": ("IRQ_STATUS", "failed"),
    "IRQ_RESTART": ("IRQ_STATUS", "restart"),
    "IRQ_LOCK_LOSS": ("IRQ_STATUS", "lock lost"),
    "IRQ_SW_DONE": ("IRQ_STATUS", "software request done"),
    "IRQ_EYE_DONE": ("IRQ_STATUS", "eye window done"),
    "IRQ_LOW_EYE": ("IRQ_STATUS", "low eye"),
    "IRQ_CLIMB_DONE": ("IRQ_STATUS", "hill"),
}


def find_field(spec, register, label):
    for field in spec_fields(spec[register]["text"]):
        if field["label"].startswith(label):
            return field
    return None


def check_fields(spec, header, include):
    for prefix, (register, label) in FIELDS.items():
        field = find_field(spec, register, label)
        shift = c_value(header.get(f"BLT_{prefix}_SHIFT", "none"))
        mask = c_value(header.get(f"BLT_{prefix}_MASK", "none"))
        if field is None:
            fail(f"{register}: no field '{label}' in the specification")
            continue
        width = field["high"] - field["low"] + 1
        # edges and offsets are 7-bit codes in 8-bit fields read as bytes
        if shift != field["low"] or mask is None or mask.bit_length() != width:
            fail(f"{prefix}: header shift {shift} mask {mask if mask is None else hex(mask)}, "
                 f"specification [{field['high']}:{field['low']}]")
    for name, (register, label) in BITS.items():
        field = find_field(spec, register, label)
        value = c_value(header.get(f"BLT_{name}", "none"))
        if field is None or value != 1 << field["low"] or field["high"] != field["low"]:
            fail(f"{name}: header {value}, specification {field}")

    # CTRL and IRQ bit numbers of the include
    for vh, register, label in [("CTRL_START", "CTRL", "START"), ("CTRL_RESTART", "CTRL", "RESTART"),
                                ("CTRL_STOP", "CTRL", "STOP"), ("CTRL_AUTO", "CTRL", "AUTO"),
                                ("CTRL_CLIMB_EN", "CTRL", "CLIMB_EN"), ("CTRL_FAULT_EN", "CTRL", "FAULT_EN"),
                                ("CTRL_BG_EN", "CTRL", "BG_EN"), ("IRQ_MISSION", "IRQ_STATUS", "mission"),
                                ("IRQ_FAILED", "IRQ_STATUS", "failed"), ("IRQ_RESTART", "IRQ_STATUS", "restart"),
                                ("IRQ_LOCK_LOSS", "IRQ_STATUS", "lock lost"),
                                ("IRQ_SW_DONE", "IRQ_STATUS", "software request done"),
                                ("IRQ_EYE_DONE", "IRQ_STATUS", "eye window done"),
                                ("IRQ_LOW_EYE", "IRQ_STATUS", "low eye"),
                                ("IRQ_CLIMB_DONE", "IRQ_STATUS", "hill")]:
        field = find_field(spec, register, label)
        if field is None or include.get(vh) != field["low"]:
            fail(f"{vh}: include {include.get(vh)}, specification {field}")


def reset_from_fields(text):
    value = 0
    for field in spec_fields(text):
        if field["reset"] is not None:
            value |= field["reset"] << field["low"]
    return value


def check_resets(spec, header, include):
    expected = {}
    for name in ["CTRL", "IRQ_ENABLE", "RESTART_CFG", "TRAIN_TIMER", "LOCK_TIMER", "REQ_TIMER", "HOLD_CFG",
                 "DONE_TIMER", "FAULT_TIMER", "LOCK_CFG", "FALLBACK_CFG", "SUM_LIMIT", "EYE_CFG", "HCL_CFG",
                 "BG_CFG"]:
        expected[name] = reset_from_fields(spec[name]["text"])
    # IRQ_ENABLE gives "same bits (0)"
    expected["IRQ_ENABLE"] = 0
    mask_field = find_field(spec, "EYE_MASK", "lane-group mask")
    if "all ones" in spec["EYE_MASK"]["text"]:
        expected["EYE_MASK"] = ((1 << (mask_field["high"] - mask_field["low"] + 1)) - 1) << mask_field["low"]

    limits = spec_small_table("tap limit")
    for tap, row in enumerate(limits):
        expected[f"TAP_LIMIT{tap}"] = code7(int(row[-2])) | code7(int(row[-1])) << 8
    presets = spec_small_table("preset      c(-2)")
    for row in presets:
        index, taps = int(row[0]), [int(v) for v in row[1:5]]
        expected[f"PRESET{index}"] = sum(code7(v) << (8 * t) for t, v in enumerate(taps))

    # RECOVERY_PRESET gives its reset word and the four codes it packs
    recovery = re.search(r"\((0x[0-9A-F]{8}):\s*(-?\d+),\s*(-?\d+),\s*(-?\d+),\s*(-?\d+)\)",
                         spec["RECOVERY_PRESET"]["text"])
    if recovery is None:
        fail("RECOVERY_PRESET: no reset value in the specification")
    else:
        word = int(recovery.group(1), 16)
        packed = sum(code7(int(recovery.group(2 + t))) << (8 * t) for t in range(4))
        if word != packed:
            fail(f"RECOVERY_PRESET: specification word {word:#010x} does not pack its codes ({packed:#010x})")
        expected["RECOVERY_PRESET"] = word

    for name, value in expected.items():
        got = c_value(header.get(f"BLT_{name}_RESET", "none"))
        if got != value:
            fail(f"{name}: header reset {got if got is None else hex(got)}, specification {value:#010x}")

    id_value = int(re.search(r"0x([0-9A-F]{8})", spec["ID"]["text"]).group(1), 16)
    if c_value(header.get("BLT_ID_VALUE", "none")) != id_value:
        fail(f"ID: header {header.get('BLT_ID_VALUE')}, specification {id_value:#010x}")
    if include.get("BLT_ID_VALUE") != id_value:
        fail(f"ID: include {include.get('BLT_ID_VALUE')}, specification {id_value:#010x}")


def main():
    spec = spec_registers()
    header = header_defines()
    include = include_values()
    if len(spec) < 40:
        fail(f"only {len(spec)} registers read from the specification table")
    check_offsets(spec, header, include)
    check_fields(spec, header, include)
    check_resets(spec, header, include)
    for text in errors:
        print(f"mismatch: {text}")
    print(f"{len(spec)} registers, {len(FIELDS) + len(BITS)} header fields checked, {len(errors)} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
