"""Prints the sign-off figures of a finished layout run of the OpenROAD flow (twig_seq or lin_solve,
the design named in DESIGN_CONFIG) and exits 1 when a report or figure is missing or unparsed, or a
figure misses its target: setup and hold slack >= 0 at every corner, no router DRC violation, no
unrouted net (python3 stdlib only). For twig_seq it also prints the response-accept path.
Usage: python3 syn/pnr_report.py DESIGN_CONFIG WORK_HOME (FLOW_HOME from the environment)."""

import json
import os
import re
import subprocess
import sys
from pathlib import Path

# Per-corner timing, for twig_seq the response-accept path (y_data into the walker's registers,
# the path the architecture names as the block's critical one), the clock tree's insertion delay
# (the constraints assume it for the virtual I/O clock) and unrouted nets, from the final database
# with the flow's own libraries, constraints and extracted parasitics.
STA_TCL = r"""
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [get_clocks clk]
set accept_ports {}
if {$::env(DESIGN_NAME) == "twig_seq"} {
  set accept_ports [get_ports {y_data[*]}]
}
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set worst [lindex [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack] 0]
    puts "PNR_REPORT $kind $corner [$worst slack] [get_full_name [$worst pin]]"
    if {[llength $accept_ports] > 0} {
      set accept [lindex [find_timing_paths -path_delay $delay -scenes $corner \
        -from $accept_ports] 0]
      puts "PNR_REPORT accept_$kind $corner [$accept slack] [get_full_name [$accept pin]]"
    }
  }
  set worst [lindex [find_timing_paths -path_delay max -scenes $corner -sort_by_slack] 0]
  puts "PNR_REPORT insertion $corner [$worst target_clk_delay] [get_full_name [$worst pin]]"
  set inputs [lindex [find_timing_paths -path_delay max -scenes $corner \
    -from [all_inputs -no_clocks] -sort_by_slack] 0]
  puts "PNR_REPORT input_setup $corner [$inputs slack] [get_full_name [$inputs pin]]"
  set outputs [lindex [find_timing_paths -path_delay max -scenes $corner \
    -to [all_outputs] -sort_by_slack] 0]
  puts "PNR_REPORT output_setup $corner [$outputs slack] [get_full_name [$outputs pin]]"
}
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [lsearch {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts "PNR_REPORT unrouted $unrouted [design_is_routed]"
puts "PNR_REPORT done"
"""

NS = 1e9  # OpenSTA reports seconds
CORNERS = ("slow", "fast")  # syn/config.mk; both must meet setup and hold


class ReportError(Exception):
    pass


def metric(metrics, name):
    if name not in metrics:
        raise ReportError(f"metric {name} missing")
    return metrics[name]


def read_json(path):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as exc:
        raise ReportError(f"{path} unparsed: {exc}") from exc


def run_sta(design_config, work_home, objects):
    script = objects / "pnr_report_sta.tcl"
    script.write_text(STA_TCL)
    command = ["make", "-s", "-f", f"{os.environ['FLOW_HOME']}/Makefile",
               f"DESIGN_CONFIG={design_config}", f"WORK_HOME={work_home}", "run",
               f"RUN_SCRIPT={script}", "RUN_LOG_NAME_STEM=pnr_report_sta"]
    env = dict(os.environ, TMPDIR="/tmp")
    done = subprocess.run(command, capture_output=True, text=True, timeout=1800, env=env)
    lines = [line.split()[1:] for line in done.stdout.splitlines() if line.startswith("PNR_REPORT ")]
    if done.returncode != 0 or ["done"] not in lines:
        raise ReportError(f"STA run failed (exit {done.returncode}): {done.stdout[-2000:]}"
                          f"{done.stderr[-2000:]}")
    return lines


def assumed_insertion(design_config):
    """The clock-tree insertion delay the constraints give the virtual I/O clock."""
    config = Path(design_config).read_text()
    sdc = re.search(r"^export SDC_FILE\s*=\s*\$\(REPO_ROOT\)/(\S+)", config, re.M)
    if not sdc:
        raise ReportError(f"{design_config}: no SDC_FILE under REPO_ROOT")
    sdc_path = Path(design_config).resolve().parent
    while not (sdc_path / sdc.group(1)).is_file() and sdc_path != sdc_path.parent:
        sdc_path = sdc_path.parent
    found = re.search(r"^set clk_insertion\s+([0-9.]+)", (sdc_path / sdc.group(1)).read_text(), re.M)
    if not found:
        raise ReportError(f"{sdc.group(1)}: no clk_insertion")
    return float(found.group(1))


def design_name(design_config):
    found = re.search(r"^export DESIGN_NAME\s*=\s*(\S+)", Path(design_config).read_text(), re.M)
    if not found:
        raise ReportError(f"{design_config}: no DESIGN_NAME")
    return found.group(1)


def main(design_config, work_home):
    if "FLOW_HOME" not in os.environ:
        raise ReportError("FLOW_HOME is not set")
    base = Path(work_home)
    design = design_name(design_config)
    logs, reports, objects = (base / kind / "sky130hd" / design / "base"
                              for kind in ("logs", "reports", "objects"))
    final = read_json(logs / "6_report.json")
    route = read_json(logs / "5_2_route.json")
    synth_stat = reports / "synth_stat.txt"
    if not synth_stat.is_file():
        raise ReportError(f"{synth_stat} missing")
    synth_cells = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", synth_stat.read_text(), re.M)
    if not synth_cells:
        raise ReportError(f"{synth_stat}: no cell count")
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        raise ReportError(f"{drc_report} missing")
    drc_listed = len(re.findall(r"^\s*violation type:", drc_report.read_text(), re.M))
    drc_errors = int(metric(route, "detailedroute__route__drc_errors"))
    if drc_listed != drc_errors:
        raise ReportError(f"{drc_report} lists {drc_listed} violations, the metric {drc_errors}")

    print(f"cells after synthesis      {synth_cells.group(1)}")
    print(f"cells (final, standard)    {metric(final, 'finish__design__instance__count__stdcell')}")
    print(f"cell area (final)          {metric(final, 'finish__design__instance__area__stdcell'):.0f}"
          " um^2")
    print(f"utilisation                {100 * metric(final, 'finish__design__instance__utilization'):.1f} %")
    print(f"router DRC violations      {drc_errors}")
    # Electrical design-rule checks of the timing run: shown, not a sign-off target here.
    print("max slew / cap / fanout    " + " / ".join(
        str(metric(final, f"finish__timing__drv__max_{kind}")) for kind in ("slew", "cap", "fanout"))
        + " violating pins")
    misses = [] if drc_errors == 0 else ["DRC"]

    figures = {}
    for fields in run_sta(design_config, str(base), objects):
        if fields[0] == "unrouted" and len(fields) == 3:
            figures["unrouted"] = (int(fields[1]), fields[2])
        elif len(fields) == 4:
            figures[(fields[0], fields[1])] = (float(fields[2]) * NS, fields[3])
        elif fields != ["done"]:
            raise ReportError(f"STA line unparsed: {fields}")
    if "unrouted" not in figures:
        raise ReportError("STA gave no unrouted count")
    unrouted, routed_flag = figures["unrouted"]
    print(f"unrouted nets              {unrouted} (design_is_routed {routed_flag})")
    if unrouted or routed_flag != "1":
        misses.append("unrouted")
    accept = design == "twig_seq"
    assumed = assumed_insertion(design_config)
    for corner in CORNERS:
        for name in ("insertion", "input_setup", "output_setup"):
            if (name, corner) not in figures:
                raise ReportError(f"STA gave no {name} figure at {corner}")
        arrival = figures[("insertion", corner)][0]
        print(f"clock arrival {corner:4}         {arrival:8.3f} ns at the worst setup endpoint"
              f" (the virtual I/O clock carries {assumed:.3f} ns)")
        # Where the real tree is shorter than the virtual clock's latency, paths to outputs gain
        # the difference; where it is longer, paths from inputs do. The gaining side must meet
        # timing without that credit.
        for name, label, credit in (("input_setup", "from inputs", max(0.0, arrival - assumed)),
                                    ("output_setup", "to outputs", max(0.0, assumed - arrival))):
            slack, endpoint = figures[(name, corner)]
            print(f"setup {corner:4} {label:16} {slack:+8.3f} ns  at {endpoint}"
                  f" ({slack - credit:+.3f} ns without {credit:.3f} ns of tree credit)")
            if slack - credit < 0:
                misses.append(f"{label} {corner}")
        for kind in ("setup", "hold"):
            paths = [(kind, "worst")]
            if accept:
                paths.append((f"accept_{kind}", "y_data -> walker"))
            for path, label in paths:
                if (path, corner) not in figures:
                    raise ReportError(f"STA gave no {path} slack at {corner}")
                slack, endpoint = figures[(path, corner)]
                print(f"{kind:5} {corner:4} {label:16} {slack:+8.3f} ns  at {endpoint}")
                if slack < 0:
                    misses.append(f"{kind} {corner}")
            if accept and not figures[(f"accept_{kind}", corner)][1].startswith("u_walker."):
                raise ReportError("the y_data path does not end in the walker")
    if misses:
        print("pnr_report: FAIL, missed: " + ", ".join(misses))
        return 1
    print("pnr_report: PASS")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        print(__doc__)
        sys.exit(1)
    try:
        sys.exit(main(sys.argv[1], sys.argv[2]))
    except (ReportError, OSError, subprocess.SubprocessError, ValueError) as exc:
        print(f"pnr_report: FAIL, cannot read the run: {exc}")
        sys.exit(1)
