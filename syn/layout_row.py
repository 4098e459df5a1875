#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

STEPS = [
    "1_1_yosys_canonicalize",
    "1_2_yosys",
    "1_synth",
    "2_1_floorplan",
    "2_2_floorplan_macro",
    "2_3_floorplan_tapcell",
    "2_4_floorplan_pdn",
    "3_1_place_gp_skip_io",
    "3_2_place_iop",
    "3_3_place_gp",
    "3_4_place_resized",
    "3_5_place_dp",
    "4_1_cts",
    "5_1_grt",
    "5_2_route",
    "5_3_fillcell",
    "6_1_fill",
    "6_report",
    "6_1_merge",
]

# Steps whose metrics hold the design area and the slack per corner, latest first
AREA_STEPS = ["6_report", "5_1_grt", "4_1_cts", "3_5_place_dp", "2_1_floorplan"]

# Setup and hold at both corners, as syn/corner_slack.tcl writes them
SLACKS = [(f"{corner} {check} {label} (ps)", f"timing__{check}__{key}__corner:{corner}")
          for check in ("setup", "hold") for corner in ("WC", "BC")
          for label, key in (("WNS", "ws"), ("TNS", "tns"))]

COLUMNS = [
    "Design",
    "Reached",
    "Cells",
    "Flops",
    "Macros",
    "Utilization",
    *(name for name, _ in SLACKS),
    "Router DRC",
    "Unrouted nets",
    "Run time",
    "Peak memory",
]

TIME_LINE = re.compile(
    r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB"
)
FAILED_LINE = re.compile(r"Command ((?:exited with non-zero status|terminated by signal) \d+)")
NOT_REACHED = "not reached"


class Run:
    def __init__(self, work_home, platform, nickname):
        self.logs = work_home / "logs" / platform / nickname / "base"
        self.reports = work_home / "reports" / platform / nickname / "base"
        self.problems = []

    def problem(self, text):
        self.problems.append(text)
        return "missing"

    def step_state(self, step):
        if (self.logs / f"{step}.tmp.log").exists():
            return "running", None
        log = self.logs / f"{step}.log"
        if not log.exists():
            return "not started", None
        text = log.read_text(errors="replace")
        times = self.time_lines(log, text)
        failure = FAILED_LINE.search(text)
        if failure:
            return f"failed ({failure.group(1)})", times[-1] if times else None
        if not times:
            return "running", None
        return "done", times[-1]

    def time_lines(self, log, text):
        times = TIME_LINE.findall(text)
        if len(times) != text.count("Elapsed time:"):
            self.problem(f"{log} has an elapsed time line that does not parse")
        return times

    def metrics(self, step):
        path = self.logs / f"{step}.json"
        if not path.exists():
            self.problem(f"{path} is missing")
            return None
        try:
            data = json.loads(path.read_text())
        except ValueError as error:
            self.problem(f"{path} does not parse: {error}")
            return None
        # Keys carry the step's stage name before the first separator
        return {key.split("__", 1)[1]: value for key, value in data.items() if "__" in key}

    def metric(self, step, values, key):
        if values is None:
            return "missing"
        if values.get(key) is None:
            return self.problem(f"{self.logs / (step + '.json')} has no {key}")
        return values[key]


def synth_figures(run):
    path = run.reports / "synth_stat.txt"
    if not path.exists():
        run.problem(f"{path} is missing")
        return ("missing",) * 3
    text = path.read_text(errors="replace")
    # The hierarchical statistics end with the whole design, so the last block is the total
    blocks = re.split(r"\n=== ", text)
    total = blocks[-1]
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", total, re.M)
    if not cells:
        run.problem(f"{path} has no cell total in its last block")
        return ("missing",) * 3
    counts = re.findall(r"^\s*(\d+)\s+\S+\s+(\S+_ASAP7_\S+|fakeram\S+)$", total, re.M)
    if not counts:
        run.problem(f"{path} lists no cell types in its last block")
        return ("missing",) * 3
    flops = sum(int(count) for count, name in counts if re.match(r"(DFF|SDF)", name))
    macros = sum(int(count) for count, name in counts if name.startswith("fakeram"))
    return int(cells.group(1)) - macros, flops, macros


def final_flops(run, values):
    key = "design__instance__count__class:sequential_cell"
    # The report lists only the cell classes that occur, so a design without flops has no such key
    if values is not None and key not in values and any(
            name.startswith("design__instance__count__class:") for name in values):
        return 0
    return run.metric("6_report", values, key)


def format_count(value):
    return f"{value:,}" if isinstance(value, int) else str(value)


def format_slack(value):
    return f"{value:,.1f}" if isinstance(value, (int, float)) else str(value)


def format_time(seconds):
    seconds = round(seconds)
    return f"{seconds // 3600}:{seconds // 60 % 60:02d}:{seconds % 60:02d}"


def summarize(run, nickname):
    states = {step: run.step_state(step) for step in STEPS}
    done = [step for step in STEPS if states[step][0] == "done"]
    complete = len(done) == len(STEPS)
    reached = "all steps" if complete else (done[-1] if done else "none")
    for step, (state, _) in states.items():
        if state == "running":
            reached += f", {step} running or stopped"
            break
        if state.startswith("failed"):
            reached += f", {step} {state}"
            break

    def mark(value, step):
        if complete or value in ("missing", NOT_REACHED):
            return value
        return f"{value} ({step})"

    cells = flops = macros = utilization = NOT_REACHED
    slacks = [NOT_REACHED] * len(SLACKS)
    if states["1_2_yosys"][0] == "done":
        cells, flops, macros = (mark(format_count(value), "synthesis") for value in synth_figures(run))

    area_step = next((step for step in AREA_STEPS if step in done), None)
    if area_step:
        values = run.metrics(area_step)
        cells = mark(format_count(run.metric(area_step, values, "design__instance__count__stdcell")), area_step)
        macros = mark(format_count(run.metric(area_step, values, "design__instance__count__macros")), area_step)
        share = run.metric(area_step, values, "design__instance__utilization")
        utilization = mark(f"{share * 100:.1f}%" if isinstance(share, (int, float)) else share, area_step)
        slacks = [mark(format_slack(run.metric(area_step, values, key)), area_step) for _, key in SLACKS]
        if area_step == "6_report":
            flops = mark(format_count(final_flops(run, values)), area_step)

    drc = unrouted = NOT_REACHED
    if states["5_2_route"][0] == "done" or states["5_2_route"][0].startswith("failed"):
        values = run.metrics("5_2_route")
        drc = mark(format_count(run.metric("5_2_route", values, "route__drc_errors")), "5_2_route")
        unrouted = mark(format_count(run.metric("5_2_route", values, "route__net__unrouted")), "5_2_route")

    # Every log with a time line counts, as in the flow's own elapsed-time summary
    seconds = 0.0
    peak_kb = 0
    for log in sorted(run.logs.glob("*.log")):
        times = run.time_lines(log, log.read_text(errors="replace"))
        for hours, minutes, secs, memory in times:
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
    if peak_kb:
        run_time = format_time(seconds)
        peak = f"{peak_kb / 1024 / 1024:.1f} GB"
        if not complete:
            run_time += " so far"
            peak += " so far"
    else:
        run_time = peak = run.problem(f"no log in {run.logs} has a time line")

    row = [nickname, reached, cells, flops, macros, utilization, *slacks, drc, unrouted, run_time, peak]
    return complete, row


def main():
    parser = argparse.ArgumentParser(
        description="Print one Markdown table row of layout figures from an OpenROAD flow run.")
    parser.add_argument("nickname", help="flow nickname of the design, e.g. erd_gate_PNR")
    parser.add_argument("--work", type=Path, default=Path("build/syn"), help="flow WORK_HOME")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--header", action="store_true", help="print the table header first")
    args = parser.parse_args()

    run = Run(args.work, args.platform, args.nickname)
    if not run.logs.is_dir():
        print(f"error: {run.logs} does not exist", file=sys.stderr)
        return 1
    complete, row = summarize(run, args.nickname)

    if args.header:
        print("| " + " | ".join(COLUMNS) + " |")
        print("|" + "---|" * len(COLUMNS))
    print("| " + " | ".join(str(cell) for cell in row) + " |")

    for text in dict.fromkeys(run.problems):
        print(f"error: {text}", file=sys.stderr)
    if not complete:
        print(f"error: the run has not finished ({row[1]})", file=sys.stderr)
    return 0 if complete and not run.problems else 1


if __name__ == "__main__":
    sys.exit(main())
