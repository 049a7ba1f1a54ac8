#!/usr/bin/env python3
"""Check the C register header against the RTL's register map."""

import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
RTL_MAP = ROOT / "rtl/include/lgz_regs.vh"
# Include files whose plain numeric constants the header also mirrors
RTL_EXTRA = [ROOT / "rtl/include/lgz_params.vh", ROOT / "rtl/include/lgz_desc.vh",
             ROOT / "rtl/include/lgz_rec.vh"]
HEADER = ROOT / "sw/include/lgz_fec_regs.h"
WQ_NUM = 8
DEC_NUM_MAX = 2

# Registers laid out per work queue or per pipeline, checked apart
INDEXED = {"REG_WQ_BASE", "REG_WQ_STRIDE", "REG_WQ_CFG", "REG_WQ_LIMIT", "REG_WQ_QUANTUM",
           "REG_WQ_DEPTH", "REG_STAT_DEC_JOBS", "REG_STAT_DEC_BUSY", "REG_STAT_DEC_STRIDE"}

# Header value and its RTL counterpart, where the names differ
FIELDS = [
    ("LGZ_ID_VALUE", "ID_VALUE"),
    ("LGZ_VERSION_MAJOR", "VERSION_MAJOR"),
    ("LGZ_VERSION_MINOR", "VERSION_MINOR"),
    ("LGZ_VERSION_VALUE", "(VERSION_MAJOR << 16) | VERSION_MINOR"),
    ("LGZ_CAPS_WQ_LSB", "CAPS_WQ_LSB"),
    ("LGZ_CAPS_DEC_LSB", "CAPS_DEC_LSB"),
    ("LGZ_CAPS_DEC_WIDTH", "CAPS_DEC_W"),
    ("LGZ_CAPS_ENCODER", "1 << CAPS_ENCODER"),
    ("LGZ_CAPS_PR_LSB", "CAPS_PR_LSB"),
    ("LGZ_CAPS_PR_WIDTH", "CAPS_PR_W"),
    ("LGZ_STATUS_INITIALIZED", "1 << STATUS_INITIALIZED"),
    ("LGZ_STATUS_CMD_BUSY", "1 << STATUS_CMD_BUSY"),
    ("LGZ_CMD_STATUS_BUSY", "1 << CMD_STATUS_BUSY"),
    ("LGZ_CMD_STATUS_DONE", "1 << CMD_STATUS_DONE"),
    ("LGZ_CMD_ABORT", "CMD_OP_ABORT"),
    ("LGZ_CMD_DRAIN", "CMD_OP_DRAIN"),
    ("LGZ_CMD_RELEASE", "CMD_OP_RELEASE"),
    ("LGZ_CMD_TARGET_WQ", "1 << CMD_TARGET"),
    ("LGZ_CMD_INDEX_LSB", "CMD_INDEX_LSB"),
    ("LGZ_CMD_INDEX_WIDTH", "CMD_INDEX_W"),
    ("LGZ_SALT_PERIOD_WIDTH", "SALT_PERIOD_W"),
    ("LGZ_ERR_VECTOR_LSB", "ERR_VECTOR_LSB"),
    ("LGZ_ERR_VECTOR_ENABLE", "1 << ERR_VECTOR_ENABLE"),
    ("LGZ_PTAB_ROW_WIDTH", "PTAB_ROW_W"),
    ("LGZ_PTAB_PASID_VALID", "1 << PTAB_PASID_VALID"),
    ("LGZ_PTAB_CTRL_ENABLE", "1 << PTAB_CTRL_ENABLE"),
    ("LGZ_PTAB_CTRL_PRIV", "1 << PTAB_CTRL_PRIV"),
    ("LGZ_PTAB_CTRL_OPC_LSB", "PTAB_CTRL_OPC_LSB"),
    ("LGZ_PTAB_CTRL_WQMASK_LSB", "PTAB_CTRL_WQMASK_LSB"),
    ("LGZ_PTAB_QUOTA_LSB", "PTAB_QUOTA_LSB"),
    ("LGZ_PTAB_QUOTA_WIDTH", "PTAB_QUOTA_W"),
    ("LGZ_PTAB_COUNT_LSB", "PTAB_COUNT_LSB"),
    ("LGZ_PTAB_CMD_WRITE", "PTAB_CMD_WRITE"),
    ("LGZ_PTAB_CMD_READ", "PTAB_CMD_READ"),
    ("LGZ_PTAB_CMD_REFUSED", "1 << PTAB_CMD_REFUSED"),
    ("LGZ_WQ_NUM", str(WQ_NUM)),
    ("LGZ_WQ_CFG_ENABLE", "1 << WQ_CFG_ENABLE"),
    ("LGZ_WQ_CFG_ENCODER", "1 << WQ_CFG_ENGINE"),
    ("LGZ_WQ_CFG_PR_ENABLE", "1 << WQ_CFG_PR_ENABLE"),
    ("LGZ_WQ_CFG_WEIGHT_LSB", "WQ_CFG_WEIGHT_LSB"),
    ("LGZ_WQ_CFG_WEIGHT_WIDTH", "WQ_WEIGHT_W"),
    ("LGZ_WQ_LIMIT_WIDTH", "WQ_LIMIT_W"),
    ("LGZ_WQ_QUANTUM_WIDTH", "WQ_QUANTUM_W"),
    ("LGZ_WQ_DEPTH_WIDTH", "WQ_DEPTH_W"),
    ("LGZ_PR_ALLOC_RESET", "PR_ALLOC_RESET"),
    ("LGZ_PR_POOL_DEC_LSB", "PR_POOL_DEC_LSB"),
    ("LGZ_PR_POOL_ENC_LSB", "PR_POOL_ENC_LSB"),
    ("LGZ_PR_POOL_MAX", "PR_POOL_MAX"),
    ("LGZ_PR_POOL_RESET", "PR_POOL_RESET"),
    ("LGZ_PR_ALLOC_WIDTH", "PR_ALLOC_W"),
    ("LGZ_PR_POOL_WIDTH", "PR_POOL_W"),
    ("LGZ_LOG_PR_STRAY", "LOG_PR_STRAY"),
    ("LGZ_D0_BLOCK_ON_FAULT", "1 << DESC_BLOCK_ON_FAULT"),
    ("LGZ_R0_PR_LSB", "REC_PR_LSB"),
    ("LGZ_R0_PR_WIDTH", "REC_PR_W"),
    ("LGZ_CHECK_BLOCK_ON_FAULT", "FIELD_PR"),
    ("LGZ_PR_NONE", "PR_OUT_NONE"),
    ("LGZ_PR_INVALID", "PR_OUT_INVALID"),
    ("LGZ_PR_FAILURE", "PR_OUT_FAILURE"),
    ("LGZ_PR_DENIED", "PR_OUT_DENIED"),
    ("LGZ_ERRLOG_DEPTH", "ERRLOG_DEPTH"),
    ("LGZ_ERRLOG_COUNT_WIDTH", "ERRLOG_COUNT_W"),
    ("LGZ_ERRLOG_OVERFLOW", "1 << ERRLOG_OVERFLOW"),
    ("LGZ_ERRLOG_CODE_LSB", "ERRLOG_CODE_LSB"),
    ("LGZ_ERRLOG_CODE_WIDTH", "LOG_CODE_W"),
    ("LGZ_ERRLOG_REASON_LSB", "ERRLOG_REASON_LSB"),
    ("LGZ_ERRLOG_REASON_WIDTH", "LOG_REASON_W"),
    ("LGZ_ERRLOG_WQ_LSB", "ERRLOG_WQ_LSB"),
]


def verilog_number(text):
    text = text.replace("_", "").strip()
    match = re.fullmatch(r"(\d*)'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    return int(text)


def read_constants(path, strict):
    values = {}
    pattern = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if not match:
            continue
        try:
            values[match.group(1)] = verilog_number(match.group(2))
        except ValueError:
            # Derived constants of the other include files are not mirrored
            if strict:
                raise
    return values


def read_rtl_map():
    return read_constants(RTL_MAP, True)


def read_rtl_extra():
    values = {}
    for path in RTL_EXTRA:
        values.update(read_constants(path, False))
    return values


def header_values(expressions):
    program = ["#include <stdio.h>", f'#include "{HEADER}"', "int main(void) {"]
    for expression in expressions:
        program.append(f'  printf("%llu\\n", (unsigned long long)({expression}));')
    program.append("  return 0;\n}")
    with tempfile.TemporaryDirectory() as folder:
        source = pathlib.Path(folder) / "regs.c"
        binary = pathlib.Path(folder) / "regs"
        source.write_text("\n".join(program) + "\n")
        subprocess.run(["gcc", "-std=c11", "-Wall", "-Werror", str(source), "-o", str(binary)], check=True)
        output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout.split()
    if len(output) != len(expressions):
        raise RuntimeError(f"expected {len(expressions)} values, read {len(output)}")
    return [int(value) for value in output]


def main():
    rtl = read_rtl_map()
    print(f"regs: {len(rtl)} constants read from the RTL register map", flush=True)
    extra = read_rtl_extra()
    print(f"regs: {len(extra)} constants read from the descriptor, record and block constants", flush=True)
    plain_offsets = {name: value for name, value in rtl.items() if name.startswith("REG_")}
    for name, value in extra.items():
        rtl.setdefault(name, value)
    pairs = []

    # Plain offsets
    for name, value in plain_offsets.items():
        if name not in INDEXED:
            pairs.append((f"LGZ_{name}", value, name))

    # Per work queue and per pipeline
    for queue in range(WQ_NUM):
        for field in ("CFG", "LIMIT", "QUANTUM", "DEPTH"):
            offset = rtl["REG_WQ_BASE"] + queue * rtl["REG_WQ_STRIDE"] + rtl[f"REG_WQ_{field}"]
            pairs.append((f"LGZ_REG_WQ_{field}({queue})", offset, f"REG_WQ_{field} of queue {queue}"))
    for pipe in range(DEC_NUM_MAX):
        for field in ("JOBS", "BUSY"):
            offset = rtl[f"REG_STAT_DEC_{field}"] + pipe * rtl["REG_STAT_DEC_STRIDE"]
            pairs.append((f"LGZ_REG_STAT_DEC_{field}({pipe})", offset, f"REG_STAT_DEC_{field} of pipeline {pipe}"))

    # Constants and fields
    for c_name, rtl_expression in FIELDS:
        value = eval(re.sub(r"[A-Z_][A-Z0-9_]*", lambda m: str(rtl[m.group(0)]), rtl_expression))
        pairs.append((c_name, value, rtl_expression))

    seen = header_values([pair[0] for pair in pairs])
    failed = 0
    for (c_name, expected, source), value in zip(pairs, seen):
        if value != expected:
            failed += 1
            print(f"FAIL  {c_name} = 0x{value:X}, the RTL's {source} gives 0x{expected:X}")
    print(f"regs: {len(pairs) - failed} of {len(pairs)} header values agree with the RTL")
    if failed == 0:
        print("TEST PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
