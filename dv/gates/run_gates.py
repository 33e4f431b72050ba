#!/usr/bin/env python3
# Gate-level runs on the synthesized netlists

import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
GATES_DIR = ROOT / "dv" / "gates"
BUILDS = ("ngb_top_mem", "ngb_top_stream")
TOP_TEST = "job_64x64"
TOP_TEST_BUILD = "ngb_top_mem"

# Synthesis command of the flow, formatted with flow_home, root, top, work and cores
SYNTH_COMMAND = (
    "make --no-print-directory -C {flow_home} -f {flow_home}/Makefile"
    " DESIGN_CONFIG={root}/syn/config.mk NGB_TOP={top} WORK_HOME={work}/orfs"
    " NUM_CORES={cores} synth"
)
# Netlist the synth step writes, formatted like the command
SYNTH_NETLIST = "{work}/orfs/results/ihp-sg13g2/{top}/base/1_2_yosys.v"

STDCELL_DIR = "ihp-sg13g2/libs.ref/sg13g2_stdcell"
SRAM_DIR = "ihp-sg13g2/libs.ref/sg13g2_sram"
STDCELL_LIB = "lib/sg13g2_stdcell_slow_1p08V_125C.lib"
SRAM_MACROS = (
    "RM_IHPSG13_1P_1024x64_c2_bm_bist",
    "RM_IHPSG13_1P_512x64_c2_bm_bist",
    "RM_IHPSG13_1P_512x32_c2_bm_bist",
)
CLOCK_GATE_CELL = "sg13g2_lgcp_1"


class GateError(Exception):
    """A step failed, timed out or could not be read."""


def log(message):
    print(f"gates: {message}", flush=True)


def display(path):
    path = Path(path).resolve()
    return str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else str(path)


def run_logged(command, log_path, timeout, environment=None, cwd=ROOT):
    """Run a command into a log file, print progress each minute, stop it at the time limit."""
    start = time.monotonic()
    with open(log_path, "w") as log_file:
        process = subprocess.Popen(command, stdout=log_file, stderr=subprocess.STDOUT, cwd=cwd,
                                   env=environment, start_new_session=True)
        try:
            while True:
                try:
                    process.wait(timeout=60)
                    break
                except subprocess.TimeoutExpired:
                    elapsed = time.monotonic() - start
                    if elapsed > timeout:
                        raise GateError(f"{command[0]} timed out after {elapsed / 60:.0f} minutes, "
                                        f"log in {display(log_path)}")
                    log(f"  still running after {elapsed / 60:.0f} minutes")
        except BaseException:
            # Stop the whole process group
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            raise
    elapsed = time.monotonic() - start
    if process.returncode != 0:
        tail = log_path.read_text(errors="replace").splitlines()[-15:]
        raise GateError(f"{command[0]} exited with status {process.returncode} after {elapsed:.0f} s, "
                        f"log in {display(log_path)}:\n    " + "\n    ".join(tail))
    return elapsed


def require_tools():
    """Fail unless every tool and library the runs use is present."""
    for tool in ("make", "yosys", "iverilog", "vvp", "verilator"):
        if shutil.which(tool) is None:
            raise GateError(f"{tool} is not on PATH")
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home or not Path(flow_home, "Makefile").is_file():
        raise GateError("FLOW_HOME does not point at the OpenROAD flow scripts")
    pdk = Path(os.environ.get("PDK_ROOT", "/opt/pdk"))
    needed = [pdk / STDCELL_DIR / STDCELL_LIB, *cell_models(pdk), *sram_models(pdk)]
    needed += [pdk / SRAM_DIR / "lib" / f"{macro}_slow_1p08V_125C.lib" for macro in SRAM_MACROS]
    for path in needed:
        if not path.is_file():
            raise GateError(f"{path} is missing")
    return Path(flow_home), pdk


def cell_models(pdk):
    return [pdk / STDCELL_DIR / "verilog" / "sg13g2_stdcell.v", pdk / STDCELL_DIR / "verilog" / "sg13g2_udp.v"]


def sram_models(pdk):
    models = [pdk / SRAM_DIR / "verilog" / "RM_IHPSG13_1P_core_behavioral_bm_bist.v"]
    return models + [pdk / SRAM_DIR / "verilog" / f"{macro}.v" for macro in SRAM_MACROS]


def packages():
    """Return the package the testbenches import."""
    package = ROOT / "rtl" / "ngb_pkg.sv"
    if not package.is_file():
        raise GateError(f"{display(package)} is missing")
    return [package]


# Synthesis


def synthesize(top, work, flow_home, cores, timeout):
    """Run the flow's synth step with the project's configuration."""
    netlist = Path(SYNTH_NETLIST.format(work=work, top=top))
    netlist.unlink(missing_ok=True)
    command = shlex.split(SYNTH_COMMAND.format(flow_home=flow_home, root=ROOT, top=top, work=work, cores=cores))
    log(f"{top}: synthesizing, log in {display(work / 'synth.log')}")
    elapsed = run_logged(command, work / "synth.log", timeout)
    if not netlist.is_file():
        raise GateError(f"the flow wrote no netlist {display(netlist)}")
    shutil.copy(netlist, work / "netlist.v")
    log(f"{top}: synthesis took {elapsed / 60:.1f} minutes")


def netlist_of(top, work):
    netlist = work / "netlist.v"
    if not netlist.is_file():
        raise GateError(f"no netlist {display(netlist)}, run without --reuse-netlist first")
    cells = len(re.findall(r"^\s*sg13g2_\w+\s", netlist.read_text(), re.MULTILINE))
    log(f"{top}: netlist {display(netlist)}, {cells} standard cells")
    return netlist


# Reset check in Icarus


def reset_check(top, work, netlist, pdk, timeout):
    """Run the netlist from X through reset in Icarus with the PDK cell models."""
    binary = work / "reset.vvp"
    binary.unlink(missing_ok=True)
    defines = ["-DNGB_STREAM"] if top == "ngb_top_stream" else []
    command = ["iverilog", "-g2012", "-gno-specify", "-DFUNCTIONAL", *defines, "-s", "tb_gates_reset",
               "-o", str(binary), *map(str, packages()), *map(str, cell_models(pdk)),
               *map(str, sram_models(pdk)), str(netlist), str(GATES_DIR / "tb_gates_reset.sv")]
    log(f"{top}: compiling the reset check in Icarus, log in {display(work / 'reset_build.log')}")
    elapsed = run_logged(command, work / "reset_build.log", timeout)
    log(f"{top}: compiled in {elapsed:.0f} s")
    failures = []
    for mode, plusargs in (("zero", []), ("unknown", ["+PAYLOAD_X"])):
        log_path = work / f"reset_{mode}.log"
        log(f"{top}: running the reset check with {mode} idle payload, log in {display(log_path)}")
        try:
            elapsed = run_logged(["vvp", "-n", str(binary), *plusargs], log_path, timeout)
        except GateError as error:
            failures.append(f"{mode} payload: {error}")
            continue
        text = log_path.read_text(errors="replace")
        for line in text.splitlines():
            if re.match(r"(PASS|FAIL|ngb_top_\w+:) ", line):
                log(f"  {line}")
        if not re.search(rf"^PASS {top}: ", text, re.MULTILINE) or re.search(r"^FAIL ", text, re.MULTILINE):
            failures.append(f"{mode} payload: no PASS line, see {display(log_path)}")
        else:
            log(f"{top}: reset check with {mode} payload passed in {elapsed:.0f} s")
    if failures:
        raise GateError("; ".join(failures))


# Top-level test in Verilator


def flatten_netlist(top, work, netlist, pdk, timeout):
    """Replace each standard cell by its Liberty function and flatten, for Verilator."""
    flat = work / "netlist_flat.v"
    flat.unlink(missing_ok=True)
    sram_libs = " ".join(str(pdk / SRAM_DIR / "lib" / f"{macro}_slow_1p08V_125C.lib") for macro in SRAM_MACROS)
    script = "; ".join([
        f"read_liberty -ignore_miss_func {pdk / STDCELL_DIR / STDCELL_LIB}",
        f"read_verilog -sv -lib {GATES_DIR / (CLOCK_GATE_CELL + '.sv')}",
        f"read_liberty -lib {sram_libs}",
        f"read_verilog {netlist}",
        f"hierarchy -check -top {top}",
        "flatten",
        "opt_clean",
        # Fail on any cell left without a model
        f"select -assert-none t:sg13g2_* t:{CLOCK_GATE_CELL} %d",
        "check -assert",
        f"write_verilog -noattr {flat}",
    ])
    log(f"{top}: flattening onto the Liberty functions, log in {display(work / 'flatten.log')}")
    elapsed = run_logged(["yosys", "-q", "-l", str(work / "flatten.log"), "-p", script], work / "flatten.out", timeout)
    if not flat.is_file():
        raise GateError(f"Yosys wrote no {display(flat)}")
    log(f"{top}: flattened in {elapsed:.0f} s")
    return flat


def top_test(top, work, netlist, pdk, timeout, run_timeout):
    """Run the top-level test on the netlist through dv/tb/run_top.sh."""
    flat = flatten_netlist(top, work, netlist, pdk, timeout)
    list_dir = work / "file_lists"
    list_dir.mkdir(exist_ok=True)
    lines = ["// Netlist of the top-level test, written by dv/gates/run_gates.py", "-DFUNCTIONAL"]
    lines += [str(path) for path in packages() + sram_models(pdk)]
    lines += [str(GATES_DIR / f"{CLOCK_GATE_CELL}.sv"), str(flat)]
    (list_dir / f"{top}.f").write_text("\n".join(lines) + "\n")
    environment = dict(os.environ, NGB_FILE_LIST_DIR=str(list_dir), BUILD_DIR=str(work / "top"),
                       TOP_TIMEOUT=str(int(run_timeout)))
    log_path = work / "top.log"
    log(f"{top}: building and running {TOP_TEST} in Verilator, log in {display(log_path)}")
    try:
        elapsed = run_logged(["bash", str(ROOT / "dv" / "tb" / "run_top.sh"), TOP_TEST], log_path,
                             timeout + run_timeout, environment)
    finally:
        for line in log_path.read_text(errors="replace").splitlines():
            log(f"  {line}")
    if not re.search(r"^1 passed, 0 failed$", log_path.read_text(errors="replace"), re.MULTILINE):
        raise GateError(f"run_top.sh exited 0 without a pass line, see {display(log_path)}")
    run_log = work / "top" / "top_mem" / TOP_TEST / "run.log"
    match = re.search(rf"^PASS {TOP_TEST} \((\d+) cycles\)", run_log.read_text(errors="replace"), re.MULTILINE)
    if not match:
        raise GateError(f"no cycle count in {display(run_log)}")
    cycles = int(match.group(1))
    log(f"{top}: {TOP_TEST} passed on the netlist, {cycles} cycles"
        f", {elapsed / 60:.1f} minutes with the build")


def main():
    parser = argparse.ArgumentParser(description="Gate-level runs on the synthesized netlists")
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build" / "gates")
    parser.add_argument("--reuse-netlist", action="store_true", help="skip synthesis, use the last netlists")
    parser.add_argument("--skip-top-test", action="store_true", help="run the reset checks only")
    parser.add_argument("--cores", type=int, default=int(os.environ.get("NUM_CORES", "2")))
    parser.add_argument("--synth-timeout", type=float, default=40, help="minutes per synthesis")
    parser.add_argument("--step-timeout", type=float, default=120, help="minutes per other step")
    parser.add_argument("--run-timeout", type=float, default=480, help="minutes for the top-level test run")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(1))

    results = {}
    try:
        flow_home, pdk = require_tools()
    except GateError as error:
        log(f"FAIL, {error}")
        log("0 passed, 1 failed")
        return 1
    for top in BUILDS:
        work = args.build_dir.resolve() / top
        work.mkdir(parents=True, exist_ok=True)
        try:
            if not args.reuse_netlist:
                synthesize(top, work, flow_home, args.cores, args.synth_timeout * 60)
            netlist = netlist_of(top, work)
        except GateError as error:
            log(f"{top}: FAIL, {error}")
            results[f"{top} synthesis"] = False
            continue
        step = f"{top} reset check"
        try:
            reset_check(top, work, netlist, pdk, args.step_timeout * 60)
            results[step] = True
        except GateError as error:
            log(f"{top}: FAIL, reset check: {error}")
            results[step] = False
        if top == TOP_TEST_BUILD:
            step = f"{top} {TOP_TEST}"
            if args.skip_top_test:
                log(f"{top}: {TOP_TEST} skipped by --skip-top-test, which counts as a failure")
                results[step] = False
                continue
            try:
                top_test(top, work, netlist, pdk, args.step_timeout * 60, args.run_timeout * 60)
                results[step] = True
            except GateError as error:
                log(f"{top}: FAIL, {TOP_TEST}: {error}")
                results[step] = False

    for step, passed in results.items():
        log(f"{step}: {'PASS' if passed else 'FAIL'}")
    passed = sum(results.values())
    log(f"{passed} passed, {len(results) - passed} failed")
    return 0 if results and passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
