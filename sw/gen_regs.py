#!/usr/bin/env python3
"""Writes sw/pdsp_regs.h and the csr testbench's register table from the map below.

Usage: python3 sw/gen_regs.py   (from the repository root)
"""

import pathlib

# Access types: RW shadowed configuration, RO read only, W1C write one to clear,
# W1P write one for a one-clock pulse (reads zero), RWH read-write held by hardware.
# Option: "cdc" reads zero and ignores writes when ENABLE_CDC is 0,
# "mon" reads zero and ignores writes when ENABLE_MON is 0.
# Each field: (name, lsb, width, reset, access). A reset of "lanes" depends on LANES
# and is given by a macro of the lane count, from LANES_RESETS.
REGS = [
    # name, offset, option, fields
    ("ID", 0x000, None, [("ID", 0, 32, 0x50445350, "RO")]),
    ("VERSION", 0x004, None, [("VERSION", 0, 32, 0x00010000, "RO")]),
    ("BUILD", 0x008, None, [("CDC", 0, 1, None, "RO"), ("MON", 1, 1, None, "RO")]),
    ("CTRL", 0x010, None, [
        ("COMMIT", 0, 1, 0, "W1P"),
        ("SNAPSHOT", 1, 1, 0, "W1P"),
        ("DP_RESET", 2, 1, 0, "RWH"),
        ("CAP_ARM", 3, 1, 0, "W1P"),
    ]),
    ("STATE", 0x014, None, [
        ("DP_HELD", 0, 1, 0, "RO"),
        ("EGRESS_RST_DONE", 1, 1, 0, "RO"),
        ("TRUNC_PENDING", 2, 1, 0, "RO"),
    ]),
    ("IRQ_STATUS", 0x020, None, [
        ("LOS_ON", 0, 1, 0, "W1C"),
        ("LOS_OFF", 1, 1, 0, "W1C"),
        ("EQ_DIVERGED", 2, 1, 0, "W1C"),
        ("EQ_SINGULAR", 3, 1, 0, "W1C"),
        ("FOE_LOCK_LOST", 4, 1, 0, "W1C"),
        ("FOE_BOUND", 5, 1, 0, "W1C"),
        ("FRAME_LOCK", 6, 1, 0, "W1C"),
        ("FRAME_LOSS", 7, 1, 0, "W1C"),
        ("SLIP", 8, 1, 0, "W1C"),
        ("ERASED", 9, 1, 0, "W1C"),
        ("OVERFLOW", 10, 1, 0, "W1C"),
        ("CUT", 11, 1, 0, "W1C"),
        ("ACQ_WATCHDOG", 12, 1, 0, "W1C"),
        ("ACQ_TRACKING", 13, 1, 0, "W1C"),
        ("CAP_DONE", 14, 1, 0, "W1C"),
    ]),
    ("IRQ_ENABLE", 0x024, None, [("ENABLE", 0, 15, 0, "RW")]),
    # configuration
    ("ING_CTRL", 0x100, None, [
        ("DC_SHIFT", 0, 4, 10, "RW"),
        ("GAIN_SHIFT", 4, 4, 8, "RW"),
        ("IQ_SHIFT", 8, 4, 10, "RW"),
        ("LOS_WINDOW", 12, 4, 4, "RW"),
        ("FREEZE", 16, 1, 0, "RW"),
    ]),
    ("ING_GAIN", 0x104, None, [("GAIN_TARGET", 0, 16, 0x1000, "RW")]),
    ("ING_SKEW_X", 0x108, None, [("XI", 0, 9, 0, "RW"), ("XQ", 16, 9, 0, "RW")]),
    ("ING_SKEW_Y", 0x10C, None, [("YI", 0, 9, 0, "RW"), ("YQ", 16, 9, 0, "RW")]),
    ("ING_LOS", 0x110, None, [("LOS_ON", 0, 16, 64, "RW"), ("LOS_OFF", 16, 16, 128, "RW")]),
    ("CDC", 0x120, "cdc", [("DISP", 0, 16, 0, "RW"), ("BYPASS", 16, 1, 0, "RW"),
                           ("RECENTRE", 17, 8, 13, "RW")]),
    ("TR_LOOP", 0x130, None, [
        ("KP_SHIFT", 0, 5, "lanes", "RW"),
        ("KI_SHIFT", 8, 5, 18, "RW"),
        ("METRIC_WINDOW", 16, 5, 12, "RW"),
    ]),
    ("TR_LOCK", 0x134, None, [("LOCK_THRESH", 0, 16, 6554, "RW")]),
    ("EQ_STEP", 0x140, None, [
        ("MU_CMA_SHIFT", 0, 5, 8, "RW"),
        ("MU_DD_SHIFT", 8, 5, 9, "RW"),
        ("BLOCK_SHIFT", 16, 4, 1, "RW"),
        ("LEAK_SHIFT", 24, 5, 20, "RW"),
    ]),
    ("EQ_CMA", 0x144, None, [("CMA_RADIUS", 0, 16, 8192, "RW"), ("CMA_BLOCKS", 16, 4, 8, "RW")]),
    ("EQ_LIMIT", 0x148, None, [("TAP_LIMIT", 0, 16, 16384, "RW"), ("ERR_LIMIT", 16, 16, 60000, "RW")]),
    ("EQ_GUARD", 0x14C, None, [("DIV_BLOCKS", 0, 4, 8, "RW"), ("SING_THRESH", 16, 16, 3277, "RW")]),
    ("FOE_GAIN", 0x150, None, [
        ("M", 0, 4, 8, "RW"),
        ("M_FAST", 8, 4, 1, "RW"),
        ("BOUND_UPDATES", 16, 8, 16, "RW"),
        ("APOSTERIORI", 24, 1, 0, "RW"),
    ]),
    ("FOE_THRESH", 0x154, None, [("FAST_THRESH", 0, 10, 64, "RW"), ("STEP_THRESH", 16, 10, 64, "RW")]),
    ("FOE_LOCK", 0x158, None, [("LOCK_ON", 0, 10, 52, "RW"), ("LOCK_OFF", 16, 10, 56, "RW")]),
    ("FOE_FOLLOW", 0x15C, None, [("FOLLOW_LEVEL", 0, 10, 0, "RW")]),
    ("UNWRAP", 0x160, None, [("SNR_SHIFT", 0, 4, 8, "RW"), ("LLR_TARGET", 8, 8, 64, "RW")]),
    ("FRAME", 0x170, None, [
        ("HDR_THRESH", 0, 8, 96, "RW"),
        ("MISS_LIMIT", 8, 4, 3, "RW"),
        ("REL_THRESH", 16, 8, 40, "RW"),
        ("ERASE_HALF", 24, 4, 4, "RW"),
    ]),
    ("FRAME_LOC", 0x174, None, [("LOC_MARGIN", 0, 8, 32, "RW")]),
    ("EGRESS", 0x180, None, [("LLR_SHIFT", 0, 3, 3, "RW")]),
    ("ACQ_CTRL", 0x190, None, [("SKIP_SCAN", 0, 1, 0, "RW"), ("HOLD", 8, 7, 0, "RW")]),
    ("ACQ_SCAN_RANGE", 0x194, "cdc", [("SCAN_MIN", 0, 16, 0xB1E0, "RW"), ("SCAN_MAX", 16, 16, 0x4E20, "RW")]),
    ("ACQ_SCAN_STEP", 0x198, "cdc", [("COARSE_STEP", 0, 16, 1000, "RW"), ("FINE_STEP", 16, 16, 100, "RW")]),
    ("ACQ_SETTLE", 0x19C, None, [("SETTLE", 0, 16, 256, "RW")]),
    ("ACQ_WATCHDOG", 0x1A0, None, [("WATCHDOG", 0, 20, 1000000, "RW")]),
    ("MON_CTRL", 0x1B0, "mon", [
        ("TAP_POINT", 0, 2, 0, "RW"),
        ("TRIGGER", 8, 2, 0, "RW"),
        ("ACCUM_SHIFT", 16, 5, 10, "RW"),
    ]),
    # live status, signed fields wide enough to hold their sign extension
    ("ING_STATUS", 0x200, None, [("LOS", 0, 1, None, "RO")]),
    ("ING_POWER_X", 0x204, None, [("XI", 0, 16, None, "RO"), ("XQ", 16, 16, None, "RO")]),
    ("ING_POWER_Y", 0x208, None, [("YI", 0, 16, None, "RO"), ("YQ", 16, 16, None, "RO")]),
    ("CDC_STATUS", 0x210, "cdc", [("ACTIVE_DISP", 0, 16, None, "RO"), ("SWAP", 16, 1, None, "RO")]),
    ("TR_STATUS", 0x220, None, [("LOCK", 0, 1, None, "RO"), ("METRIC_VALID", 1, 1, None, "RO")]),
    ("TR_RATIO", 0x224, None, [("RATIO_OFFSET", 0, 32, None, "RO")]),
    ("TR_METRIC", 0x228, None, [("METRIC", 0, 32, None, "RO")]),
    ("EQ_STATUS", 0x230, None, [
        ("DD", 0, 1, None, "RO"),
        ("CONVERGED", 1, 1, None, "RO"),
        ("DIVERGED", 2, 1, None, "RO"),
        ("SINGULAR", 3, 1, None, "RO"),
    ]),
    ("EQ_POWER", 0x234, None, [("TAP_ENERGY", 0, 16, None, "RO"), ("ERR_POWER", 16, 16, None, "RO")]),
    ("FOE_STATUS", 0x240, None, [
        ("LOCK", 0, 1, None, "RO"),
        ("LOCK_LOST", 1, 1, None, "RO"),
        ("BOUND_RESTART", 2, 1, None, "RO"),
    ]),
    ("FOE_FREQ", 0x244, None, [("FREQ", 0, 32, None, "RO")]),
    ("UNWRAP_STATUS", 0x250, None, [("SNR_SCALE", 0, 16, None, "RO")]),
    ("FRAME_STATUS", 0x260, None, [
        ("LOCK", 0, 1, None, "RO"),
        ("LOCK_FOUND", 1, 1, None, "RO"),
        ("LOCK_LOST", 2, 1, None, "RO"),
        ("SWAPPED", 3, 1, None, "RO"),
        ("POL_SAME", 4, 1, None, "RO"),
        ("SLIP", 8, 2, None, "RO"),
        ("ERASED", 12, 2, None, "RO"),
        ("ROTATION_X", 16, 2, None, "RO"),
        ("ROTATION_Y", 18, 2, None, "RO"),
    ]),
    ("FRAME_SKEW", 0x264, None, [("SKEW_X", 0, 8, None, "RO"), ("SKEW_Y", 8, 24, None, "RO")]),
    ("EGRESS_STATUS", 0x270, None, [
        ("OVERFLOW", 0, 1, None, "RO"),
        ("CUT", 1, 1, None, "RO"),
        ("SF_START", 2, 1, None, "RO"),
    ]),
    ("ACQ_STATUS", 0x280, None, [
        ("STAGE", 0, 3, None, "RO"),
        ("TRACKING", 4, 1, None, "RO"),
        ("WATCHDOG", 5, 1, None, "RO"),
        ("RESTART", 6, 1, None, "RO"),
    ]),
    ("ACQ_SCAN_RESULT", 0x284, "cdc", [("SCAN_RESULT", 0, 32, None, "RO")]),
    # counter snapshots
    ("CNT_OVERFLOW", 0x300, None, [("COUNT", 0, 32, 0, "RO")]),
    ("CNT_CUT", 0x304, None, [("COUNT", 0, 32, 0, "RO")]),
    ("CNT_EQ_DIVERGED", 0x308, None, [("COUNT", 0, 32, 0, "RO")]),
    ("CNT_EQ_SINGULAR", 0x30C, None, [("COUNT", 0, 32, 0, "RO")]),
    ("CNT_FOE_LOCK_LOST", 0x310, None, [("COUNT", 0, 32, 0, "RO")]),
    ("CNT_FOE_BOUND", 0x314, None, [("COUNT", 0, 32, 0, "RO")]),
    ("CNT_FRAME_LOSS", 0x318, None, [("COUNT", 0, 32, 0, "RO")]),
    ("CNT_SLIP_X", 0x31C, None, [("COUNT", 0, 32, 0, "RO")]),
    ("CNT_SLIP_Y", 0x320, None, [("COUNT", 0, 32, 0, "RO")]),
    ("CNT_ERASED_X", 0x324, None, [("COUNT", 0, 32, 0, "RO")]),
    ("CNT_ERASED_Y", 0x328, None, [("COUNT", 0, 32, 0, "RO")]),
    ("CNT_ACQ_WATCHDOG", 0x32C, None, [("COUNT", 0, 32, 0, "RO")]),
    # monitor
    ("MON_ERR_POWER", 0x400, "mon", [("VALUE", 0, 32, None, "RO")]),
    ("MON_SIG_POWER", 0x404, "mon", [("VALUE", 0, 32, None, "RO")]),
    ("MON_CD_NUM", 0x408, "mon", [("VALUE", 0, 32, None, "RO")]),
    ("MON_CD_DEN", 0x40C, "mon", [("VALUE", 0, 32, None, "RO")]),
    ("MON_DGD_NUM", 0x410, "mon", [("VALUE", 0, 32, None, "RO")]),
    ("MON_DGD_DEN", 0x414, "mon", [("VALUE", 0, 32, None, "RO")]),
    ("MON_SLIPS", 0x418, "mon", [("X", 0, 16, None, "RO"), ("Y", 16, 16, None, "RO")]),
    ("MON_ERASED", 0x41C, "mon", [("VALUE", 0, 32, None, "RO")]),
    ("MON_CAP_STATUS", 0x420, "mon", [("DONE", 0, 1, None, "RO")]),
    ("MON_CAP_ADDR", 0x424, "mon", [("ADDR", 0, 13, 0, "RW")]),
    ("MON_CAP_DATA", 0x428, "mon", [("DATA", 0, 32, None, "RO")]),
]

# floor(log2(32 * lanes)) + 3, that is 8 plus floor(log2(lanes))
LANES_RESETS = {
    ("TR_LOOP", "KP_SHIFT"): "(8u + ((lanes) >= 2) + ((lanes) >= 4) + ((lanes) >= 8) + ((lanes) >= 16) "
    "+ ((lanes) >= 32) + ((lanes) >= 64) + ((lanes) >= 128))",
}

ACCESS_CODE = {"RO": 0, "RW": 1, "W1C": 2, "W1P": 3, "RWH": 4}
OPTION_CODE = {None: 0, "cdc": 1, "mon": 2}


def mask(lsb, width):
    return ((1 << width) - 1) << lsb


def header():
    out = [
        "/* Register map of pdsp_csr. Generated by sw/gen_regs.py, do not edit. */",
        "#ifndef PDSP_REGS_H",
        "#define PDSP_REGS_H",
        "",
        "#include <stdint.h>",
        "",
        "#define PDSP_BLOCK_ID 0x50445350u",
        "#define PDSP_BLOCK_VERSION 0x00010000u",
        "",
    ]
    for name, offset, option, fields in REGS:
        out.append(f"#define PDSP_{name} 0x{offset:03X}u")
        resets = [f for f in fields if isinstance(f[3], int)]
        if len(resets) == len(fields) and all(f[4] != "RO" or name.startswith("ID") or name == "VERSION" for f in fields):
            value = sum(f[3] << f[1] for f in fields)
            out.append(f"#define PDSP_{name}_RESET 0x{value:08X}u")
        for fname, lsb, width, reset, access in fields:
            if len(fields) == 1 and lsb == 0 and width == 32:
                continue
            out.append(f"#define PDSP_{name}_{fname}_SHIFT {lsb}u")
            out.append(f"#define PDSP_{name}_{fname}_MASK 0x{mask(lsb, width):08X}u")
            if reset == "lanes":
                out.append(f"#define PDSP_{name}_{fname}_RESET(lanes) {LANES_RESETS[(name, fname)]}")
        out.append("")
    out += [
        "/* field access */",
        "#define PDSP_GET(reg, field, value) (((value) & PDSP_##reg##_##field##_MASK) >> PDSP_##reg##_##field##_SHIFT)",
        "#define PDSP_SET(reg, field, value) (((uint32_t)(value) << PDSP_##reg##_##field##_SHIFT) & PDSP_##reg##_##field##_MASK)",
        "",
        "#endif",
        "",
    ]
    return "\n".join(out)


def sv_table():
    out = [
        "// Register table of pdsp_csr for the csr testbench. Generated by sw/gen_regs.py, do not edit.",
        "typedef struct {",
        "  string name;",
        "  int unsigned offset;",
        "  int unsigned option;  // 0 always, 1 cdc, 2 mon",
        "  bit [31:0] reset_value;  // fields with a reset value",
        "  bit [31:0] reset_known;",
        "  bit [31:0] rw_mask;",
        "  bit [31:0] w1c_mask;",
        "  bit [31:0] w1p_mask;",
        "  bit [31:0] rwh_mask;",
        "  bit [31:0] ro_mask;",
        "} reg_desc_t;",
        "",
        f"localparam int REG_COUNT = {len(REGS)};",
        "",
        "function automatic reg_desc_t reg_table(int index);",
        "  reg_desc_t table_entry;",
        "  case (index)",
    ]
    for index, (name, offset, option, fields) in enumerate(REGS):
        masks = {k: 0 for k in ACCESS_CODE}
        reset_value = 0
        reset_known = 0
        for fname, lsb, width, reset, access in fields:
            masks[access] |= mask(lsb, width)
            if isinstance(reset, int):
                reset_value |= reset << lsb
                reset_known |= mask(lsb, width)
        out.append(
            f'    {index}: table_entry = \'{{"{name}", \'h{offset:03x}, {OPTION_CODE[option]}, '
            f"32'h{reset_value:08x}, 32'h{reset_known:08x}, 32'h{masks['RW']:08x}, "
            f"32'h{masks['W1C']:08x}, 32'h{masks['W1P']:08x}, 32'h{masks['RWH']:08x}, "
            f"32'h{masks['RO']:08x}}};"
        )
    out += ["    default: table_entry = '{default: 0, name: \"\"};", "  endcase", "  return table_entry;", "endfunction", ""]
    return "\n".join(out)


def rst_tables():
    lines = []
    for name, offset, option, fields in REGS:
        for fname, lsb, width, reset, access in fields:
            bits = f"{lsb}" if width == 1 else f"{lsb + width - 1}:{lsb}"
            lines.append(f"0x{offset:03X} {name} {bits} {fname} {access} {reset}")
    return "\n".join(lines)


if __name__ == "__main__":
    import sys

    root = pathlib.Path(__file__).resolve().parent.parent
    if len(sys.argv) > 1 and sys.argv[1] == "--list":
        print(rst_tables())
    else:
        (root / "sw" / "pdsp_regs.h").write_text(header())
        (root / "dv" / "unit" / "csr" / "csr_regs.svh").write_text(sv_table())
