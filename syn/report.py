#!/usr/bin/env python3
# ============================================================================
# report.py : synthesis and layout figures from the flow reports
# ============================================================================
import json
import re
import sys
from pathlib import Path

USAGE = "usage: report.py script STAGE | report.py summary STAGE WORK_HOME NAME"
PLATFORM = "asap7"
CORNERS = ("WC", "BC")
PATH_COUNT = 20000
GROUP_COUNT = 10
SDC_FILES = {"synth": "1_synth.sdc", "finish": "6_final.sdc"}

# ----------------------------------------------------------------------------
# Corner report script
# ----------------------------------------------------------------------------
# Before placement the reset nets are still unbuffered, so their slew is
# meaningless and paths from the reset sources are left out of the synth
# figures. Placement buffers them and the finish figures time them in full.
SYNTH_SCRIPT = """\
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set reset_sources [concat [get_ports -quiet {rst rst_n}] \\
  [get_cells -quiet -hierarchical *reset_sync*] \\
  [get_cells -quiet -hierarchical *reset_copy*]]
if {[llength $reset_sources] > 0} {
  set_false_path -from $reset_sources
}
"""

FINISH_SCRIPT = """\
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {![$net isSpecial] && $pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set routing_file $::env(REPORTS_DIR)/finish_routing.rpt
set out [open $routing_file w]
puts $out "unrouted nets $unrouted"
close $out
"""

REPORT_SCRIPT = """\
set report_file $::env(REPORTS_DIR)/{stage}_corners.rpt
set out [open $report_file w]
foreach corner {{{corners}}} {{
  foreach {{check min_max}} {{setup max hold min}} {{
    set slack [sta::format_time [sta::worst_slack_scene $corner $min_max] 1]
    puts $out "corner $corner $check $slack"
  }}
}}
close $out
set ports_file $::env(REPORTS_DIR)/{stage}_ports.rpt
set out [open $ports_file w]
foreach port [get_ports *] {{
  puts $out "port [get_full_name $port] [get_property $port direction]"
}}
foreach clock [all_clocks] {{
  foreach source [get_property $clock sources] {{
    puts $out "clock [get_full_name $source]"
  }}
}}
close $out
foreach corner {{{corners}}} {{
  report_checks -path_delay max -scenes $corner -fields {{slew cap fanout}} \\
    -digits 1 >> $report_file
  report_checks -path_delay min -scenes $corner -digits 1 >> $report_file
}}
report_checks -path_delay max -scenes {{{setup_corner}}} -group_path_count {path_count} \\
  -endpoint_path_count 1 -format summary -digits 1 > $::env(REPORTS_DIR)/{stage}_paths.rpt
"""


def corner_script(stage):
    head = {"synth": SYNTH_SCRIPT, "finish": FINISH_SCRIPT}[stage]
    return head + REPORT_SCRIPT.format(
        stage=stage, corners=" ".join(CORNERS), setup_corner=CORNERS[0], path_count=PATH_COUNT
    )


# ----------------------------------------------------------------------------
# Readers
# ----------------------------------------------------------------------------
class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text(errors="replace")


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: not JSON ({error})") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


def synth_stat(path):
    """Cell count, area and macros of the whole design.

    A hierarchical run lists each kept module and then the totals under
    "design hierarchy", so only that last section is read.
    """
    text = read_text(path)
    text = text.split("=== design hierarchy ===")[-1]
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", text, re.MULTILINE)
    area = re.search(r"Chip area for (?:module|top module) '\\?\S+': ([\d.]+)", text)
    if not cells or not area:
        raise ReportError(f"{path}: no cell count or chip area")
    macros = {}
    pattern = r"^\s*(\d+)\s+\S+\s+(fake(?:ram7|regfile)_\w+)\s*$"
    for count, macro in re.findall(pattern, text, re.MULTILINE):
        macros[macro] = int(count)
    return int(cells.group(1)), float(area.group(1)), macros


def corner_slacks(path):
    text = read_text(path)
    slacks = {}
    for corner, check, value in re.findall(r"^corner (\S+) (setup|hold) (\S+)$", text, re.MULTILINE):
        try:
            slacks[(corner, check)] = float(value)
        except ValueError as error:
            raise ReportError(f"{path}: slack '{value}' of {corner} {check} unreadable") from error
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                raise ReportError(f"{path}: no {check} slack at {corner}")
    return slacks


def worst_paths(path):
    """Start point, end point and slack of each path in the corner report."""
    text = read_text(path)
    paths = []
    for block in re.split(r"(?=^Startpoint: )", text, flags=re.MULTILINE)[1:]:
        start = re.search(r"^Startpoint: (\S+)", block, re.MULTILINE)
        end = re.search(r"^Endpoint: (\S+)", block, re.MULTILINE)
        kind = re.search(r"^Path Type: (\S+)", block, re.MULTILINE)
        corner = re.search(r"^Corner: (\S+)", block, re.MULTILINE)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", block, re.MULTILINE)
        if not (start and end and kind and slack):
            raise ReportError(f"{path}: path report without start, end or slack")
        paths.append(
            (
                corner.group(1) if corner else "?",
                kind.group(1),
                start.group(1),
                end.group(1),
                float(slack.group(1)),
            )
        )
    if len(paths) != 2 * len(CORNERS):
        raise ReportError(f"{path}: {len(paths)} path reports, expected {2 * len(CORNERS)}")
    return paths


def port_delays(ports_path, sdc_path):
    """Data inputs and outputs, each with a minimum and a maximum delay.

    The port list comes from the timer and the delays from the SDC that the
    flow wrote for the same stage. A delay set without -min or -max is both.
    The supply ports that the layout adds carry no timing and are skipped.
    """
    directions = {}
    clocks = set()
    for line in read_text(ports_path).splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[0] == "port" and fields[2] in ("input", "output", "bidirect"):
            directions[fields[1]] = fields[2]
        elif len(fields) == 3 and fields[0] == "port" and fields[2] in ("power", "ground"):
            continue
        elif len(fields) == 2 and fields[0] == "clock":
            clocks.add(fields[1])
        else:
            raise ReportError(f"{ports_path}: unparsed line '{line}'")
    if not directions or not clocks:
        raise ReportError(f"{ports_path}: no ports or no clock source")

    delays = {}
    pattern = r"^set_(input|output)_delay\s.*\[get_ports \{([^}]*)\}\]\s*$"
    for kind, line_ports, line in (
        (match.group(1), match.group(2), match.group(0))
        for match in re.finditer(pattern, read_text(sdc_path), re.MULTILINE)
    ):
        options = line.split()
        limits = [limit for limit in ("min", "max") if f"-{limit}" in options] or ["min", "max"]
        for port in line_ports.split():
            for limit in limits:
                delays.setdefault(port, set()).add((kind, limit))

    checked = {"input": 0, "output": 0}
    missing = []
    for port, direction in sorted(directions.items()):
        if port in clocks:
            continue
        if direction == "bidirect":
            missing.append(f"{port} (bidirect)")
            continue
        checked[direction] += 1
        lacking = [limit for limit in ("min", "max") if (direction, limit) not in delays.get(port, set())]
        if lacking:
            missing.append(f"{port} ({direction}, no {' or '.join(lacking)} delay)")
    return checked, missing


def path_group(pin):
    """Register or port name of a path pin, without bit and instance indices."""
    name = re.sub(r"/[^/]+$", "", pin) if "/" in pin else pin
    name = re.sub(r"\$_\w+$", "", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def worst_groups(path):
    """Worst slack per start and end group in the setup path summary."""
    groups = {}
    for line in read_text(path).splitlines():
        fields = line.split()
        if not fields or fields[0] in ("Startpoint", "Endpoint") or set(fields[0]) == {"-"}:
            continue
        if len(fields) != 5:
            raise ReportError(f"{path}: unparsed line '{line}'")
        try:
            slack = float(fields[4])
        except ValueError as error:
            raise ReportError(f"{path}: unparsed line '{line}'") from error
        key = (path_group(fields[0]), path_group(fields[2]))
        worst, count = groups.get(key, (slack, 0))
        groups[key] = (min(worst, slack), count + 1)
    if not groups:
        raise ReportError(f"{path}: no paths")
    return sorted(groups.items(), key=lambda item: item[1][0])[:GROUP_COUNT]


# ----------------------------------------------------------------------------
# Summaries
# ----------------------------------------------------------------------------
def print_timing(corners_path, judge_hold):
    slacks = corner_slacks(corners_path)
    failed = False
    print(f"  {'corner':<8}{'setup slack (ps)':>18}{'hold slack (ps)':>18}")
    for corner in CORNERS:
        setup = slacks[(corner, "setup")]
        hold = slacks[(corner, "hold")]
        print(f"  {corner:<8}{setup:>18.1f}{hold:>18.1f}")
        failed |= setup < 0 or (judge_hold and hold < 0)
    for corner, kind, start, end, slack in worst_paths(corners_path):
        print(f"  worst {kind} path at {corner}: {start} -> {end}, slack {slack:.1f} ps")
    return failed


def print_ports(reports, results, stage):
    checked, missing = port_delays(reports / f"{stage}_ports.rpt", results / SDC_FILES[stage])
    print(f"  port delays  {checked['input']} data inputs and {checked['output']} outputs checked, "
          f"{len(missing)} without a minimum and a maximum delay")
    for text in missing[:20]:
        print(f"  port without delay: {text}")
    return bool(missing)


def summary_synth(reports, logs, results, name):
    cells, area, macros = synth_stat(reports / "synth_stat.txt")
    print(f"{name}: synthesis")
    print(f"  cells     {cells}")
    print(f"  area      {area:.1f} um^2")
    for macro, count in sorted(macros.items()):
        print(f"  macro     {macro} x {count}")
    # Hold is repaired only after clock tree synthesis, so it is shown here
    # but does not fail the run.
    failed = print_timing(reports / "synth_corners.rpt", judge_hold=False)
    failed |= print_ports(reports, results, "synth")
    print("  hold slack before clock tree synthesis is not judged")
    print(f"  worst setup path groups at {CORNERS[0]} ({PATH_COUNT} worst endpoints)")
    print(f"  {'slack (ps)':>12}{'paths':>7}  start -> end")
    for (start, end), (slack, count) in worst_groups(reports / "synth_paths.rpt"):
        print(f"  {slack:>12.1f}{count:>7}  {start} -> {end}")
    return failed


def summary_finish(reports, logs, results, name):
    final = logs / "6_report.json"
    route = logs / "5_2_route.json"
    final_metrics = read_metrics(final)
    route_metrics = read_metrics(route)
    cells = metric(final_metrics, "finish__design__instance__count__stdcell", final)
    area = metric(final_metrics, "finish__design__instance__area__stdcell", final)
    utilization = metric(final_metrics, "finish__design__instance__utilization", final)
    drc = metric(route_metrics, "detailedroute__route__drc_errors", route)
    routing = reports / "finish_routing.rpt"
    unrouted = re.search(r"^unrouted nets (\d+)$", read_text(routing), re.MULTILINE)
    if not unrouted:
        raise ReportError(f"{routing}: no unrouted net count")
    unrouted = int(unrouted.group(1))

    print(f"{name}: layout")
    print(f"  cells          {cells}")
    print(f"  cell area      {area:.1f} um^2")
    print(f"  utilization    {100 * utilization:.1f} %")
    print(f"  router DRC     {drc}")
    print(f"  unrouted nets  {unrouted}")
    failed = print_timing(reports / "finish_corners.rpt", judge_hold=True)
    failed |= print_ports(reports, results, "finish")
    return failed or drc != 0 or unrouted != 0


def main(argv):
    if len(argv) == 3 and argv[1] == "script" and argv[2] in ("synth", "finish"):
        sys.stdout.write(corner_script(argv[2]))
        return 0
    if len(argv) != 5 or argv[1] != "summary" or argv[2] not in ("synth", "finish"):
        print(USAGE, file=sys.stderr)
        return 2
    stage, work_home, name = argv[2], Path(argv[3]), argv[4]
    reports = work_home / "reports" / PLATFORM / name / "base"
    logs = work_home / "logs" / PLATFORM / name / "base"
    results = work_home / "results" / PLATFORM / name / "base"
    summary = summary_synth if stage == "synth" else summary_finish
    try:
        failed = summary(reports, logs, results, name)
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 1
    if failed:
        print(f"{name}: {stage} figures miss the closure criteria")
        return 1
    print(f"{name}: {stage} figures meet the closure criteria")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
