#!/usr/bin/env python3
"""Compile sw/tak_regs.h and compare its offsets and fields with rtl/tak_defs.vh."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]


# Verilog defines: numbers, sized literals, bit ranges and single bits
def read_defines(path):
    text = path.read_text().replace("\\\n", " ")
    defines = {}
    for match in re.finditer(r"^`define\s+(\w+)\s+(.+?)\s*(?://.*)?$", text, re.M):
        defines[match.group(1)] = match.group(2).strip()
    return defines


class Rtl:
    def __init__(self, defines):
        self.defines = defines

    def text(self, name):
        if name not in self.defines:
            raise KeyError(f"tak_defs.vh has no `define {name}")
        return self.defines[name]

    def value(self, name):
        text = self.text(name).replace("_", "")
        sized = re.fullmatch(r"(\d+)'([hdb])([0-9a-fA-F]+)", text)
        if sized:
            return int(sized.group(3), {"h": 16, "d": 10, "b": 2}[sized.group(2)])
        if re.fullmatch(r"\d+", text):
            return int(text)
        raise ValueError(f"`define {name} {self.text(name)} is not a number")

    def size(self, name):
        sized = re.fullmatch(r"(\d+)'[hdb][0-9a-fA-F_]+", self.text(name))
        if not sized:
            raise ValueError(f"`define {name} {self.text(name)} is not a sized literal")
        return int(sized.group(1))

    def bits(self, name):
        text = self.text(name)
        span = re.fullmatch(r"(\d+):(\d+)", text)
        if span:
            return int(span.group(2)), int(span.group(1)) - int(span.group(2)) + 1
        return self.value(name), 1

    def lsb(self, name):
        return self.bits(name)[0]

    def width(self, name):
        return self.bits(name)[1]

    def mask(self, name):
        lsb, width = self.bits(name)
        return ((1 << width) - 1) << lsb

    def bit(self, name):
        return 1 << self.value(name)


def pairs(rtl):
    """Each header expression with the value the RTL gives it."""
    checks = []

    def add(expression, expected, source):
        checks.append((expression, expected, source))

    def field(prefix, name):
        add(f"{prefix}_SHIFT", rtl.lsb(name), name)
        add(f"{prefix}_MASK", rtl.mask(name), name)

    # Register offsets
    for register in ["ID", "BUILD", "CTRL", "STATUS", "STICKY", "IRQ_MASK", "FREEZE_MASK",
                     "TIMEOUT", "MODE0", "MODE1", "COMMIT", "SIZES", "PEND_MODE0", "PEND_MODE1",
                     "ACT_MODE0", "ACT_MODE1", "CHAIN", "CHAIN_TIMEOUT", "CHAIN_STATUS",
                     "CHAIN_LEVEL", "CHECK_CTRL", "CHECK_STATUS", "CHECK_RESULT",
                     "SPY_CTRL", "SPY_STATUS", "SPY_ADDR", "SPY_DATA", "SELFTEST_CTRL",
                     "SELFTEST_STATUS", "SELFTEST_ERRORS", "SELFTEST_RECORD"]:
        add(f"TAK_REG_{register}", rtl.value(f"TAK_R_{register}"), f"TAK_R_{register}")
    for k in range(rtl.value("TAK_LAYERS")):
        add(f"TAK_REG_CHECK_WORD({k})", rtl.value("TAK_R_CHECK_WORD0") + 4 * k, "TAK_R_CHECK_WORD0")
    for k in range(rtl.value("TAK_COUNTERS")):
        add(f"TAK_REG_COUNTER({k})", rtl.value("TAK_R_COUNTER0") + 4 * k, "TAK_R_COUNTER0")

    # Reset and fixed values
    add("TAK_ID_VALUE", rtl.value("TAK_ID_VALUE"), "TAK_ID_VALUE")
    add("TAK_MODE0_RESET", rtl.value("TAK_M0_RESET"), "TAK_M0_RESET")
    add("TAK_MODE1_RESET", rtl.value("TAK_M1_RESET"), "TAK_M1_RESET")
    add("TAK_TIMEOUT_RESET", rtl.value("TAK_TIMEOUT_RESET"), "TAK_TIMEOUT_RESET")
    add("TAK_CHAIN_TIMEOUT_RESET", rtl.value("TAK_CHAIN_TIMEOUT_RESET"), "TAK_CHAIN_TIMEOUT_RESET")

    # SIZES and CTRL
    for name in ["LAYERS", "SECTORS", "HITS"]:
        field(f"TAK_SIZES_{name}", f"TAK_SZ_{name}")
    add("TAK_CTRL_RUN", rtl.bit("TAK_CTRL_RUN"), "TAK_CTRL_RUN")
    add("TAK_CTRL_FLUSH", rtl.bit("TAK_CTRL_FLUSH"), "TAK_CTRL_FLUSH")
    add("TAK_CTRL_COUNTER_CLEAR", rtl.bit("TAK_CTRL_CLEAR"), "TAK_CTRL_CLEAR")

    # Flags
    event = ["PARITY", "TAG_AHEAD", "TAG_BAD", "TAG_BEHIND", "TIMEOUT", "HIT_CAP", "UPSTREAM",
             "JOIN_DROP", "SS_RANGE", "ROAD_HITS", "COMB_CAP", "FIT_SAT", "FLUSHED"]
    sticky = ["LOAD_HOLE", "LOAD_FORMAT", "CHECK_OVF", "SELFTEST_ERR"]
    faults = ["FORM", "TAG", "TIMEOUT", "COUNT", "LOST"]
    for name in event + sticky:
        add(f"TAK_FLAG_{name}", rtl.value(f"TAK_F_{name}"), f"TAK_F_{name}")
    for name in faults:
        add(f"TAK_FLAG_CHAIN_{name}", rtl.value("TAK_F_CHAIN_LSB") + rtl.value(f"TAK_CF_{name}"),
            f"TAK_F_CHAIN_LSB + TAK_CF_{name}")
    add("TAK_EVENT_FLAGS", rtl.value("TAK_EVENT_FLAGS"), "TAK_EVENT_FLAGS")
    event_mask = sum(rtl.bit(f"TAK_F_{name}") for name in event)
    add("TAK_EVENT_FLAG_MASK", event_mask, "TAK_F_*")
    add("TAK_STICKY_MASK", event_mask + sum(rtl.bit(f"TAK_F_{name}") for name in sticky) +
        rtl.mask("TAK_F_CHAIN"), "TAK_F_*")
    add("TAK_MON_ERROR_FLAGS", (rtl.bit("TAK_F_SS_RANGE") << 1) - 1, "TAK_F_SS_RANGE")

    # MODE0 and MODE1
    for name in ["THRESHOLD", "REQUIRED", "CAP", "SHARE"]:
        field(f"TAK_MODE0_{name}", f"TAK_M0_{name}")
    for name in ["EIGHT", "BITMAP_EN", "RECOVERY_EN", "MON_EN"]:
        add(f"TAK_MODE0_{name}", rtl.bit(f"TAK_M0_{name}"), f"TAK_M0_{name}")
    for layer in range(rtl.value("TAK_LAYERS")):
        shift = rtl.lsb("TAK_M1_DCW") + rtl.value("TAK_DC_W") * layer
        add(f"TAK_MODE1_DCW_SHIFT({layer})", shift, "TAK_M1_DCW")
        add(f"TAK_MODE1_DCW_MASK({layer})", ((1 << rtl.value("TAK_DC_W")) - 1) << shift,
            "TAK_M1_DCW")
    field("TAK_MODE1_HIT_CAP", "TAK_M1_HIT_CAP")

    # Road chaining
    field("TAK_CHAIN_ID", "TAK_CH_ID")
    add("TAK_CHAIN_UP", rtl.bit("TAK_CH_UP"), "TAK_CH_UP")
    add("TAK_CHAIN_DOWN", rtl.bit("TAK_CH_DOWN"), "TAK_CH_DOWN")
    add("TAK_CHAIN_TIMEOUT_MASK", (1 << rtl.value("TAK_CHAIN_TIMEOUT_W")) - 1,
        "TAK_CHAIN_TIMEOUT_W")
    field("TAK_CHAIN_STATUS_ACTIVE", "TAK_CHS_ACTIVE")
    for name in ["LOST", "JOINED", "OPEN"]:
        add(f"TAK_CHAIN_STATUS_{name}", rtl.bit(f"TAK_CHS_{name}"), f"TAK_CHS_{name}")
    field("TAK_CHAIN_LEVEL_LOCAL", "TAK_CHL_LOCAL")
    field("TAK_CHAIN_LEVEL_UP", "TAK_CHL_UP")
    add("TAK_CHAIN_LOCAL_DEPTH", rtl.value("TAK_CHAIN_LOCAL_DEPTH"), "TAK_CHAIN_LOCAL_DEPTH")
    add("TAK_CHAIN_UP_DEPTH", rtl.value("TAK_CHAIN_UP_DEPTH"), "TAK_CHAIN_UP_DEPTH")
    for name in faults:
        add(f"TAK_CHAIN_FAULT_{name}", rtl.value(f"TAK_CF_{name}"), f"TAK_CF_{name}")
    add("TAK_CHAIN_FAULTS", rtl.value("TAK_CHAIN_FAULTS"), "TAK_CHAIN_FAULTS")

    # Counters
    add("TAK_COUNTERS", rtl.value("TAK_COUNTERS"), "TAK_COUNTERS")
    for name in ["DROPPED", "IDLE_DROPS", "ROADS"]:
        add(f"TAK_CNT_CHAIN_{name}", rtl.value(f"TAK_C_CHAIN_{name}"), f"TAK_C_CHAIN_{name}")
    for fault in range(rtl.value("TAK_CHAIN_FAULTS")):
        add(f"TAK_CNT_FLAG_CHAIN({fault})", rtl.value("TAK_C_CHAIN_FLAG0") + fault,
            "TAK_C_CHAIN_FLAG0")

    # COMMIT, TIMEOUT, check-pattern and spy
    field("TAK_COMMIT_TAG", "TAK_CMT_TAG")
    add("TAK_COMMIT_BY_TAG", rtl.bit("TAK_CMT_BY_TAG"), "TAK_CMT_BY_TAG")
    add("TAK_TIMEOUT_MASK", (1 << rtl.size("TAK_TIMEOUT_RESET")) - 1, "TAK_TIMEOUT_RESET")
    add("TAK_CHECK_WORD_MASK", (1 << rtl.value("TAK_LWORD_W")) - 1, "TAK_LWORD_W")
    field("TAK_CHECK_CTRL_MASK", "TAK_CHK_MASK")
    add("TAK_CHECK_CTRL_START", rtl.bit("TAK_CHK_START"), "TAK_CHK_START")
    add("TAK_CHECK_RESULT_ADDR_MASK", (1 << rtl.value("TAK_ROAD_W")) - 1, "TAK_ROAD_W")
    add("TAK_SPY_CTRL_TAP_MASK", rtl.mask("TAK_SPYC_TAP"), "TAK_SPYC_TAP")
    add("TAK_SPY_CTRL_RELEASE", rtl.bit("TAK_SPYC_RELEASE"), "TAK_SPYC_RELEASE")
    add("TAK_SPY_ADDR_ENTRY_MASK", rtl.mask("TAK_SPYA_POS"), "TAK_SPYA_POS")
    field("TAK_SPY_ADDR_WORD", "TAK_SPYA_WORD")

    # Bank self-test
    field("TAK_SELFTEST_CTRL_FIRST", "TAK_STC_FIRST")
    field("TAK_SELFTEST_CTRL_COUNT", "TAK_STC_COUNT")
    add("TAK_SELFTEST_CTRL_START", rtl.bit("TAK_STC_START"), "TAK_STC_START")
    add("TAK_SELFTEST_STATUS_CURRENT_MASK", rtl.mask("TAK_STS_CURRENT"), "TAK_STS_CURRENT")
    for name in ["BUSY", "DONE", "PASS", "REFUSED", "ABORTED", "LOST"]:
        add(f"TAK_SELFTEST_STATUS_{name}", rtl.bit(f"TAK_STS_{name}"), f"TAK_STS_{name}")
    add("TAK_SELFTEST_ERRORS_MASK", rtl.mask("TAK_STE_COUNT"), "TAK_STE_COUNT")
    add("TAK_SELFTEST_RECORD_A_MASK", rtl.mask("TAK_STR_A"), "TAK_STR_A")
    field("TAK_SELFTEST_RECORD_B", "TAK_STR_B")
    field("TAK_SELFTEST_RECORD_KIND", "TAK_STR_KIND")
    add("TAK_SELFTEST_RECORD_VALID", rtl.bit("TAK_STR_VALID"), "TAK_STR_VALID")
    add("TAK_SELFTEST_KIND_MISSING", rtl.value("TAK_STK_MISSING"), "TAK_STK_MISSING")
    add("TAK_SELFTEST_KIND_EXTRA", rtl.value("TAK_STK_EXTRA"), "TAK_STK_EXTRA")
    add("TAK_SELFTEST_RECORDS", rtl.value("TAK_ST_RECORDS"), "TAK_ST_RECORDS")

    # Hit words
    add("TAK_HIT_COORD_MASK", rtl.mask("TAK_HIT_COORD"), "TAK_HIT_COORD")
    field("TAK_HIT_MODULE", "TAK_HIT_MODULE")
    add("TAK_HIT_PARITY", rtl.bit("TAK_HIT_PARITY"), "TAK_HIT_PARITY")
    add("TAK_IEE_UPFLAGS_MASK", rtl.mask("TAK_IEE_UPFLAGS"), "TAK_IEE_UPFLAGS")
    add("TAK_TAG_AHEAD_LIMIT", rtl.value("TAK_TAG_AHEAD_LIMIT"), "TAK_TAG_AHEAD_LIMIT")

    # Load packets and tables
    for name, source in [("TARGET", "TAK_LH_TARGET"), ("ADDR", "TAK_LH_ADDR"),
                         ("COUNT", "TAK_LH_COUNT")]:
        field(f"TAK_LOAD_{name}", source)
    header = (0xA5 << rtl.lsb("TAK_LH_TARGET")) | (0x1234 << rtl.lsb("TAK_LH_ADDR")) | \
        (0x8765 << rtl.lsb("TAK_LH_COUNT"))
    add("TAK_LOAD_HEADER(0x1A5, 0x51234, 0x98765)", header, "TAK_LH_*")
    for name in ["PATTERN", "MODULE", "SECTOR", "CONST"]:
        add(f"TAK_LT_{name}", rtl.value(f"TAK_LT_{name}"), f"TAK_LT_{name}")
    add("TAK_PATTERN_BEATS", -(-rtl.value("TAK_PATTERN_W") // rtl.value("TAK_LOAD_W")),
        "TAK_PATTERN_W / TAK_LOAD_W")
    add("TAK_CONST_BEATS", rtl.value("TAK_CSET_WORDS"), "TAK_CSET_WORDS")
    add("TAK_MODULE_ENTRIES", 1 << rtl.value("TAK_MT_ADDR_W"), "TAK_MT_ADDR_W")
    add("TAK_SECTOR_ENTRIES", rtl.value("TAK_SECTOR_TABLE"), "TAK_SECTOR_TABLE")
    add("TAK_SECTORS", rtl.value("TAK_SECTORS"), "TAK_SECTORS")
    add("TAK_BANK_STRIDE", 1 << rtl.value("TAK_LOAD_BANK_LSB"), "TAK_LOAD_BANK_LSB")

    # Pattern layer word and module-table entry
    add("TAK_PW_BITS", rtl.value("TAK_LWORD_W"), "TAK_LWORD_W")
    add("TAK_PW_SS_MASK", rtl.mask("TAK_PW_SS"), "TAK_PW_SS")
    field("TAK_PW_DC", "TAK_PW_DC")
    for name in ["ORIGIN", "SHIFT", "BASE", "COUNT"]:
        field(f"TAK_MT_{name}", f"TAK_MT_{name}")
    add("TAK_MT_IN_SECTOR", rtl.bit("TAK_MT_IN_SECTOR"), "TAK_MT_IN_SECTOR")
    add("TAK_MT_VALID", rtl.bit("TAK_MT_VALID"), "TAK_MT_VALID")
    add("TAK_MT_ADDR(5, 77)", (5 << rtl.value("TAK_MODULE_W")) + 77, "TAK_MODULE_W")

    # Constant set
    rows = rtl.value("TAK_ROWS")
    layers = rtl.value("TAK_LAYERS")
    for row in range(rows):
        for layer in range(layers):
            add(f"TAK_CS_C_LSB({row}, {layer})",
                rtl.value("TAK_CS_C_LSB") + rtl.value("TAK_CONST_W") * (layers * row + layer),
                "TAK_CS_C_LSB")
        add(f"TAK_CS_O_LSB({row})", rtl.value("TAK_CS_O_LSB") + rtl.value("TAK_CONST_W") * row,
            "TAK_CS_O_LSB")
    for row in range(rows):
        add(f"TAK_CS_E_LSB({row})", rtl.value("TAK_CS_E_LSB") + rtl.value("TAK_EXP_W") * row,
            "TAK_CS_E_LSB")
    for layer in range(layers):
        add(f"TAK_CS_R_LSB({layer})", rtl.value("TAK_CS_R_LSB") + rtl.value("TAK_REC_W") * layer,
            "TAK_CS_R_LSB")
        add(f"TAK_CS_Q_LSB({layer})",
            rtl.value("TAK_CS_Q_LSB") + rtl.value("TAK_REC_EXP_W") * layer, "TAK_CS_Q_LSB")
    for name, source in [("C", "TAK_CONST_W"), ("E", "TAK_EXP_W"), ("O", "TAK_CONST_W"),
                         ("R", "TAK_REC_W"), ("Q", "TAK_REC_EXP_W")]:
        add(f"TAK_CS_{name}_BITS", rtl.value(source), source)

    # Track word
    for name in ["ROAD", "SECTOR", "CHI2", "BITMAP", "RESTORED", "MISSING", "TAG", "PSAT"]:
        add(f"TAK_TK_{name}_LSB", rtl.lsb(f"TAK_TK_{name}"), f"TAK_TK_{name}")
        add(f"TAK_TK_{name}_BITS", rtl.width(f"TAK_TK_{name}"), f"TAK_TK_{name}")
    for k in range(rtl.value("TAK_PARAMS")):
        add(f"TAK_TK_P_LSB({k})", rtl.value("TAK_TK_P0_LSB") + rtl.value("TAK_PARAM_W") * k,
            "TAK_TK_P0_LSB")
    add("TAK_TK_P_BITS", rtl.value("TAK_PARAM_W"), "TAK_PARAM_W")
    for layer in range(layers):
        add(f"TAK_TK_HIDX_LSB({layer})",
            rtl.value("TAK_TK_HIDX_LSB") + rtl.value("TAK_HIDX_W") * layer, "TAK_TK_HIDX_LSB")
    add("TAK_TK_HIDX_BITS", rtl.value("TAK_HIDX_W"), "TAK_HIDX_W")
    for name, source in [("MAJORITY", "MAJORITY"), ("CHI2_SAT", "CHI2_SAT"),
                         ("REST_SAT", "REST_SAT"), ("ROAD_HITS", "ROAD_HITS"),
                         ("COMB_CAP", "COMB_CAP"), ("TYPE", "TYPE")]:
        add(f"TAK_TK_{name}_BIT", rtl.value(f"TAK_TK_{source}"), f"TAK_TK_{source}")

    # End-event word: the trailer counts sit at TAK_EE_COUNTS in the order of TAK_T_COUNTS
    for name in ["TAG", "GEN", "FLAGS", "STICKY"]:
        add(f"TAK_EE_{name}_LSB", rtl.lsb(f"TAK_EE_{name}"), f"TAK_EE_{name}")
    counts = rtl.lsb("TAK_EE_COUNTS") - rtl.lsb("TAK_T_COUNTS")
    for name in ["DROPPED", "HITS", "OUT_SECTOR", "ROADS_FIRED", "ROADS_KEPT", "ROADS_UNFIT",
                 "COMBS", "TRACKS"]:
        add(f"TAK_EE_{name}_LSB", rtl.lsb(f"TAK_T_{name}") + counts, f"TAK_T_{name}")
        add(f"TAK_EE_{name}_BITS", rtl.width(f"TAK_T_{name}"), f"TAK_T_{name}")
    add("TAK_EE_TYPE_BIT", rtl.value("TAK_EE_TYPE"), "TAK_EE_TYPE")

    # Monitor words
    field("TAK_MON_TYPE", "TAK_MON_TYPE")
    for name in ["ROAD", "BITMAP", "END"]:
        add(f"TAK_MON_TYPE_{name}", rtl.value(f"TAK_MON_T_{name}"), f"TAK_MON_T_{name}")
    add("TAK_MON_PARITY", rtl.bit("TAK_MON_PARITY"), "TAK_MON_PARITY")
    add("TAK_MON_ROAD_MASK", rtl.mask("TAK_MR_ROAD"), "TAK_MR_ROAD")
    add("TAK_MON_DROPPED", rtl.bit("TAK_MR_DROPPED"), "TAK_MR_DROPPED")
    field("TAK_MON_ROAD_TAG", "TAK_MR_TAG")
    field("TAK_MON_ROAD_CHIP", "TAK_MR_CHIP")
    add("TAK_MON_BITMAP_FOLLOWS", rtl.bit("TAK_MR_BITMAP_FOLLOWS"), "TAK_MR_BITMAP_FOLLOWS")
    add("TAK_MON_BITMAP_MASK", rtl.mask("TAK_MB_BITMAP"), "TAK_MB_BITMAP")
    field("TAK_MON_BITMAP_TAG", "TAK_MB_TAG")
    add("TAK_MON_END_TAG_MASK", rtl.mask("TAK_ME_TAG"), "TAK_ME_TAG")
    field("TAK_MON_END_ROADS", "TAK_ME_ROADS")
    add("TAK_MON_END_FLUSHED", rtl.bit("TAK_ME_FLUSHED"), "TAK_ME_FLUSHED")
    add("TAK_MON_END_ERROR", rtl.bit("TAK_ME_ERROR"), "TAK_ME_ERROR")
    add("TAK_MON_END_CHAIN_ERROR", rtl.bit("TAK_ME_CHAIN_ERROR"), "TAK_ME_CHAIN_ERROR")
    field("TAK_MON_END_FAULTS", "TAK_ME_FAULTS")
    return checks


# Header names with no definition in tak_defs.vh, so not compared here
UNCOMPARED = re.compile(r"TAK_(REGS_H|ID_\w+_SHIFT|BUILD_\w+|STATUS_\w+|COMMIT_(PENDING|TAKEN\w*)|"
                        r"CHECK_STATUS_\w+|CHECK_RESULT_VALID|CHECK_RESULTS|SPY_TAP\w*|"
                        r"SPY_CTRL_(WRAPPED|WRPOS_\w+)|SPY_STATUS_\w+|SPY_LAST|SPY_TAG_MASK|"
                        r"CNT_\w+|PATTERNS_MAX|WORD|SHIFT)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--header", default=ROOT / "sw" / "tak_regs.h", type=Path)
    parser.add_argument("--defines", default=ROOT / "rtl" / "tak_defs.vh", type=Path)
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--cc", default="gcc")
    arguments = parser.parse_args()
    arguments.build.mkdir(parents=True, exist_ok=True)

    rtl = Rtl(read_defines(arguments.defines))
    checks = pairs(rtl)

    # Every macro of the header is either compared or named as not compared
    header_text = arguments.header.read_text()
    names = re.findall(r"^#define\s+(\w+)", header_text, re.M)
    compared = {re.match(r"\w+", expression).group(0) for expression, _, _ in checks}
    missing = [name for name in names if name not in compared and not UNCOMPARED.fullmatch(name)]
    skipped = [name for name in names if name not in compared and UNCOMPARED.fullmatch(name)]
    gone = sorted(name for name in compared if name not in names)

    # One printf per check, compiled against the header as C99 with every warning an error
    source = arguments.build / "regs_check.c"
    lines = ["#include <stdio.h>", f'#include "{arguments.header.resolve()}"', "int main(void) {"]
    for expression, _, _ in checks:
        if expression.split("(")[0] in names:
            lines.append(f'  printf("%llu\\n", (unsigned long long)({expression}));')
    lines += ["  return 0;", "}"]
    source.write_text("\n".join(lines) + "\n")
    program = arguments.build / "regs_check"
    build = subprocess.run([arguments.cc, "-std=c99", "-pedantic", "-Wall", "-Wextra", "-Werror",
                            str(source), "-o", str(program)], capture_output=True, text=True)
    if build.returncode != 0:
        print(build.stdout + build.stderr)
        print("tak_regs.h against tak_defs.vh: 0 passed, 1 failed (the header does not compile)")
        return 1
    values = iter(int(line) for line in subprocess.run(
        [str(program)], capture_output=True, text=True, check=True).stdout.split())

    passed = failed = 0
    for expression, expected, source_name in checks:
        if expression.split("(")[0] not in names:
            continue
        seen = next(values)
        if seen == expected:
            passed += 1
        else:
            failed += 1
            print(f"FAIL {expression} = {seen} ({seen:#x}), tak_defs.vh ({source_name}) gives "
                  f"{expected} ({expected:#x})")
    for name in gone:
        failed += 1
        print(f"FAIL {name} is missing from tak_regs.h")
    for name in missing:
        failed += 1
        print(f"FAIL {name} is neither compared nor listed as having no RTL definition")
    print(f"not compared, no definition in tak_defs.vh: {' '.join(skipped)}")
    print(f"tak_regs.h against tak_defs.vh: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
