#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
problems = []


def fail(text):
    problems.append(text)


def read_lines(path):
    if not path.is_file():
        fail(f"{path} is missing")
        return []
    return path.read_text().splitlines()


# SUMMARY OF THE FINAL HOOK
# A bounded input's line gives port, corner, slack and endpoint, or none in
# place of the last two where no path from the port is timed.
def read_summary(path):
    slack = {}
    bounded = {}
    wiring = None
    hold_buffers = None
    for number, line in enumerate(read_lines(path), 1):
        words = line.split()
        if len(words) == 3 and words[0] in ("setup_slack", "hold_slack") and words[1] in CORNERS:
            try:
                slack[(words[0], words[1])] = float(words[2])
            except ValueError:
                fail(f"{path}:{number}: unparsed line: {line}")
        elif len(words) in (4, 5) and words[0] == "bounded_slack" and words[2] in CORNERS:
            if len(words) == 4 and words[3] == "none":
                bounded[(words[1], words[2])] = None
                continue
            try:
                bounded[(words[1], words[2])] = (float(words[3]), words[4])
            except (ValueError, IndexError):
                fail(f"{path}:{number}: unparsed line: {line}")
        elif len(words) == 2 and words[0] == "wiring_faults" and words[1].isdigit():
            wiring = int(words[1])
        elif len(words) == 2 and words[0] == "hold_buffers" and words[1].isdigit():
            hold_buffers = int(words[1])
        else:
            fail(f"{path}:{number}: unparsed line: {line}")
    return slack, bounded, wiring, hold_buffers


# RULE VIOLATIONS
# A report holds one block per violation: a type line, then indented lines
# naming its sources and its box.
def count_violations(path):
    if not path.is_file():
        fail(f"{path} is missing")
        return None
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("violation type:"):
            count += 1
        elif re.match(r"^\s+(srcs:|bbox|comment:)", line) or not line.strip():
            continue
        else:
            fail(f"{path}:{number}: unparsed line: {line}")
    return count


# MACROS
# The hook lists each macro as name, master, orientation, status and box.
# Every macro must be fixed where the placement script put it and no two may
# overlap. Only R0 and MY keep the pins of the kit's macros on the M4 tracks,
# since a mirror about the x axis moves them half a track and a turn stands
# them across the tracks.
ORIENTATIONS = ("R0", "MY")
FIXED = ("FIRM", "LOCKED")


def read_macros(path):
    macros = []
    for number, line in enumerate(read_lines(path), 1):
        words = line.split()
        try:
            box = tuple(float(word) for word in words[4:])
        except ValueError:
            box = ()
        if len(words) != 8 or len(box) != 4:
            fail(f"{path}:{number}: unparsed line: {line}")
            continue
        macros.append((words[0], words[1], words[2], words[3], box))
    if path.is_file() and not macros:
        fail(f"{path} lists no macro")
    return macros


def check_macros(macros):
    shapes = {}
    for name, master, orientation, status, box in macros:
        shapes.setdefault(master, []).append(box)
        if status not in FIXED:
            fail(f"macro {name} is {status}, not fixed by the placement script")
        if orientation not in ORIENTATIONS:
            fail(f"macro {name} stands in {orientation}")
    for index, (name, _, _, _, box) in enumerate(macros):
        for other, _, _, _, other_box in macros[index + 1:]:
            if box[0] < other_box[2] and other_box[0] < box[2] \
                    and box[1] < other_box[3] and other_box[1] < box[3]:
                fail(f"macros {name} and {other} overlap")
    for master, boxes in sorted(shapes.items()):
        width = boxes[0][2] - boxes[0][0]
        height = boxes[0][3] - boxes[0][1]
        print(f"macros {master} {len(boxes)} of {width:.2f} x {height:.2f} um")


# FAILING PATHS
# The summary format has a header, a rule and one line per path: start and
# end, each followed by its kind or cell in parentheses, then the slack.
def failing_paths(path):
    paths = []
    for number, line in enumerate(read_lines(path), 1):
        words = line.split()
        if not words or set(line.strip()) <= set("-") or words[0] == "Startpoint":
            continue
        names = [word for word in words[:-1] if not re.fullmatch(r"\(.*\)", word)]
        if len(names) == 2 and re.fullmatch(r"-?\d+(\.\d+)?", words[-1]):
            paths.append((names[0], names[1], float(words[-1])))
        elif line.startswith("No paths"):
            continue
        else:
            fail(f"{path}:{number}: unparsed line: {line}")
    return paths


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: check_pnr.py REPORTS_DIR LOGS_DIR [BOUNDED_INPUT ...]")
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    bounded_inputs = sys.argv[3:]

    slack, bounded, wiring, hold_buffers = read_summary(reports / "6_signoff.rpt")
    router_drc = count_violations(reports / "5_route_drc.rpt")
    final_drc = count_violations(reports / "6_drc.rpt")
    macros = read_macros(reports / "6_macros.rpt")

    # FIGURES
    metrics = {}
    metrics_file = logs / "6_report.json"
    if metrics_file.is_file():
        metrics = json.loads(metrics_file.read_text())
    else:
        fail(f"{metrics_file} is missing")
    figures = {
        "instances": "finish__design__instance__count",
        "standard_cells": "finish__design__instance__count__stdcell",
        "macros": "finish__design__instance__count__macros",
        "area_um2": "finish__design__instance__area",
        "standard_cell_area_um2": "finish__design__instance__area__stdcell",
        "utilization": "finish__design__instance__utilization",
    }
    for name, key in figures.items():
        if key in metrics:
            print(f"{name} {metrics[key]}")
        else:
            fail(f"{metrics_file}: no {key}")

    # HOLD BUFFERS
    # Hold is repaired after clock tree synthesis and again on global route
    # wires. Each step records the buffers it inserted.
    inserted = 0
    for step, stage in (("4_1_cts", "cts"), ("5_1_grt", "globalroute")):
        step_file = logs / f"{step}.json"
        key = f"{stage}__design__instance__count__hold_buffer"
        step_metrics = json.loads(step_file.read_text()) if step_file.is_file() else {}
        if key in step_metrics:
            print(f"hold_buffers_{stage} {step_metrics[key]}")
            inserted += step_metrics[key]
        else:
            fail(f"{step_file}: no {key}")
    print(f"hold_buffers_inserted {inserted}")
    if hold_buffers is None:
        fail("no count of hold buffers in the final layout")
    else:
        print(f"hold_buffers_final {hold_buffers}")

    # VERDICTS
    check_macros(macros)
    for kind in ("setup_slack", "hold_slack"):
        for corner in CORNERS:
            value = slack.get((kind, corner))
            if value is None:
                fail(f"no {kind} for corner {corner}")
                continue
            print(f"{kind} {corner} {value:.2f} ps")
            if value < 0:
                fail(f"{kind} at {corner} is {value:.2f} ps")

    # Every bounded input needs a timed path at both corners.
    for port in bounded_inputs:
        for corner in CORNERS:
            if (port, corner) not in bounded:
                fail(f"no bounded slack of {port} for corner {corner}")
                continue
            if bounded[(port, corner)] is None:
                fail(f"no timed path from {port} at {corner}")
                continue
            value, endpoint = bounded[(port, corner)]
            print(f"bounded_slack {port} {corner} {value:.2f} ps to {endpoint}")
            if value < 0:
                fail(f"bounded slack of {port} at {corner} is {value:.2f} ps")
    for port, corner in sorted(set(bounded) - {(p, c) for p in bounded_inputs for c in CORNERS}):
        fail(f"bounded slack of {port} at {corner} is not expected")

    if wiring is None:
        fail("no wiring fault count")
    else:
        print(f"wiring_faults {wiring}")
        if wiring:
            fail(f"{wiring} wiring faults")
    for name, count in (("router_drc", router_drc), ("final_drc", final_drc)):
        if count is not None:
            print(f"{name} {count}")
            if count:
                fail(f"{name}: {count} violations")

    for corner in CORNERS:
        for kind in ("setup", "hold"):
            for start, end, value in failing_paths(reports / f"6_failing_{kind}_{corner}.rpt"):
                print(f"failing {kind} {corner} {value:.2f} from {start} to {end}")

    for text in problems:
        print(f"FAIL {text}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
