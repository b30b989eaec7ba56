"""Prints the sign-off figures of a finished layout run of the OpenROAD flow (twig_seq or lin_solve,
the design named in DESIGN_CONFIG) and exits 1 when a report or figure is missing or unparsed, or a
figure misses its target: setup and hold slack >= 0 at every corner, I/O setup and hold >= 0
without the clock tree's credit, no router DRC violation, no unrouted net (python3 stdlib only).
For twig_seq it also prints the response-accept path: the worst y_data path into the walker and the
worst y_data path overall. Usage: python3 syn/pnr_report.py DESIGN_CONFIG WORK_HOME (FLOW_HOME from
the environment)."""

import json
import os
import re
import subprocess
import sys
from pathlib import Path

# Per-corner timing from the final database with the flow's own libraries, constraints and
# extracted parasitics: the worst setup and hold paths, overall, from the inputs and to the
# outputs; the clock tree's insertion range per corner (report_clock_latency), held against the
# smallest and largest arrival over every register clock pin, which the pins' own properties give
# for both corners together only; for twig_seq the worst y_data path into each unit it reaches;
# unrouted nets. Path slacks are in seconds, clock arrivals in ns.
STA_TCL = r"""
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [get_clocks clk]
proc worst {args} {
  set path [lindex [find_timing_paths {*}$args -sort_by_slack] 0]
  if {$path == ""} {
    error "no timing path for $args"
  }
  return "[$path slack] [get_full_name [$path pin]]"
}
set clock_pins [all_registers -clock_pins]
set tree_min ""
set tree_max ""
foreach pin $clock_pins {
  set early [get_property $pin arrival_min_rise]
  set late [get_property $pin arrival_max_rise]
  if {![string is double -strict $early] || ![string is double -strict $late]} {
    error "no clock arrival at [get_full_name $pin]"
  }
  if {$tree_min == "" || $early < $tree_min} {
    set tree_min $early
  }
  if {$tree_max == "" || $late > $tree_max} {
    set tree_max $late
  }
}
puts "PNR_REPORT clock_pins [llength $clock_pins] $tree_min $tree_max"
set accept_ports {}
if {$::env(DESIGN_NAME) == "twig_seq"} {
  set accept_ports [get_ports {y_data[*]}]
}
foreach corner $::env(CORNERS) {
  # The body runs in the helper's own scope: substitute the corner here.
  with_output_to_variable latency "report_clock_latency -clocks clk -scenes $corner -digits 6"
  if {![regexp {rise -> rise\n.*?\n *(\S+) +(\S+) latency\n} $latency -> tree_min tree_max]} {
    error "report_clock_latency at $corner unparsed: $latency"
  }
  puts "PNR_REPORT insertion $corner $tree_min $tree_max"
  foreach {kind delay} {setup max hold min} {
    puts "PNR_REPORT path $kind worst $corner [worst -path_delay $delay -scenes $corner]"
    puts "PNR_REPORT path $kind inputs $corner [worst -path_delay $delay -scenes $corner \
      -from [all_inputs -no_clocks]]"
    puts "PNR_REPORT path $kind outputs $corner [worst -path_delay $delay -scenes $corner \
      -to [all_outputs]]"
    if {[llength $accept_ports] == 0} {
      continue
    }
    # The worst y_data path to each unit (the first part of the endpoint's flattened name).
    set cap 100000
    set paths [find_timing_paths -path_delay $delay -scenes $corner -from $accept_ports \
      -group_path_count $cap -sort_by_slack]
    if {[llength $paths] >= $cap} {
      error "more than $cap y_data endpoints"
    }
    set worst_of {}
    set count_of {}
    foreach path $paths {
      set endpoint [get_full_name [$path pin]]
      if {![regexp {^([^./]+)\.} $endpoint -> unit]} {
        set unit unnamed
      }
      if {![dict exists $worst_of $unit]} {
        dict set worst_of $unit "[$path slack] $endpoint"
      }
      dict incr count_of $unit
    }
    dict for {unit figure} $worst_of {
      puts "PNR_REPORT accept $kind $unit $corner $figure [dict get $count_of $unit]"
    }
  }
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

NS = 1e9  # OpenSTA gives path slacks in seconds
CORNERS = ("slow", "fast")  # syn/config.mk; both must meet setup and hold
RUN_SDC = "6_final.sdc"  # the constraints load_design reads
ARRIVAL_ROUNDING = 1e-3  # ns: report_clock_latency against the pins' own arrivals

# The response-accept cone, from the RTL. y_data enters only the walker (twig_seq.sv). There the
# 2^Y_W-to-1 select of the registered candidates and the state decision load the walker's own
# registers and leave it combinationally by two strobes of the same cycle: the VERDICT interrupt
# event (evt.verdict_fail, into irq_ctl's status and irq registers) and the BANK_ERROR of the
# selected slot's parity (bank.bank_err, which clears the bank's validated flag in tree_bank, and
# ctl.bank_err_evt, which sets STATUS's BE bit in cmd_rx and, through cmd_rx's bank_error event,
# irq_ctl's BANK_ERROR bit). trace_buf takes each step and verdict from walker registers, one cycle
# later, so it is outside the cone; so are the other units.
ACCEPT_CONE = ("u_walker", "u_irq_ctl", "u_cmd_rx", "u_tree_bank")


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


def read_sta(lines):
    """The STA run's figures by kind: path slacks in ns, clock arrivals in ns."""
    figures = {}
    for fields in lines:
        if fields[0] == "clock_pins" and len(fields) == 4:
            figures["clock_pins"] = (int(fields[1]), float(fields[2]), float(fields[3]))
        elif fields[0] == "insertion" and len(fields) == 4:
            figures[("insertion", fields[1])] = (float(fields[2]), float(fields[3]))
        elif fields[0] == "path" and len(fields) == 6:
            figures[tuple(fields[1:4])] = (float(fields[4]) * NS, fields[5])
        elif fields[0] == "accept" and len(fields) == 7:
            units = figures.setdefault(("accept", fields[1], fields[3]), {})
            units[fields[2]] = (float(fields[4]) * NS, fields[5], int(fields[6]))
        elif fields[0] == "unrouted" and len(fields) == 3:
            figures["unrouted"] = (int(fields[1]), fields[2])
        elif fields != ["done"]:
            raise ReportError(f"STA line unparsed: {fields}")
    return figures


def figure(figures, key):
    if key not in figures:
        raise ReportError(f"STA gave no {' '.join(key) if isinstance(key, tuple) else key} figure")
    return figures[key]


def sdc_path(design_config):
    config = Path(design_config).read_text()
    sdc = re.search(r"^export SDC_FILE\s*=\s*\$\(REPO_ROOT\)/(\S+)", config, re.M)
    if not sdc:
        raise ReportError(f"{design_config}: no SDC_FILE under REPO_ROOT")
    root = Path(design_config).resolve().parent
    while not (root / sdc.group(1)).is_file() and root != root.parent:
        root = root.parent
    if not (root / sdc.group(1)).is_file():
        raise ReportError(f"{sdc.group(1)} missing")
    return root / sdc.group(1)


def vclk_latency(design_config, results):
    """The virtual I/O clock's early and late source latency (clk_insertion_early, clk_insertion),
    which the run's own constraints must carry."""
    sdc = sdc_path(design_config)
    run_sdc = results / RUN_SDC
    if not run_sdc.is_file():
        raise ReportError(f"{run_sdc} missing")
    latency = []
    for name, edge in (("clk_insertion_early", "early"), ("clk_insertion", "late")):
        found = re.search(rf"^set {name}\s+([0-9.]+)\s*$", sdc.read_text(), re.M)
        if not found:
            raise ReportError(f"{sdc.name}: no {name}")
        in_run = re.search(rf"^set_clock_latency -source -{edge} ([0-9.]+) \[get_clocks {{vclk}}\]",
                           run_sdc.read_text(), re.M)
        if not in_run or abs(float(in_run.group(1)) - float(found.group(1))) > 1e-4:
            raise ReportError(f"{run_sdc.name}: vclk's {edge} source latency is not {sdc.name}'s"
                              f" {name} of {found.group(1)} ns")
        latency.append(float(found.group(1)))
    return latency


def tree_credit(kind, side, tree, latency):
    """What an I/O path can gain from the on-chip tree against the virtual clock's window: inputs
    launch at the late figure for setup and the early one for hold, outputs are captured at the
    early figure for setup and the late one for hold, registers see the tree's own arrival."""
    (tree_min, tree_max), (early, late) = tree, latency
    if (kind, side) in (("setup", "inputs"), ("hold", "outputs")):
        return max(0.0, tree_max - late)
    return max(0.0, early - tree_min)


def design_name(design_config):
    found = re.search(r"^export DESIGN_NAME\s*=\s*(\S+)", Path(design_config).read_text(), re.M)
    if not found:
        raise ReportError(f"{design_config}: no DESIGN_NAME")
    return found.group(1)


def accept_report(figures, kind, corner, shown):
    """The worst y_data path into the walker and the worst y_data path overall, the units y_data
    reaches (each distinct list once) and a note for a unit outside the response-accept cone."""
    units = figure(figures, ("accept", kind, corner))
    if "u_walker" not in units:
        raise ReportError(f"no y_data {kind} path into the walker at {corner}")
    overall = min(units, key=lambda unit: units[unit][0])
    misses = []
    for label, unit in (("y_data -> walker", "u_walker"), ("y_data, worst", overall)):
        slack, endpoint, _ = units[unit]
        print(f"{kind:5} {corner:4} {label:16} {slack:+8.3f} ns  at {endpoint}")
        if slack < 0:
            misses.append(f"{label} {kind} {corner}")
    reached = ", ".join(f"{unit} {units[unit][2]}" for unit in sorted(units))
    if reached not in shown:
        shown.add(reached)
        print(f"y_data endpoints by unit   {reached}")
    for unit in sorted(set(units) - set(ACCEPT_CONE)):
        if unit not in shown:
            shown.add(unit)
            name = "registers of no named unit" if unit == "unnamed" else unit
            print(f"note: y_data paths end in {name} (worst {kind} {corner}"
                  f" {units[unit][0]:+.3f} ns at {units[unit][1]}), outside the response-accept"
                  " cone the RTL gives: " + ", ".join(ACCEPT_CONE))
    return misses


def timing(design_config, base, design):
    """Prints the STA figures and returns the missed targets."""
    results, objects = (base / kind / "sky130hd" / design / "base" for kind in ("results", "objects"))
    latency = vclk_latency(design_config, results)
    figures = read_sta(run_sta(design_config, str(base), objects))
    misses = []
    unrouted, routed_flag = figure(figures, "unrouted")
    print(f"unrouted nets              {unrouted} (design_is_routed {routed_flag})")
    if unrouted or routed_flag != "1":
        misses.append("unrouted")
    pins, pins_min, pins_max = figure(figures, "clock_pins")
    trees = {corner: figure(figures, ("insertion", corner)) for corner in CORNERS}
    if (pins == 0 or abs(min(tree[0] for tree in trees.values()) - pins_min) > ARRIVAL_ROUNDING
            or abs(max(tree[1] for tree in trees.values()) - pins_max) > ARRIVAL_ROUNDING):
        raise ReportError(f"report_clock_latency's range does not match the {pins} register clock"
                          f" pins' arrivals, {pins_min} to {pins_max} ns")
    print(f"virtual I/O clock          source latency early {latency[0]:.3f} ns, late"
          f" {latency[1]:.3f} ns")
    shown = set()  # unit lists and notes already printed
    for corner in CORNERS:
        print(f"clock tree {corner:4}            {trees[corner][0]:.3f} to {trees[corner][1]:.3f} ns"
              f" at the {pins} register clock pins")
        for kind in ("setup", "hold"):
            slack, endpoint = figure(figures, (kind, "worst", corner))
            print(f"{kind:5} {corner:4} {'worst':16} {slack:+8.3f} ns  at {endpoint}")
            if slack < 0:
                misses.append(f"{kind} {corner}")
            # The gaining side must meet timing without that credit.
            for side, label in (("inputs", "from inputs"), ("outputs", "to outputs")):
                slack, endpoint = figure(figures, (kind, side, corner))
                credit = tree_credit(kind, side, trees[corner], latency)
                print(f"{kind:5} {corner:4} {label:16} {slack:+8.3f} ns  at {endpoint}"
                      f" ({slack - credit:+.3f} ns without {credit:.3f} ns of tree credit)")
                if slack - credit < 0:
                    misses.append(f"{kind} {corner} {label}")
            if design == "twig_seq":
                misses += accept_report(figures, kind, corner, shown)
    return misses


def main(design_config, work_home):
    if "FLOW_HOME" not in os.environ:
        raise ReportError("FLOW_HOME is not set")
    base = Path(work_home)
    design = design_name(design_config)
    logs, reports = (base / kind / "sky130hd" / design / "base" for kind in ("logs", "reports"))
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
    misses = ([] if drc_errors == 0 else ["DRC"]) + timing(design_config, base, design)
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
