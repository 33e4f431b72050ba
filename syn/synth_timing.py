#!/usr/bin/env python3
# Synthesis and timing check at 64 MHz

import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SYN_DIR = ROOT / "syn"
RTL_DIR = ROOT / "rtl"
FULL_TOPS = ("ngb_top_mem", "ngb_top_stream")
CLOCK_PERIOD_NS = 15.625
SLOW_STDCELL_LIB = "sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib"
SRAM_LIB_PATTERN = "sg13g2_sram/lib/{}_slow_1p08V_125C.lib"
WORST_PATH_COUNT = 10
PATH_POOL = 2000
UNIT_PATH_COUNT = 50
AREA_TOLERANCE = 0.01

# Exit codes
EXIT_MET = 0
EXIT_MISSED = 1
EXIT_BROKEN = 2


class CheckError(Exception):
    """A step failed or a report could not be read."""


def log(message):
    print(f"syn: {message}", flush=True)


def display(path):
    path = Path(path).resolve()
    return str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else str(path)


# File list


def list_entries(path):
    """Return the source entries of a file list, skipping options and comments."""
    entries = []
    for line in path.read_text().splitlines():
        entry = re.sub(r"//.*", "", line).strip()
        if entry and not entry.startswith(("-", "+", "#")):
            entries.append(entry)
    return entries


def rtl_definitions():
    """Map each module and package name in rtl/ to its file."""
    definitions = {}
    for source in sorted(RTL_DIR.glob("*.sv")):
        text = source.read_text(errors="replace")
        for match in re.finditer(r"^\s*(?:module|package)\s+(\w+)", text, re.MULTILINE):
            definitions[match.group(1)] = source.resolve()
    return definitions


def references(source, definitions):
    """Return the module and package names a file uses."""
    text = re.sub(r"//.*", "", source.read_text(errors="replace"))
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.DOTALL)
    used = set()
    for match in re.finditer(r"\b(\w+)\s*::", text):
        used.add(match.group(1))
    for match in re.finditer(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", text, re.MULTILINE):
        used.add(match.group(1))
    return {name for name in used if name in definitions and definitions[name] != source}


def make_file_list(top, work):
    """Write the file list for one top, with synthesis views and any missing unit files."""
    definitions = rtl_definitions()
    if top not in definitions:
        raise CheckError(f"no file in rtl/ defines module {top}")
    source_list = RTL_DIR / f"{top}.f"
    files = []
    if source_list.is_file():
        log(f"{top}: reading file list {display(source_list)}")
        for entry in list_entries(source_list):
            path = (ROOT / entry).resolve()
            if not path.is_file():
                raise CheckError(f"{display(source_list)} names {entry}, which does not exist")
            files.append(path)
    else:
        log(f"{top}: no file list rtl/{top}.f, collecting the files it uses")
        files.append(definitions[top])
        if "ngb_pkg" in definitions:
            files.append(definitions["ngb_pkg"])

    # Add the files of modules and packages the list misses
    index = 0
    while index < len(files):
        for name in sorted(references(files[index], definitions)):
            if definitions[name] not in files:
                files.append(definitions[name])
                if source_list.is_file():
                    log(f"{top}: adding {display(definitions[name])} for {name}, missing from the file list")
        index += 1

    # Swap in the synthesis views
    lines = []
    for path in files:
        view = SYN_DIR / path.name
        if path.parent == RTL_DIR.resolve() and view.is_file():
            log(f"{top}: using {display(view)} for {display(path)}")
            path = view
        lines.append(str(path))
    file_list = work / "files.f"
    file_list.write_text("\n".join(lines) + "\n")
    return file_list


KEEP_UNITS_TCL = r"""# Keep unit modules, written by syn/synth_timing.py
# Every named instance below the top stays a module, which also splits
# the largest units into pieces that ABC maps in reasonable time.
set top $::env(DESIGN_NAME)
foreach module [tee -q -s result.string select -list-mod *] {
  set mark [string first "\$" $module]
  if { $mark < 0 } { continue }
  set path [split [string range $module [expr { $mark + 1 }] end] .]
  if { [lindex $path 0] ne $top } { continue }
  if { [llength [lsearch -all -not -glob [lrange $path 1 end] u_*]] > 0 } { continue }
  puts "keep_units: keeping $module"
  rtlil::set_attr -mod -uint $module keep_hierarchy 1
}
"""


# Synthesis


def run_logged(command, log_path, environment, timeout, cwd):
    """Run a command with its output in a log file, printing a progress line each minute."""
    start = time.monotonic()
    with open(log_path, "w") as log_file:
        process = subprocess.Popen(command, stdout=log_file, stderr=subprocess.STDOUT,
                                   env=environment, cwd=cwd, start_new_session=True)
        try:
            while True:
                try:
                    process.wait(timeout=60)
                    break
                except subprocess.TimeoutExpired:
                    elapsed = time.monotonic() - start
                    if elapsed > timeout:
                        raise CheckError(f"{command[0]} timed out after {elapsed / 60:.0f} minutes, "
                                         f"log in {display(log_path)}")
                    log(f"  still running after {elapsed / 60:.0f} minutes")
        except BaseException:
            # Stop the tool's whole process group, ABC included
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            raise
    elapsed = time.monotonic() - start
    if process.returncode != 0:
        tail = log_path.read_text(errors="replace").splitlines()[-15:]
        raise CheckError(f"{command[0]} exited with status {process.returncode} after {elapsed:.0f} s, "
                         f"log in {display(log_path)}:\n    " + "\n    ".join(tail))
    return elapsed


def synthesize(top, work, unit_mode, cores, timeout, abc_area):
    """Run the synth target of the OpenROAD flow scripts and return the netlist path."""
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home or not Path(flow_home, "Makefile").is_file():
        raise CheckError("FLOW_HOME does not point at the OpenROAD flow scripts")
    keep_tcl = work / "keep_units.tcl"
    keep_tcl.write_text(KEEP_UNITS_TCL)
    orfs_work = work / "orfs"
    environment = dict(os.environ, NGB_SDC_UNIT="1" if unit_mode else "0")
    variables = [
        f"DESIGN_CONFIG={SYN_DIR / 'config.mk'}",
        f"WORK_HOME={orfs_work}",
        f"NGB_TOP={top}",
        f"NGB_FILE_LIST={work / 'files.f'}",
        f"SYNTH_CANONICALIZE_TCL={keep_tcl}",
        f"NUM_CORES={cores}",
        f"ABC_AREA={1 if abc_area else 0}",
    ]
    command = ["make", "--no-print-directory", "-C", flow_home, *variables]
    run_logged(command + ["clean_synth"], work / "clean.log", environment, 300, work)
    log(f"{top}: running the flow's synth target, log in {display(work / 'synth.log')}")
    elapsed = run_logged(command + ["synth"], work / "synth.log", environment, timeout, work)
    log(f"{top}: synthesis took {elapsed / 60:.1f} minutes")
    results = orfs_work / "results" / "ihp-sg13g2" / top / "base"
    netlist = results / "1_2_yosys.v"
    if not netlist.is_file():
        raise CheckError(f"the flow wrote no netlist {display(netlist)}")
    shutil.copy(netlist, work / "netlist.v")
    stat = orfs_work / "reports" / "ihp-sg13g2" / top / "base" / "synth_stat.txt"
    if not stat.is_file():
        raise CheckError(f"the flow wrote no cell statistics {display(stat)}")
    shutil.copy(stat, work / "synth_stat.txt")
    return work / "netlist.v"


YOSYS_TCL = """# Direct Yosys synthesis, written by syn/synth_timing.py
yosys -import
set libs {{{libs}}}
set stdcell_lib {stdcell_lib}
set dont_use {{-dont_use sg13g2_lgcp_1 -dont_use sg13g2_sighold -dont_use sg13g2_slgcp_1 -dont_use sg13g2_dfrbp_2}}
read_liberty -overwrite -setattr liberty_cell -lib {{*}}$libs
read_slang -DSYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top {top} -f {file_list}
hierarchy -check -top {top}
source {keep_tcl}
synth -top {top} -flatten -noabc -extra-map {kogge_stone}
opt -purge
dfflibmap -liberty $stdcell_lib {{*}}$dont_use
opt
setundef -zero
set constr [open {constr} w]
puts $constr "set_driving_cell sg13g2_buf_4"
puts $constr "set_load 6.0"
close $constr
abc -liberty $stdcell_lib {{*}}$dont_use -constr {constr} -D {period_ps}
splitnets
opt_clean -purge
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
set stat_args {{}}
foreach lib $libs {{ lappend stat_args -liberty $lib }}
tee -o {stat} stat {{*}}$stat_args
check -assert -mapped
write_verilog -noattr -noexpr -nohex -nodec {netlist}
"""


def synthesize_yosys(top, work, unit_mode, timeout):
    """Synthesize with Yosys directly and return the netlist path."""
    flow_home = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
    kogge_stone = flow_home / "platforms" / "common" / "lcu_kogge_stone.v"
    if not kogge_stone.is_file():
        raise CheckError(f"{kogge_stone} is missing")
    pdk = Path(os.environ.get("PDK_ROOT", "/opt/pdk")) / "ihp-sg13g2" / "libs.ref"
    libs = [pdk / SLOW_STDCELL_LIB] + [pdk / SRAM_LIB_PATTERN.format(macro) for macro in sram_macros()]
    keep_tcl = work / "keep_units.tcl"
    keep_tcl.write_text(KEEP_UNITS_TCL)
    netlist = work / "netlist.v"
    netlist.unlink(missing_ok=True)
    script = work / "yosys.tcl"
    script.write_text(YOSYS_TCL.format(
        libs=" ".join(str(lib) for lib in libs), stdcell_lib=libs[0], top=top, file_list=work / "files.f",
        keep_tcl=keep_tcl, kogge_stone=kogge_stone, constr=work / "abc.constr",
        period_ps=round(CLOCK_PERIOD_NS * 1000), stat=work / "synth_stat.txt", netlist=netlist))
    environment = dict(os.environ, DESIGN_NAME=top)
    log(f"{top}: running Yosys directly, log in {display(work / 'synth.log')}")
    elapsed = run_logged(["yosys", "-c", str(script)], work / "synth.log", environment, timeout, work)
    log(f"{top}: synthesis took {elapsed / 60:.1f} minutes")
    if not netlist.is_file():
        raise CheckError(f"Yosys wrote no netlist {display(netlist)}")
    return netlist


# Netlist and Liberty


def liberty_areas(paths):
    """Return the area of each cell in the Liberty files."""
    areas = {}
    for path in paths:
        text = path.read_text(errors="replace")
        for match in re.finditer(r'\bcell\s*\(\s*"?([\w$]+)"?\s*\)\s*\{(.*?)\barea\s*:\s*([0-9.eE+-]+)', text, re.DOTALL):
            if "cell" not in match.group(2).replace("cell_", ""):
                areas[match.group(1)] = float(match.group(3))
    return areas


def parse_netlist(path):
    """Return {module: [(type, instance, output net)]} from a Yosys Verilog netlist."""
    modules = {}
    current = None
    keywords = {"input", "output", "inout", "wire", "reg", "assign", "endmodule", "module", "supply0", "supply1"}
    statement = ""
    text = re.sub(r"/\*.*?\*/", "", path.read_text(), flags=re.DOTALL)
    text = re.sub(r"\(\*.*?\*\)", "", text, flags=re.DOTALL)
    for line in text.splitlines():
        line = line.strip()
        if not line or line.startswith("//"):
            continue
        statement += " " + line if statement else line
        if not statement.endswith(";") and statement != "endmodule":
            continue
        text, statement = statement, ""
        match = re.match(r"module\s+(\\\S+|\w+)", text)
        if match:
            current = match.group(1).lstrip("\\")
            modules[current] = []
            continue
        if text == "endmodule":
            current = None
            continue
        match = re.match(r"(\\\S+|[\w$]+)\s+(\\\S+|[\w$]+)\s*\(", text)
        if current is not None and match and match.group(1) not in keywords:
            output = re.search(r"\.Q\s*\(\s*\\?(.*?)\s*\)\s*[,)]", text)
            modules[current].append((match.group(1).lstrip("\\"), match.group(2).lstrip("\\"),
                                     output.group(1).replace(" ", "") if output else None))
    if not modules:
        raise CheckError(f"no module found in {display(path)}")
    return modules


def unit_of(path, top_mode):
    """Name the top-level unit of a hierarchical instance or pin path."""
    parts = path.split("/")
    if len(parts) == 1:
        return "(top)"
    if top_mode and parts[0] == "u_engine":
        return parts[1] if len(parts) > 2 else "u_engine (glue)"
    return parts[0]


def unit_statistics(netlist, top, areas, macros, top_mode):
    """Count cells, flops, macros and area per unit, walking the kept hierarchy."""
    modules = parse_netlist(netlist)
    if top not in modules:
        raise CheckError(f"netlist has no module {top}")
    units = {}
    register_names = {}
    unit_instances = {}

    def walk(module, prefix):
        for cell_type, instance, output in modules[module]:
            path = f"{prefix}/{instance}" if prefix else instance
            if output:
                register_names[path] = f"{prefix}/{output}" if prefix else output
            if cell_type in modules:
                unit = unit_of(path + "/cell", top_mode)
                if unit == path.rsplit("/", 1)[-1]:
                    unit_instances[unit] = path
                walk(cell_type, path)
                continue
            if cell_type not in areas:
                raise CheckError(f"cell type {cell_type} of {path} has no Liberty area")
            entry = units.setdefault(unit_of(path, top_mode),
                                     {"cells": 0, "flops": 0, "macros": 0, "cell_area": 0.0, "macro_area": 0.0})
            if cell_type in macros:
                entry["macros"] += 1
                entry["macro_area"] += areas[cell_type]
            else:
                entry["cells"] += 1
                entry["cell_area"] += areas[cell_type]
                if re.match(r"sg13g2_(s?df|dl)", cell_type):
                    entry["flops"] += 1

    walk(top, "")
    return units, register_names, unit_instances


def stat_total_area(stat_path):
    """Read the chip area of the top from the Yosys statistics."""
    text = stat_path.read_text(errors="replace")
    values = re.findall(r"Chip area for (?:top )?module '\\?([^']+)':\s*([0-9.]+)", text)
    if not values:
        values = [(name, area) for name, area in re.findall(r"===\s*(\S+)\s*===.*?Chip area\s*:?\s*([0-9.]+)", text, re.DOTALL)]
    if not values:
        raise CheckError(f"no chip area in {display(stat_path)}")
    return values


# Timing


STA_TCL = """# Static timing before placement, written by syn/synth_timing.py
{read_libs}
read_verilog {netlist}
link_design {top}
read_sdc {sdc}
proc leaf_cells {{ instance }} {{
  set result {{}}
  foreach cell [get_cells -quiet "$instance/*"] {{
    if {{ [get_property $cell is_hierarchical] }} {{
      set result [concat $result [leaf_cells [get_full_name $cell]]]
    }} else {{
      lappend result $cell
    }}
  }}
  return $result
}}
puts "SECTION check_setup"
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops -generated_clocks
puts "SECTION worst_slack"
report_worst_slack -max -digits 3
puts "SECTION tns"
report_tns -digits 3
puts "SECTION failing_endpoints"
report_checks -path_delay max -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1 -format end -digits 3
puts "SECTION design_rules"
report_check_types -max_slew -max_capacitance -max_fanout -violators -digits 3
puts "SECTION paths_json"
report_checks -path_delay max -group_path_count {pool} -endpoint_path_count 1 -format json -digits 3 > {paths_json}
{unit_reports}
puts "SECTION done"
"""


def run_sta(top, work, netlist, unit_instances):
    """Run OpenSTA at the slow corner and return its output."""
    pdk = Path(os.environ.get("PDK_ROOT", "/opt/pdk")) / "ihp-sg13g2" / "libs.ref"
    libs = [pdk / SLOW_STDCELL_LIB] + [pdk / SRAM_LIB_PATTERN.format(macro) for macro in sram_macros()]
    for lib in libs:
        if not lib.is_file():
            raise CheckError(f"Liberty file {lib} is missing")
    unit_reports = []
    for unit, instance in sorted(unit_instances.items()):
        json_path = work / f"unit_{unit}.json"
        unit_reports.append(
            f'set cells [leaf_cells {instance}]\n'
            f'puts "SECTION unit {unit} [llength $cells]"\n'
            f'if {{[llength $cells] > 0}} {{ report_checks -path_delay max -to $cells -group_path_count {UNIT_PATH_COUNT} '
            f'-endpoint_path_count 1 -format json -digits 3 > {json_path} }}')
    script = work / "sta.tcl"
    script.write_text(STA_TCL.format(
        read_libs="\n".join(f"read_liberty {lib}" for lib in libs),
        netlist=netlist, top=top, sdc=SYN_DIR / "constraint.sdc", pool=PATH_POOL,
        paths_json=work / "paths.json", unit_reports="\n".join(unit_reports)))
    log(f"{top}: running OpenSTA at the slow corner, log in {display(work / 'sta.log')}")
    environment = dict(os.environ, NGB_SDC_UNIT="1" if top not in FULL_TOPS else "0")
    run_logged(["sta", "-no_init", "-no_splash", "-exit", str(script)], work / "sta.log", environment, 1800, work)
    return (work / "sta.log").read_text(errors="replace")


def sections(text):
    """Split the OpenSTA log into its marked sections."""
    found = {}
    name = None
    for line in text.splitlines():
        if line.startswith("SECTION "):
            name = line[len("SECTION "):].strip()
            found[name] = []
        elif name is not None:
            found[name].append(line)
    return found


def point_name(pin, register_names):
    """Name a path point by the register it belongs to where the netlist tells."""
    if "/" not in pin:
        return f"port {pin}"
    instance = pin.rsplit("/", 1)[0]
    return register_names.get(instance, pin)


def path_summary(path, top_mode, register_names):
    """Reduce one OpenSTA JSON path to start, end, depth and slack in ns."""
    pins = path.get("source_path", path.get("path"))
    if pins is None:
        raise CheckError(f"path from {path.get('startpoint')} has no pin list")
    start = path["startpoint"]
    end = path["endpoint"]
    start_instance = start.rsplit("/", 1)[0] if "/" in start else None
    instances = []
    for point in pins:
        instance = point.get("instance")
        if instance and instance not in instances:
            instances.append(instance)
    end_instance = end.rsplit("/", 1)[0] if "/" in end else None
    logic = [instance for instance in instances if instance not in (start_instance, end_instance)]
    return {
        "start": point_name(start, register_names), "end": point_name(end, register_names),
        "start_unit": unit_of(start_instance, top_mode) if start_instance else "port",
        "end_unit": unit_of(end_instance, top_mode) if end_instance else "port",
        "depth": len(logic), "slack": float(path["slack"]) * 1e9,
        "internal": "/" in start and "/" in end,
    }


def bus_name(name):
    """Strip bit indices so that the bits of one register count once."""
    return re.sub(r"\[\d+\]", "[]", name)


def read_paths(json_path, top_mode, register_names):
    if not json_path.is_file():
        raise CheckError(f"OpenSTA wrote no path report {display(json_path)}")
    try:
        data = json.loads(json_path.read_text())
    except json.JSONDecodeError as error:
        raise CheckError(f"cannot parse {display(json_path)}: {error}")
    checks = data.get("checks")
    if checks is None:
        raise CheckError(f"{display(json_path)} has no checks list")
    return [path_summary(check, top_mode, register_names) for check in checks]


def sram_macros():
    text = (SYN_DIR / "config.mk").read_text()
    match = re.search(r"NGB_SRAM_MACROS\s*=\s*((?:\\\n|[^\n])*)", text)
    if not match:
        raise CheckError("syn/config.mk names no SRAM macros")
    return match.group(1).replace("\\\n", " ").split()


# Report


def main():
    parser = argparse.ArgumentParser(description="Synthesize for IHP SG13G2 and check setup timing at 64 MHz")
    parser.add_argument("--top", default="ngb_top_mem", help="top module; a unit name runs that unit alone")
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build" / "syn")
    parser.add_argument("--report-only", action="store_true", help="exit 0 after a complete report even if timing is missed")
    parser.add_argument("--flow", choices=("orfs", "yosys"), default="yosys",
                        help="synthesize with the OpenROAD flow scripts or with Yosys directly")
    parser.add_argument("--abc-area", action="store_true", help="map with the flow's ABC area script")
    parser.add_argument("--reuse-netlist", action="store_true", help="skip synthesis and time the last netlist")
    parser.add_argument("--cores", type=int, default=int(os.environ.get("NUM_CORES", "2")))
    parser.add_argument("--timeout", type=float, default=25.0, help="synthesis time limit in minutes")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(EXIT_BROKEN))

    top = args.top
    top_mode = top in FULL_TOPS
    work = args.build_dir.resolve() / top
    work.mkdir(parents=True, exist_ok=True)
    report_path = work / "report.txt"
    report_path.unlink(missing_ok=True)
    try:
        lines = run_check(args, top, top_mode, work)
    except CheckError as error:
        log(f"{top}: FAIL, {error}")
        return EXIT_BROKEN
    report_path.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    log(f"{top}: report in {display(report_path)}")
    met = lines[-1].endswith("MET")
    if args.report_only:
        return EXIT_MET
    return EXIT_MET if met else EXIT_MISSED


def run_check(args, top, top_mode, work):
    pdk = Path(os.environ.get("PDK_ROOT", "/opt/pdk")) / "ihp-sg13g2" / "libs.ref"
    if args.reuse_netlist:
        netlist = work / "netlist.v"
        if not netlist.is_file():
            raise CheckError(f"--reuse-netlist given but {display(netlist)} does not exist")
        log(f"{top}: reusing {display(netlist)}")
    else:
        make_file_list(top, work)
        if args.flow == "orfs":
            netlist = synthesize(top, work, not top_mode, args.cores, args.timeout * 60, args.abc_area)
        else:
            netlist = synthesize_yosys(top, work, not top_mode, args.timeout * 60)

    # Count cells and area per unit
    macros = set(sram_macros())
    areas = liberty_areas([pdk / SLOW_STDCELL_LIB] + [pdk / SRAM_LIB_PATTERN.format(m) for m in macros])
    units, register_names, unit_instances = unit_statistics(netlist, top, areas, macros, top_mode)
    total_area = sum(u["cell_area"] + u["macro_area"] for u in units.values())
    stat_areas = stat_total_area(work / "synth_stat.txt")
    stat_top = [float(area) for name, area in stat_areas if name == top]
    if not stat_top:
        raise CheckError(f"synth_stat.txt has no chip area for {top}")
    if abs(stat_top[-1] - total_area) > AREA_TOLERANCE * max(total_area, 1.0):
        raise CheckError(f"netlist area {total_area:.0f} um2 disagrees with the Yosys chip area {stat_top[-1]:.0f} um2")
    unit_names = sorted(name for name in units if name in unit_instances)

    # Run timing and check every section
    text = run_sta(top, work, netlist, {unit: unit_instances[unit] for unit in unit_names})
    found = sections(text)
    for name in ["check_setup", "worst_slack", "tns", "failing_endpoints", "design_rules", "paths_json", "done"]:
        if name not in found:
            raise CheckError(f"OpenSTA log lacks section {name}, see {display(work / 'sta.log')}")
    errors = [line for line in text.splitlines() if re.match(r"(Error|\[ERROR)", line)]
    if errors:
        raise CheckError("OpenSTA reported errors:\n    " + "\n    ".join(errors[:10]))
    match = re.search(r"worst slack\s+(?:max\s+)?(-?[0-9.]+)", "\n".join(found["worst_slack"]))
    if not match:
        raise CheckError("cannot parse the worst slack")
    worst_slack = float(match.group(1))
    match = re.search(r"tns\s+(?:max\s+)?(-?[0-9.]+)", "\n".join(found["tns"]))
    if not match:
        raise CheckError("cannot parse the total negative slack")
    total_negative = float(match.group(1))
    setup_text = "\n".join(found["check_setup"])
    if re.search(r"unclocked|no clock|combinational loop|multiple clocks", setup_text, re.IGNORECASE):
        raise CheckError(f"OpenSTA setup check found a problem, see {display(work / 'sta.log')}:\n    "
                         + "\n    ".join(found["check_setup"][:10]))
    unconstrained = re.search(r"(\d+)\s+unconstrained endpoints?", setup_text)
    unconstrained_count = int(unconstrained.group(1)) if unconstrained else 0
    unconstrained_names = [line.strip() for line in found["check_setup"] if line.startswith(" ")]
    if unconstrained_count != len(unconstrained_names):
        raise CheckError(f"cannot parse the unconstrained endpoints, see {display(work / 'sta.log')}")

    # Count design rule violators, expected before buffering
    rules = {"max slew": 0, "max capacitance": 0, "max fanout": 0}
    rule = None
    for line in found["design_rules"]:
        heading = line.strip().lower()
        if heading in rules:
            rule = heading
        elif "VIOLATED" in line:
            if rule is None:
                raise CheckError(f"cannot parse design rule line: {line.strip()}")
            rules[rule] += 1

    # Count failing endpoints per unit
    failing = {}
    for line in found["failing_endpoints"]:
        match = re.match(r"(\S+)\s+(?:\(\S+\)\s+)?-?[0-9.]+\s+-?[0-9.]+\s+(-?[0-9.]+)", line)
        if match:
            if float(match.group(2)) >= 0:
                raise CheckError(f"endpoint with positive slack in the failing list: {line.strip()}")
            endpoint = match.group(1).rsplit("/", 1)[0] if "/" in match.group(1) else match.group(1)
            unit = unit_of(endpoint, top_mode) if "/" in match.group(1) else "port"
            failing[unit] = failing.get(unit, 0) + 1
        elif line.strip() and not re.match(r"(max_delay|Endpoint|Required|-+$|No paths)", line.strip()):
            raise CheckError(f"cannot parse failing endpoint line: {line.strip()}")
    failing_total = sum(failing.values())
    if worst_slack < 0 and failing_total == 0:
        raise CheckError("worst slack is negative but no failing endpoint was parsed")

    # Collect the worst paths, one per start and end register
    paths = read_paths(work / "paths.json", top_mode, register_names)
    if not paths:
        raise CheckError("OpenSTA reported no timed path")
    # The JSON report carries four significant digits
    if abs(paths[0]["slack"] - worst_slack) > max(0.002, 0.001 * abs(worst_slack)):
        raise CheckError(f"worst path slack {paths[0]['slack']} disagrees with worst slack {worst_slack}")
    unit_paths = {}
    for unit in unit_names:
        if f"unit {unit}" not in " ".join(found):
            raise CheckError(f"OpenSTA log lacks the section for unit {unit}")
        json_path = work / f"unit_{unit}.json"
        unit_paths[unit] = read_paths(json_path, top_mode, register_names) if json_path.is_file() else []
    distinct = []
    seen = set()
    pool = paths + [path for unit in unit_names for path in unit_paths[unit]]
    for path in sorted(pool, key=lambda path: path["slack"]):
        key = (bus_name(path["start"]), bus_name(path["end"]))
        if key not in seen:
            seen.add(key)
            distinct.append(path)
    internal = [path for path in distinct if path["internal"]]

    # Write the report
    lines = []
    lines.append(f"Setup timing of {top} at {1000 / CLOCK_PERIOD_NS:.0f} MHz (period {CLOCK_PERIOD_NS} ns), slow corner "
                 "1.08 V 125 C, before placement")
    lines.append("Ideal clocks, no wire load, reset paths untimed, "
                 + ("clock only on ports" if not top_mode else "port delays 30% of the period"))
    lines.append("")
    lines.append("== Cells and area per unit ==")
    header = f"{'unit':<18} {'cells':>8} {'flops':>7} {'cell um2':>11} {'macros':>6} {'macro um2':>11}"
    lines.append(header)
    for name in sorted(units, key=lambda n: -(units[n]["cell_area"] + units[n]["macro_area"])):
        u = units[name]
        lines.append(f"{name:<18} {u['cells']:>8} {u['flops']:>7} {u['cell_area']:>11.0f} {u['macros']:>6} {u['macro_area']:>11.0f}")
    totals = {key: sum(u[key] for u in units.values()) for key in ("cells", "flops", "cell_area", "macros", "macro_area")}
    lines.append(f"{'total':<18} {totals['cells']:>8} {totals['flops']:>7} {totals['cell_area']:>11.0f} "
                 f"{totals['macros']:>6} {totals['macro_area']:>11.0f}")
    lines.append("")
    lines.append("== Worst slack per unit (paths ending in the unit) ==")
    lines.append(f"{'unit':<18} {'slack ns':>9} {'failing':>8} {'depth':>6}  worst path")
    for unit in unit_names:
        worst = unit_paths[unit][0] if unit_paths[unit] else None
        if worst:
            lines.append(f"{unit:<18} {worst['slack']:>9.3f} {failing.get(unit, 0):>8} {worst['depth']:>6}  "
                         f"{worst['start']} -> {worst['end']}")
        else:
            lines.append(f"{unit:<18} {'-':>9} {failing.get(unit, 0):>8} {'-':>6}  no timed endpoint")
    for unit in sorted(set(failing) - set(unit_names)):
        lines.append(f"{unit:<18} {'':>9} {failing[unit]:>8}")
    lines.append("")
    lines.append(f"== {WORST_PATH_COUNT} worst paths, one per start and end register or port bus ==")
    for number, path in enumerate(distinct[:WORST_PATH_COUNT], 1):
        lines.append(f"{number:>2}. slack {path['slack']:>8.3f} ns  depth {path['depth']:>3}  "
                     f"{path['start_unit']} -> {path['end_unit']}")
        lines.append(f"    from {path['start']}")
        lines.append(f"    to   {path['end']}")
    lines.append("")
    lines.append(f"== {WORST_PATH_COUNT} worst paths between registers or macros, one per start and end register ==")
    for number, path in enumerate(internal[:WORST_PATH_COUNT], 1):
        lines.append(f"{number:>2}. slack {path['slack']:>8.3f} ns  depth {path['depth']:>3}  "
                     f"{path['start_unit']} -> {path['end_unit']}")
        lines.append(f"    from {path['start']}")
        lines.append(f"    to   {path['end']}")
    if not internal:
        lines.append(f"none among the {PATH_POOL} worst endpoints")
    lines.append("")
    lines.append("== Summary ==")
    lines.append(f"failing endpoints: {failing_total}, total negative slack {total_negative:.3f} ns")
    lines.append("unbuffered design rule violators: " + ", ".join(f"{name} {count}" for name, count in rules.items()))
    lines.append(f"unconstrained endpoints: {unconstrained_count}"
                 + (f" ({', '.join(unconstrained_names[:8])}{', ...' if unconstrained_count > 8 else ''})"
                    if unconstrained_names else ""))
    lines.append(f"worst setup slack: {worst_slack:.3f} ns at period {CLOCK_PERIOD_NS} ns: "
                 + ("MET" if worst_slack >= 0 else "MISSED"))
    return lines


if __name__ == "__main__":
    sys.exit(main())
