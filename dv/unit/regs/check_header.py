#!/usr/bin/env python3
# Register header check against the shared RTL definitions

import os
import re
import subprocess
import sys

DEFS = "rtl/srg_defs.vh"
HEADER = "sw/srg_regs.h"

# Fields of the shared definitions and their names in the header
FIELDS = [
    ("SRG_HDR_ZDIV", "SRG_HDR_ZDIV"),
    ("SRG_HDR_NB", "SRG_HDR_NB"),
    ("SRG_HDR_MB", "SRG_HDR_MB"),
    ("SRG_HDR_ILV", "SRG_HDR_ILV"),
    ("SRG_HDR_SCALE", "SRG_HDR_SCALE"),
    ("SRG_HDR_NENT", "SRG_HDR_NENT"),
    ("SRG_ENT_COL", "SRG_ENT_COL"),
    ("SRG_ENT_SHIFT", "SRG_ENT_SHIFT"),
    ("SRG_ENT_LAST", "SRG_ENT_LAST"),
    ("SRG_DESC_TAG", "SRG_DESC_TAG"),
    ("SRG_DESC_CODE", "SRG_DESC_CODE"),
    ("SRG_DESC_ISI", "SRG_DESC_ISI"),
    ("SRG_DESC_SCALE", "SRG_DESC_SCALE"),
    ("SRG_DESC_OUTER", "SRG_DESC_OUTER"),
    ("SRG_DESC_INNER", "SRG_DESC_INNER"),
    ("SRG_STAT_TAG", "SRG_STAT_TAG"),
    ("SRG_STAT_RESULT", "SRG_STAT_RESULT"),
    ("SRG_STAT_CONVERGED", "SRG_STAT_CONVERGED"),
    ("SRG_STAT_OUTER", "SRG_STAT_OUTER"),
    ("SRG_STAT_INNER", "SRG_STAT_INNER"),
    ("SRG_STAT_UNSAT", "SRG_STAT_UNSAT"),
    ("SRG_ISI_EST_MODE", "SRG_ISI_EST_MODE"),
    ("SRG_ISI_EST_PERIODS", "SRG_ISI_EST_PERIODS"),
    ("SRG_EST_INFO_TAG", "SRG_EST_INFO_TAG"),
]

BITS = [
    ("SRG_CTRL_ENABLE", "SRG_CTRL_ENABLE"),
    ("SRG_CTRL_ABORT", "SRG_CTRL_ABORT"),
    ("SRG_CTRL_FLUSH", "SRG_CTRL_FLUSH"),
    ("SRG_IRQ_FRAME_DONE", "SRG_IRQ_FRAME_DONE"),
    ("SRG_IRQ_REJECT", "SRG_IRQ_REJECT"),
    ("SRG_IRQ_EMPTY", "SRG_IRQ_EMPTY"),
    ("SRG_EST_INFO_SAT", "SRG_EST_INFO_SAT"),
    ("SRG_ISI_EST_MOD", "SRG_ISI_EST_MOD"),
]

OFFSETS = ["ID", "CTRL", "STATUS", "IRQ_STATUS", "IRQ_ENABLE", "PROF_VALID", "CHECK_ERR",
           "CNT_ADMITTED", "CNT_DECODED", "CNT_CONVERGED", "CNT_REJECTED", "CNT_ABORTED",
           "CNT_ITERS", "PILOT_SEQ", "EST_INFO", "EST_COUNT"]

# Register pairs, the high word 4 bytes above the low
PAIRS = ["EST_TAPS", "EST_EXTRA"]

CHECKS = ["ZDIV", "NB", "MB", "NMAX", "NENT", "ILV", "SCALE", "COL", "SHIFT", "ROW_DEG",
          "LAYERS", "REPEAT", "UNUSED"]

RESULTS = ["DECODED", "BAD_CODE", "BAD_ISI", "SHORT", "LONG", "ABORTED"]

ESTIMATE_MODES = ["OFF", "PUBLISH", "MAIN", "ALL"]

MODULATIONS = ["QPSK", "8PSK"]


def parse_defs(path):
    defs = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"\s*`define\s+(\w+)\s+(.*?)\s*(//.*)?$", line)
            if match:
                defs[match.group(1)] = match.group(2)
    return defs


def verilog_number(text):
    match = re.fullmatch(r"(\d+)'([hdb])([0-9a-fA-F_]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2}[match.group(2)]
        return int(match.group(3).replace("_", ""), base)
    return int(text)


def field_range(text):
    match = re.fullmatch(r"(\d+):(\d+)", text)
    if match:
        return int(match.group(1)), int(match.group(2))
    return int(text), int(text)


def header_values(names, build_dir):
    os.makedirs(build_dir, exist_ok=True)
    source = os.path.join(build_dir, "header_dump.c")
    binary = os.path.join(build_dir, "header_dump")
    with open(source, "w") as handle:
        handle.write("#include <inttypes.h>\n#include <stdio.h>\n#include \"srg_regs.h\"\n")
        handle.write("int main(void)\n{\n")
        for name, expr in names:
            handle.write('    printf("%%s %%" PRIu64 "\\n", "%s", (uint64_t)(%s));\n' % (name, expr))
        handle.write("    return 0;\n}\n")
    subprocess.run(["gcc", "-std=c99", "-pedantic", "-Wall", "-Wextra", "-Werror", "-Isw",
                    "-o", binary, source], check=True)
    output = subprocess.run([binary], check=True, capture_output=True, text=True).stdout
    values = {}
    for line in output.splitlines():
        name, value = line.split()
        values[name] = int(value)
    return values


def main():
    build_dir = sys.argv[1] if len(sys.argv) > 1 else "build/unit/regs/header"
    defs = parse_defs(DEFS)
    expected = {}
    names = []

    # Offsets, the indexed ones at several indices
    for name in OFFSETS:
        expected["SRG_REG_" + name] = verilog_number(defs["SRG_REG_" + name])
        names.append(("SRG_REG_" + name, "SRG_REG_" + name))
    for name in PAIRS:
        base = verilog_number(defs["SRG_REG_" + name])
        expected["SRG_REG_%s_LO" % name] = base
        expected["SRG_REG_%s_HI" % name] = base + 4
        names.append(("SRG_REG_%s_LO" % name, "SRG_REG_%s_LO" % name))
        names.append(("SRG_REG_%s_HI" % name, "SRG_REG_%s_HI" % name))
    for index in range(4):
        expected["ISI_EST%d" % index] = verilog_number(defs["SRG_REG_ISI_EST"]) + 4 * index
        names.append(("ISI_EST%d" % index, "SRG_REG_ISI_EST(%d)" % index))
    for index in range(4):
        expected["CODE_HDR%d" % index] = verilog_number(defs["SRG_REG_CODE_HDR"]) + 4 * index
        names.append(("CODE_HDR%d" % index, "SRG_REG_CODE_HDR(%d)" % index))
        expected["ISI_TAPS_LO%d" % index] = verilog_number(defs["SRG_REG_ISI_TAPS"]) + 8 * index
        names.append(("ISI_TAPS_LO%d" % index, "SRG_REG_ISI_TAPS_LO(%d)" % index))
        expected["ISI_TAPS_HI%d" % index] = verilog_number(defs["SRG_REG_ISI_TAPS"]) + 8 * index + 4
        names.append(("ISI_TAPS_HI%d" % index, "SRG_REG_ISI_TAPS_HI(%d)" % index))
        expected["ISI_EXTRA_LO%d" % index] = verilog_number(defs["SRG_REG_ISI_EXTRA"]) + 8 * index
        names.append(("ISI_EXTRA_LO%d" % index, "SRG_REG_ISI_EXTRA_LO(%d)" % index))
        expected["ISI_EXTRA_HI%d" % index] = verilog_number(defs["SRG_REG_ISI_EXTRA"]) + 8 * index + 4
        names.append(("ISI_EXTRA_HI%d" % index, "SRG_REG_ISI_EXTRA_HI(%d)" % index))
        for entry in (0, 1, 255):
            key = "CODE_ENT%d_%d" % (index, entry)
            expected[key] = verilog_number(defs["SRG_REG_CODE_ENT"]) + 0x400 * index + 4 * entry
            names.append((key, "SRG_REG_CODE_ENT(%d, %d)" % (index, entry)))
    expected["SRG_ID_VALUE"] = verilog_number(defs["SRG_ID_VALUE"])
    names.append(("SRG_ID_VALUE", "SRG_ID_VALUE"))
    expected["SRG_CODE_ENTRIES"] = int(defs["SRG_NENT_MAX"])
    names.append(("SRG_CODE_ENTRIES", "SRG_CODE_ENTRIES"))
    expected["SRG_EXTRA_TAPS"] = int(defs["SRG_EXTRA_TAPS"])
    names.append(("SRG_EXTRA_TAPS", "SRG_EXTRA_TAPS"))
    expected["SRG_PILOT_SEQ_RESET"] = verilog_number(defs["SRG_PILOT_SEQ_RESET"])
    names.append(("SRG_PILOT_SEQ_RESET", "SRG_PILOT_SEQ_RESET"))
    for name in ("SRG_PILOT_PREFIX", "SRG_PILOT_PERIOD"):
        expected[name] = int(defs[name])
        names.append((name, name))
    for code in range(4):
        key = "SRG_PILOT_LEN%d" % code
        expected[key] = int(defs["SRG_PILOT_PREFIX"]) + (int(defs["SRG_PILOT_PERIOD"]) << code)
        names.append((key, "SRG_PILOT_LEN(%d)" % code))

    # Single bits
    for vh_name, c_name in BITS:
        position = int(defs[vh_name])
        expected[c_name + "_SHIFT"] = position
        expected[c_name + "_MASK"] = 1 << position
        names.append((c_name + "_SHIFT", c_name + "_SHIFT"))
        names.append((c_name + "_MASK", c_name + "_MASK"))
    for name in CHECKS:
        expected["SRG_CHK_" + name] = 1 << int(defs["SRG_CHK_" + name])
        names.append(("SRG_CHK_" + name, "SRG_CHK_" + name))
    expected["SRG_CHK_MASK"] = (1 << int(defs["SRG_CHK_W"])) - 1
    names.append(("SRG_CHK_MASK", "SRG_CHK_MASK"))

    # Fields
    for vh_name, c_name in FIELDS:
        high, low = field_range(defs[vh_name])
        expected[c_name + "_SHIFT"] = low
        expected[c_name + "_MASK"] = ((1 << (high + 1)) - 1) & ~((1 << low) - 1)
        names.append((c_name + "_SHIFT", c_name + "_SHIFT"))
        names.append((c_name + "_MASK", c_name + "_MASK"))

    # Codes
    for name in RESULTS:
        expected["SRG_RES_" + name] = verilog_number(defs["SRG_RES_" + name])
        names.append(("SRG_RES_" + name, "SRG_RES_" + name))
    for name in ESTIMATE_MODES:
        expected["SRG_EST_" + name] = verilog_number(defs["SRG_EST_" + name])
        names.append(("SRG_EST_" + name, "SRG_EST_" + name))
    for name in MODULATIONS:
        expected["SRG_MOD_" + name] = verilog_number(defs["SRG_MOD_" + name])
        names.append(("SRG_MOD_" + name, "SRG_MOD_" + name))
    for name in ("M1", "M2", "M4"):
        expected["SRG_ILV_" + name] = verilog_number(defs["SRG_ILV_" + name])
        names.append(("SRG_ILV_" + name, "SRG_ILV_" + name))

    print("check_header: comparing %d values of %s with %s" % (len(names), HEADER, DEFS))
    values = header_values(names, build_dir)
    passed = 0
    failed = 0
    for name, _ in names:
        if values.get(name) == expected[name]:
            passed += 1
        else:
            failed += 1
            print("check_header: %s is %s, expected %s" % (name, values.get(name), expected[name]))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
