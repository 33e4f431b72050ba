#!/usr/bin/env python3
"""Register header check."""

# Compare the header's offsets, counter bases, window bases and size, command
# and field bits, field shifts and masks, ID value, address width, phase codes,
# error causes and unit numbers with the RTL, then compile the header and check
# the enable counter offset of every unit.
# Exit 1 on a mismatch and 2 when a file, a value or the compiler is missing.

import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "ngb_regs.h"
CSR = ROOT / "rtl" / "ngb_csr.sv"
PACKAGE = ROOT / "rtl" / "ngb_pkg.sv"


def fail_setup(message):
    print(f"header: FAIL, {message}")
    sys.exit(2)


def read(path):
    if not path.is_file():
        fail_setup(f"{path.relative_to(ROOT)} is missing")
    return path.read_text()


def sv_number(text):
    match = re.fullmatch(r"(?:\d+)?'([hdb])([0-9a-fA-F_]+)", text.strip())
    if not match:
        return int(text.strip())
    base = {"h": 16, "d": 10, "b": 2}[match.group(1)]
    return int(match.group(2).replace("_", ""), base)


def header_values(text):
    values = {}
    for name, value in re.findall(r"^#define\s+(NGB_\w+)\s+(0x[0-9A-Fa-f]+u?|\d+u?)\b", text, re.M):
        values[name] = int(value.rstrip("u"), 0)
    for name, bit in re.findall(r"^#define\s+(NGB_\w+)\s+\(1u << (\d+)\)", text, re.M):
        values[name] = 1 << int(bit)
    enables = re.search(r"^#define\s+NGB_ENABLES\(unit\)\s+\(.*?(0x[0-9A-Fa-f]+)u \+ 4u \* \(unit\)",
                        text, re.M)
    if enables:
        values["NGB_ENABLES_BASE"] = int(enables.group(1), 0)
    return values


def rtl_values(csr_text, package_text):
    values = {}
    for name, value in re.findall(r"localparam\s+offset_t\s+OFFSET_(\w+)\s*=\s*([^;]+);", csr_text):
        values[f"NGB_{name}"] = sv_number(value)
    for name, header_name in (("CYCLE_BASE", "NGB_CYCLES_JOB"), ("ENABLE_BASE", "NGB_ENABLES_BASE"),
                              ("EVEN_WINDOW_BASE", "NGB_KWINDOW_BASE"),
                              ("ODD_WINDOW_BASE", "NGB_KWINDOW_ODD_BASE")):
        match = re.search(rf"localparam\s+offset_t\s+{name}\s*=\s*([^;]+);", csr_text)
        if match:
            values[header_name] = sv_number(match.group(1))
    match = re.search(r"WINDOW_BYTES\s*=\s*([^;]+);", csr_text)
    if match:
        values["NGB_KWINDOW_BYTES"] = sv_number(match.group(1))
    match = re.search(r"ID_VALUE\s*=\s*([^;]+);", csr_text)
    if match:
        values["NGB_ID_VALUE"] = sv_number(match.group(1))
    for name, value in re.findall(r"\bCOMMAND_(\w+)\s*=\s*(\d+'b[01_]+);", csr_text):
        values[f"NGB_CTRL_{name}"] = sv_number(value)
    for register, name, bit in re.findall(
            r"localparam\s+int\s+(IRQ|STATUS|KVALID|MODE|THIN_CTRL|THIN_STATUS)_(\w+)_BIT\s*=\s*(\d+);",
            csr_text):
        values[f"NGB_{register}_{name}"] = 1 << int(bit)
    widths = {name: int(value) for name, value in
              re.findall(r"localparam\s+int\s+(\w+_WIDTH)\s*=\s*(\d+);", package_text)}
    for register, name, shift in re.findall(
            r"localparam\s+int\s+(THIN_CTRL|THIN_STATUS)_(\w+)_SHIFT\s*=\s*(\d+);", csr_text):
        values[f"NGB_{register}_{name}_SHIFT"] = int(shift)
        width = re.search(rf"\[{register}_{name}_SHIFT\+:(\w+)\]", csr_text)
        if width and width.group(1) in widths:
            values[f"NGB_{register}_{name}_MASK"] = ((1 << widths[width.group(1)]) - 1) << int(shift)
    match = re.search(r"localparam\s+int\s+THIN_MAX_ITERATIONS\s*=\s*(\d+);", package_text)
    if match:
        values["NGB_THIN_MAX_ITERATIONS"] = int(match.group(1))
    match = re.search(r"localparam\s+int\s+STATUS_PHASE_SHIFT\s*=\s*(\d+);", csr_text)
    if match:
        values["NGB_STATUS_PHASE_SHIFT"] = int(match.group(1))
    match = re.search(r"localparam\s+int\s+APB_ADDR_WIDTH\s*=\s*(\d+);", package_text)
    if match:
        values["NGB_APB_ADDR_WIDTH"] = int(match.group(1))
    for prefix in ("PHASE", "CAUSE", "UNIT"):
        for name, value in re.findall(rf"\b({prefix}_\w+)\s*=\s*(\d+'d\d+)", package_text):
            values[f"NGB_{name}"] = sv_number(value)
    return values


def main():
    header = header_values(read(HEADER))
    rtl = rtl_values(read(CSR), read(PACKAGE))
    needed = ("NGB_ID", "NGB_MODE", "NGB_ODD_KERNEL_BASE", "NGB_LOAD_WAITS", "NGB_CYCLES_JOB",
              "NGB_ENABLES_BASE", "NGB_KWINDOW_BASE", "NGB_KWINDOW_ODD_BASE", "NGB_KWINDOW_BYTES",
              "NGB_ID_VALUE", "NGB_CTRL_START", "NGB_CTRL_KLOAD_ODD", "NGB_IRQ_DONE",
              "NGB_STATUS_PHASE_SHIFT", "NGB_STATUS_KVALID_ODD", "NGB_KVALID_ODD", "NGB_MODE_QUAD",
              "NGB_APB_ADDR_WIDTH", "NGB_PHASE_IDLE", "NGB_CAUSE_NONE", "NGB_UNIT_FILL",
              "NGB_THIN_CTRL", "NGB_BIN_BASE", "NGB_SKEL_BASE", "NGB_THIN_STATUS",
              "NGB_CYCLES_PASS4", "NGB_ENABLES_TREE", "NGB_ENABLES_NORM", "NGB_ENABLES_THIN",
              "NGB_MODE_THIN", "NGB_THIN_CTRL_THRESHOLD_MASK", "NGB_THIN_CTRL_POLARITY",
              "NGB_THIN_CTRL_MAX_ITER_MASK", "NGB_THIN_STATUS_ITERATIONS_MASK",
              "NGB_THIN_STATUS_CONVERGED", "NGB_THIN_MAX_ITERATIONS", "NGB_PHASE_PASS4",
              "NGB_UNIT_THIN")
    missing = [name for name in needed if name not in rtl]
    if missing:
        fail_setup(f"no RTL value read for {', '.join(missing)}")

    # Compare every RTL value with the header
    failed = 0
    for name, value in sorted(rtl.items()):
        if name not in header:
            print(f"header: FAIL, {name} is in the RTL as {value:#x} and not in the header")
            failed += 1
        elif header[name] != value:
            print(f"header: FAIL, {name} is {header[name]:#x} in the header, {value:#x} in the RTL")
            failed += 1
    print(f"header: {len(rtl)} values compared with the RTL, {failed} differ")

    # Compile the header alone
    compiler = shutil.which("cc") or shutil.which("gcc")
    if compiler is None:
        fail_setup("no C compiler found")
    result = subprocess.run(
        [compiler, "-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror", "-fsyntax-only",
         "-x", "c", str(HEADER)],
        capture_output=True, text=True, check=False)
    if result.returncode != 0:
        print(result.stderr.strip())
        print("header: FAIL, the header does not compile as C99")
        failed += 1
    else:
        print("header: compiles as C99 with -Wall -Wextra -pedantic -Werror")

    # Check the enable counter macro for every unit, the thinning unit after the gabor gates
    units = sorted((value, name) for name, value in rtl.items() if name.startswith("NGB_UNIT_"))
    checks = []
    for number, name in units:
        expected = (rtl["NGB_ENABLES_THIN"] if name == "NGB_UNIT_THIN"
                    else rtl["NGB_ENABLES_BASE"] + 4 * number)
        checks.append(f"_Static_assert(NGB_ENABLES({name}) == {expected:#x}u, \"{name}\");")
    program = f'#include "{HEADER}"\n' + "\n".join(checks) + "\n"
    result = subprocess.run(
        [compiler, "-std=c11", "-Wall", "-Wextra", "-pedantic", "-Werror", "-fsyntax-only",
         "-x", "c", "-"], input=program, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        print(result.stderr.strip())
        print("header: FAIL, NGB_ENABLES gives a wrong offset for a unit")
        failed += 1
    else:
        print(f"header: NGB_ENABLES matches the RTL for {len(units)} units")

    print("header: PASS" if failed == 0 else "header: FAIL")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
