#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
SLACKS = [f"{check}_slack_ps:{corner}" for corner in CORNERS for check in ("setup", "hold")]
FINISH = {"stdcells": "finish__design__instance__count__stdcell",
          "macros": "finish__design__instance__count__macros",
          "area_um2": "finish__design__instance__area",
          "utilization": "finish__design__instance__utilization"}
DRC_LINE = re.compile(r"\s*(violation type:|srcs:|congestion information:|bbox\s*=|comment:)")
TIME_LINE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                       r"Peak memory: (\d+)KB\.")


def fail(message):
    sys.exit(f"FAIL pnr: {message}")


def read(path):
    if not path.is_file():
        fail(f"{path.name} is missing")
    return path.read_text(errors="replace")


def main():
    reports, logs = Path(sys.argv[1]), Path(sys.argv[2])

    # Nets and slack per corner
    lines = read(reports / "gyb_corners.rpt").splitlines()
    if not lines or lines[0] != "CORNERS":
        fail("gyb_corners.rpt has no CORNERS section")
    corners = {}
    for line in lines[1:]:
        fields = line.split(None, 2)
        try:
            corners[fields[0]] = (float(fields[1]), fields[2] if len(fields) > 2 else "")
        except (IndexError, ValueError):
            fail(f"gyb_corners.rpt line not understood: {line}")
    for key in ["signal_nets", "unrouted_nets"] + SLACKS:
        if key not in corners:
            fail(f"gyb_corners.rpt has no {key}")

    # Router violations, counted from the report and from the router's own metric
    drc = 0
    for line in read(reports / "5_route_drc.rpt").splitlines():
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            fail(f"5_route_drc.rpt line not understood: {line}")
        drc += line.strip().startswith("violation type:")
    route = json.loads(read(logs / "5_2_route.json"))
    if route.get("detailedroute__route__drc_errors") != drc:
        fail(f"router metric {route.get('detailedroute__route__drc_errors')} "
             f"disagrees with {drc} violations in 5_route_drc.rpt")

    finish = json.loads(read(logs / "6_report.json"))
    missing = [key for key in FINISH.values() if not isinstance(finish.get(key), (int, float))]
    if missing:
        fail(f"6_report.json has no {', '.join(missing)}")

    # Run time and peak memory of every flow step
    seconds, peak_kb, steps = 0.0, 0, 0
    for log in sorted(logs.glob("[1-6]_*.log")):
        for match in TIME_LINE.finditer(read(log)):
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
            steps += 1
    if steps == 0:
        fail("no step time in the flow logs")

    print(f"cells {finish[FINISH['stdcells']]} standard, {finish[FINISH['macros']]} macros, "
          f"area {finish[FINISH['area_um2']]:.1f} um2, "
          f"utilization {100 * finish[FINISH['utilization']]:.1f}%")
    print(f"nets {corners['signal_nets'][0]:.0f} signal, "
          f"{corners['unrouted_nets'][0]:.0f} unrouted; router DRC violations {drc}")
    for key in SLACKS:
        slack, path = corners[key]
        print(f"{key:<20} {slack:9.1f}  {path}")
    print(f"flow steps {steps}, {seconds / 60:.1f} min, peak memory {peak_kb / 1048576:.1f} GiB")

    failures = []
    if corners["unrouted_nets"][0] or not corners["signal_nets"][0]:
        failures.append("unrouted nets")
    if drc:
        failures.append("router DRC violations")
    failures += [f"negative {key}" for key in SLACKS if corners[key][0] < 0]
    print(f"FAIL pnr: {', '.join(failures)}" if failures else "PASS pnr")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
