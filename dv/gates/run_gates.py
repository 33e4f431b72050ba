#!/usr/bin/env python3
# Gate-level runs on the synthesized netlists

import argparse
import hashlib
import json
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

# Synthesis command of the flow, formatted with flow_home, root, top, work_home and cores
SYNTH_COMMAND = (
    "make --no-print-directory -C {flow_home} -f {flow_home}/Makefile"
    " DESIGN_CONFIG={root}/syn/config.mk NGB_TOP={top} WORK_HOME={work_home}"
    " NUM_CORES={cores} synth"
)
# Netlist the synth step writes below its WORK_HOME
FLOW_NETLIST = "results/ihp-sg13g2/{top}/base/1_2_yosys.v"
# Sources whose content decides the netlist
SOURCE_PATTERNS = (
    "rtl/*",
    "syn/*.sv",
    "syn/config.mk",
    "syn/keep_units.tcl",
    "syn/synth.tcl",
)

STDCELL_DIR = "ihp-sg13g2/libs.ref/sg13g2_stdcell"
SRAM_DIR = "ihp-sg13g2/libs.ref/sg13g2_sram"
STDCELL_LIB = "lib/sg13g2_stdcell_slow_1p08V_125C.lib"
SRAM_MACROS = (
    "RM_IHPSG13_1P_1024x64_c2_bm_bist",
    "RM_IHPSG13_1P_512x32_c2_bm_bist",
)
CLOCK_GATE_CELL = "sg13g2_lgcp_1"

POLL_SECONDS = 5
PROGRESS_SECONDS = 60
STOP_GRACE_SECONDS = 10


class GateError(Exception):
    """A step failed, timed out or could not be read."""


def log(message):
    print(f"gates: {message}", flush=True)


def display(path):
    path = Path(path).resolve()
    return str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else str(path)


def megabytes(kilobytes):
    return f"{kilobytes / 1024:,.0f} MB"


def last_line(path):
    """Return the last non-empty line of a log, shortened."""
    try:
        with open(path, "rb") as file:
            file.seek(max(0, file.seek(0, os.SEEK_END) - 4096))
            lines = [line.strip() for line in file.read().decode(errors="replace").splitlines()]
    except OSError:
        return ""
    lines = [line for line in lines if line]
    return lines[-1][:100] if lines else ""


def stop_group(process):
    """Stop a process group, forcibly after a grace period, and reap its leader."""
    for stop_signal in (signal.SIGTERM, signal.SIGKILL):
        try:
            os.killpg(process.pid, stop_signal)
        except ProcessLookupError:
            break
        deadline = time.monotonic() + STOP_GRACE_SECONDS
        while time.monotonic() < deadline:
            if os.waitpid(process.pid, os.WNOHANG)[0]:
                return
            time.sleep(0.5)
    try:
        os.waitpid(process.pid, 0)
    except ChildProcessError:
        pass


def run_logged(command, log_path, timeout, environment=None, echo=False, progress_path=None):
    """Run a command into a log, print progress, stop it at the time limit.

    The progress lines quote the last line of progress_path, by default the log.

    Returns the run time in seconds and the peak resident memory in kB of the
    largest process of the run, which the kernel reports when it is reaped.
    """
    start = time.monotonic()
    next_progress = PROGRESS_SECONDS
    echoed = 0
    with open(log_path, "w") as log_file:
        try:
            process = subprocess.Popen(command, stdout=log_file, stderr=subprocess.STDOUT, cwd=ROOT,
                                       env=environment, start_new_session=True)
        except OSError as error:
            raise GateError(f"cannot start {command[0]}: {error}") from error
        try:
            while True:
                pid, status, usage = os.wait4(process.pid, os.WNOHANG)
                if pid:
                    break
                time.sleep(POLL_SECONDS)
                elapsed = time.monotonic() - start
                if echo:
                    echoed = echo_new_lines(log_path, echoed)
                if elapsed > timeout:
                    raise GateError(f"{command[0]} timed out after {elapsed / 60:.1f} minutes, "
                                    f"log in {display(log_path)}")
                if elapsed >= next_progress:
                    next_progress += PROGRESS_SECONDS
                    log(f"  still running after {elapsed / 60:.0f} minutes: "
                        f"{last_line(progress_path or log_path)}")
        except BaseException:
            stop_group(process)
            raise
    if echo:
        echo_new_lines(log_path, echoed)
    # The leader is reaped here, so tell Popen not to wait for it again
    process.returncode = os.waitstatus_to_exitcode(status)
    elapsed = time.monotonic() - start
    if process.returncode != 0:
        tail = log_path.read_text(errors="replace").splitlines()[-15:]
        raise GateError(f"{command[0]} exited with status {process.returncode} after {elapsed:.0f} s, "
                        f"log in {display(log_path)}:\n    " + "\n    ".join(tail))
    return elapsed, usage.ru_maxrss


def echo_new_lines(log_path, echoed):
    """Print the complete lines a log gained since the last call."""
    with open(log_path, "rb") as file:
        file.seek(echoed)
        text = file.read()
    end = text.rfind(b"\n") + 1
    for line in text[:end].decode(errors="replace").splitlines():
        log(f"  {line}")
    return echoed + end


def require_tools():
    """Fail unless every tool and library the runs use is present."""
    for tool in ("make", "git", "yosys", "iverilog", "vvp", "verilator"):
        if shutil.which(tool) is None:
            raise GateError(f"{tool} is not on PATH")
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home or not Path(flow_home, "Makefile").is_file():
        raise GateError("FLOW_HOME does not point at the OpenROAD flow scripts")
    pdk = Path(os.environ.get("PDK_ROOT", "/opt/pdk"))
    needed = [pdk / STDCELL_DIR / STDCELL_LIB, *cell_models(pdk), *sram_models(pdk)]
    needed += [pdk / SRAM_DIR / "lib" / f"{macro}_slow_1p08V_125C.lib" for macro in SRAM_MACROS]
    needed += [GATES_DIR / "tb_gates_reset.sv", GATES_DIR / f"{CLOCK_GATE_CELL}.sv", ROOT / "dv" / "tb" / "run_top.sh"]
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


# Sources of a netlist


def git(repository, *arguments):
    result = subprocess.run(["git", "-C", str(repository), *arguments], capture_output=True, text=True)
    if result.returncode != 0:
        raise GateError(f"git {' '.join(arguments)} failed in {repository}: {result.stderr.strip()}")
    return result.stdout.strip()


def source_state(repository):
    """Return the commit of a checkout and a digest of the sources that decide its netlist."""
    files = sorted({path for pattern in SOURCE_PATTERNS for path in repository.glob(pattern) if path.is_file()})
    if not files:
        raise GateError(f"no sources in {repository}")
    digest = hashlib.sha256()
    for path in files:
        digest.update(path.relative_to(repository).as_posix().encode() + b"\0")
        digest.update(path.read_bytes())
    return {
        "repository": str(repository),
        "commit": git(repository, "rev-parse", "--short=12", "HEAD"),
        "source_commit": git(repository, "log", "-1", "--format=%h", "--", *SOURCE_PATTERNS),
        "changed": git(repository, "status", "--porcelain", "--", "rtl", "syn").splitlines(),
        "digest": digest.hexdigest(),
        "newest": max(path.stat().st_mtime for path in files),
    }


def describe(state):
    text = f"commit {state['commit']}"
    if state.get("source_commit"):
        text += f", sources last changed in {state['source_commit']}"
    if state["changed"]:
        text += f" with {len(state['changed'])} uncommitted changes in rtl/ or syn/"
    return text


def write_origin(work, state, source):
    state = dict(state, netlist=str(source))
    (work / "netlist_origin.json").write_text(json.dumps(state, indent=2) + "\n")


# Netlists


def synthesize(top, work, flow_home, cores, timeout):
    """Run the flow's synth step with the project's configuration."""
    work_home = work / "flow"
    netlist = work_home / FLOW_NETLIST.format(top=top)
    netlist.unlink(missing_ok=True)
    (work / "netlist.v").unlink(missing_ok=True)
    before = source_state(ROOT)
    command = shlex.split(SYNTH_COMMAND.format(flow_home=flow_home, root=ROOT, top=top, work_home=work_home,
                                               cores=cores))
    log(f"{top}: synthesizing {describe(before)} on {cores} cores, log in {display(work / 'synth.log')}")
    elapsed, peak = run_logged(command, work / "synth.log", timeout)
    if not netlist.is_file():
        raise GateError(f"the flow wrote no netlist {display(netlist)}")
    if source_state(ROOT)["digest"] != before["digest"]:
        raise GateError("a source in rtl/ or syn/ changed while synthesis ran")
    shutil.copy(netlist, work / "netlist.v")
    write_origin(work, before, netlist)
    log(f"{top}: synthesis took {elapsed / 60:.1f} minutes, peak {megabytes(peak)}")
    return elapsed, peak, ""


def take_synth_netlist(top, work, synth_root):
    """Copy the netlist that make synth wrote, after checking its sources."""
    netlist = synth_root / top / FLOW_NETLIST.format(top=top)
    if not netlist.is_file():
        raise GateError(f"no netlist {display(netlist)}, run make synth first")
    repository = Path(git(netlist.parent, "rev-parse", "--show-toplevel"))
    state = source_state(repository)
    # A source edited or checked out after synthesis makes the digest unreliable
    if state["newest"] > netlist.stat().st_mtime:
        raise GateError(f"a source in {repository} is newer than {display(netlist)}, synthesize again")
    (work / "netlist.v").unlink(missing_ok=True)
    shutil.copy(netlist, work / "netlist.v")
    write_origin(work, state, netlist)
    log(f"{top}: took the netlist of make synth, {display(netlist)}")
    return None, 0, "copied"


def check_netlist(top, work):
    """Fail unless the netlist was synthesized from the sources of this checkout, and count its cells."""
    netlist = work / "netlist.v"
    origin = work / "netlist_origin.json"
    if not netlist.is_file():
        raise GateError(f"no netlist {display(netlist)}, run without --reuse-netlist first")
    if not origin.is_file():
        raise GateError(f"no record of the sources of {display(netlist)} in {display(origin)}")
    state = json.loads(origin.read_text())
    here = source_state(ROOT)
    if state["digest"] != here["digest"]:
        raise GateError(f"the netlist comes from {describe(state)} in {state['repository']}, whose rtl/ and syn/ "
                        f"differ from this checkout at {describe(here)}")
    cells = {}
    for match in re.finditer(r"^\s*(\w+)\s+\S+\s*\(", netlist.read_text(), re.MULTILINE):
        cells[match.group(1)] = cells.get(match.group(1), 0) + 1
    counts = {
        "standard cells": sum(count for cell, count in cells.items() if cell.startswith("sg13g2_")),
        "flops": sum(count for cell, count in cells.items() if re.match(r"sg13g2_s?df", cell)),
        "latches": sum(count for cell, count in cells.items() if re.match(r"sg13g2_dl[hl]", cell)),
        "clock gates": cells.get(CLOCK_GATE_CELL, 0),
        "SRAM macros": sum(count for cell, count in cells.items() if cell.startswith("RM_IHPSG13_")),
        "sg13g2_buf_1": cells.get("sg13g2_buf_1", 0),
    }
    if counts["standard cells"] == 0:
        raise GateError(f"{display(netlist)} has no standard cells")
    log(f"{top}: netlist of {describe(state)}, " + ", ".join(f"{count:,} {name}" for name, count in counts.items()))
    return netlist, describe(state)


# Reset check in Icarus


def reset_compile(top, work, netlist, pdk, timeout):
    """Compile the netlist with the reset harness and the PDK cell models in Icarus."""
    binary = work / "reset.vvp"
    binary.unlink(missing_ok=True)
    defines = ["-DNGB_STREAM"] if top == "ngb_top_stream" else []
    command = ["iverilog", "-g2012", "-gno-specify", "-DFUNCTIONAL", *defines, "-s", "tb_gates_reset",
               "-o", str(binary), *map(str, packages()), *map(str, cell_models(pdk)),
               *map(str, sram_models(pdk)), str(netlist), str(GATES_DIR / "tb_gates_reset.sv")]
    log(f"{top}: compiling the reset check in Icarus, log in {display(work / 'reset_build.log')}")
    elapsed, peak = run_logged(command, work / "reset_build.log", timeout)
    if not binary.is_file():
        raise GateError(f"Icarus wrote no {display(binary)}")
    log(f"{top}: compiled in {elapsed:.0f} s, peak {megabytes(peak)}")
    return elapsed, peak, ""


def reset_run(top, work, mode, timeout):
    """Run the compiled reset check once, with zero or unknown idle payload."""
    plusargs = ["+PAYLOAD_X"] if mode == "unknown" else []
    log_path = work / f"reset_{mode}.log"
    log(f"{top}: running the reset check with {mode} idle payload, log in {display(log_path)}")
    elapsed, peak = run_logged(["vvp", "-n", str(work / "reset.vvp"), *plusargs], log_path, timeout, echo=True)
    text = log_path.read_text(errors="replace")
    unknown = re.search(rf"^{top}: (\d+) unknown data output bits", text, re.MULTILINE)
    if re.search(r"^FAIL ", text, re.MULTILINE):
        raise GateError(f"the harness reported a failure, see {display(log_path)}")
    if not re.search(rf"^PASS {top}: ", text, re.MULTILINE) or not unknown:
        raise GateError(f"no PASS line and unknown-bit count, see {display(log_path)}")
    log(f"{top}: reset check with {mode} payload passed in {elapsed:.0f} s, peak {megabytes(peak)}")
    return elapsed, peak, f"{unknown.group(1)} unknown data output bits"


# Top-level test in Verilator


def file_digest(*paths, extra=""):
    digest = hashlib.sha256(extra.encode())
    for path in paths:
        digest.update(Path(path).read_bytes())
    return digest.hexdigest()


def flatten_netlist(top, work, netlist, pdk, timeout):
    """Replace each standard cell by its Liberty function and flatten, for Verilator."""
    flat = work / "netlist_flat.v"
    stamp = work / "netlist_flat.sha256"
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
    # Reuse the last flat netlist when its inputs are unchanged
    inputs = file_digest(netlist, GATES_DIR / f"{CLOCK_GATE_CELL}.sv", pdk / STDCELL_DIR / STDCELL_LIB, extra=script)
    if flat.is_file() and stamp.is_file() and stamp.read_text().strip() == inputs:
        log(f"{top}: {display(flat)} is up to date")
        return flat, None, 0, "reused"
    flat.unlink(missing_ok=True)
    stamp.unlink(missing_ok=True)
    log(f"{top}: flattening onto the Liberty functions, log in {display(work / 'flatten.log')}")
    elapsed, peak = run_logged(["yosys", "-q", "-l", str(work / "flatten.log"), "-p", script], work / "flatten.out",
                               timeout, progress_path=work / "flatten.log")
    if not flat.is_file():
        raise GateError(f"Yosys wrote no {display(flat)}")
    stamp.write_text(inputs + "\n")
    log(f"{top}: flattened in {elapsed / 60:.1f} minutes, peak {megabytes(peak)}")
    return flat, elapsed, peak, ""


def top_test(top, work, flat, pdk, timeout, run_timeout):
    """Build and run the top-level test on the flat netlist through dv/tb/run_top.sh."""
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
    elapsed, peak = run_logged(["bash", str(ROOT / "dv" / "tb" / "run_top.sh"), TOP_TEST], log_path,
                               timeout + run_timeout, environment, echo=True)
    text = log_path.read_text(errors="replace")
    if not re.search(r"^1 passed, 0 failed$", text, re.MULTILINE):
        raise GateError(f"run_top.sh exited 0 without a pass line, see {display(log_path)}")
    run_log = work / "top" / "top_mem" / TOP_TEST / "run.log"
    match = re.search(rf"^PASS {TOP_TEST} \((\d+) cycles\)", run_log.read_text(errors="replace"), re.MULTILINE)
    if not match:
        raise GateError(f"no cycle count in {display(run_log)}")
    built = re.search(r"^top: built top_mem in (\d+) s", text, re.MULTILINE)
    ran = re.search(rf"^top {TOP_TEST}: PASS \((\d+) s\)", text, re.MULTILINE)
    if not ran:
        raise GateError(f"no run time of {TOP_TEST} in {display(log_path)}")
    build_note = f"built in {int(built.group(1)) / 60:.1f} minutes" if built else "Verilator build reused"
    note = f"{int(match.group(1)):,} cycles, run {ran.group(1)} s, {build_note}"
    log(f"{top}: {TOP_TEST} passed on the netlist, {note}, peak {megabytes(peak)}")
    return elapsed, peak, note


# Steps and summary


class Steps:
    """Record each step with its verdict, run time and peak memory."""

    def __init__(self):
        self.rows = []

    def run(self, name, function, *arguments):
        """Run one step, record it and return its result, or None when it failed.

        A step returns its result, then its run time (None to time it here),
        peak memory in kB and a note.
        """
        log(f"step {len(self.rows) + 1}: {name}")
        start = time.monotonic()
        try:
            result = function(*arguments)
        except GateError as error:
            self.rows.append((name, "FAIL", time.monotonic() - start, 0, str(error).splitlines()[0]))
            log(f"FAIL {name}: {error}")
            return None
        elapsed, peak, note = result[-3:]
        if elapsed is None:
            elapsed = time.monotonic() - start
        self.rows.append((name, "PASS", elapsed, peak, note))
        return result[:-3]

    def not_run(self, name, reason):
        self.rows.append((name, "FAIL", 0.0, 0, f"not run, {reason}"))
        log(f"FAIL {name}: not run, {reason}")

    def summary(self):
        log("summary:")
        for name, verdict, elapsed, peak, note in self.rows:
            figures = f"{elapsed / 60:.1f} min" + (f", peak {megabytes(peak)}" if peak else "")
            log(f"  {verdict} {name} ({figures}){', ' + note if note else ''}")
        passed = sum(verdict == "PASS" for _, verdict, *_ in self.rows)
        failed = len(self.rows) - passed
        log(f"{passed} passed, {failed} failed")
        return failed == 0 and passed > 0


def main():
    parser = argparse.ArgumentParser(description="Gate-level runs on the synthesized netlists")
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build" / "gates")
    source = parser.add_mutually_exclusive_group()
    source.add_argument("--reuse-netlist", action="store_true",
                        help="skip synthesis, use the netlists of the last run")
    source.add_argument("--from-synth", type=Path, nargs="?", const=ROOT / "build" / "syn", metavar="DIR",
                        help="skip synthesis, copy the netlists that make synth wrote in DIR (build/syn)")
    parser.add_argument("--skip-top-test", action="store_true", help="run the reset checks only")
    parser.add_argument("--cores", type=int, default=int(os.environ.get("NUM_CORES", "2")))
    parser.add_argument("--synth-timeout", type=float, default=90, help="minutes per synthesis")
    parser.add_argument("--step-timeout", type=float, default=120, help="minutes per other step")
    parser.add_argument("--run-timeout", type=float, default=30, help="minutes for the top-level test run")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(1))

    start = time.monotonic()
    steps = Steps()
    prerequisites = steps.run("tools and libraries", lambda: (*require_tools(), None, 0, ""))
    if prerequisites is None:
        steps.summary()
        return 1
    flow_home, pdk = prerequisites
    step_timeout = args.step_timeout * 60

    # Synthesize or take each netlist
    netlists = {}
    for top in BUILDS:
        work = args.build_dir.resolve() / top
        work.mkdir(parents=True, exist_ok=True)
        if args.reuse_netlist:
            passed = True
        elif args.from_synth:
            passed = steps.run(f"{top} netlist of make synth", take_synth_netlist, top, work,
                               args.from_synth.resolve()) is not None
        else:
            passed = steps.run(f"{top} synthesis", synthesize, top, work, flow_home, args.cores,
                               args.synth_timeout * 60) is not None
        if passed:
            result = steps.run(f"{top} netlist sources", lambda: (*check_netlist(top, work), None, 0, ""))
            if result is not None:
                netlists[top] = result[0]

    # Check reset from X in each netlist
    for top in BUILDS:
        work = args.build_dir.resolve() / top
        names = [f"{top} reset check, {mode} payload" for mode in ("zero", "unknown")]
        if top not in netlists:
            for name in names:
                steps.not_run(name, "no netlist")
            continue
        if steps.run(f"{top} reset check compile", reset_compile, top, work, netlists[top], pdk,
                     step_timeout) is None:
            for name in names:
                steps.not_run(name, "the harness did not compile")
            continue
        for name, mode in zip(names, ("zero", "unknown")):
            steps.run(name, reset_run, top, work, mode, step_timeout)

    # Run the top-level test on one netlist
    top = TOP_TEST_BUILD
    work = args.build_dir.resolve() / top
    name = f"{top} {TOP_TEST}"
    if args.skip_top_test:
        steps.not_run(name, "skipped by --skip-top-test")
    elif top not in netlists:
        steps.not_run(name, "no netlist")
    else:
        flat = steps.run(f"{top} flatten for Verilator", flatten_netlist, top, work, netlists[top], pdk,
                         step_timeout)
        if flat is None:
            steps.not_run(name, "no flat netlist")
        else:
            steps.run(name, top_test, top, work, flat[0], pdk, step_timeout, args.run_timeout * 60)

    log(f"total time {(time.monotonic() - start) / 60:.1f} minutes")
    return 0 if steps.summary() else 1


if __name__ == "__main__":
    sys.exit(main())
