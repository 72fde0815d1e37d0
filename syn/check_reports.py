#!/usr/bin/env python3
import re
import sys
from pathlib import Path

UNITS = ["g_port", "g_bank.u_arb", "g_bank.u_bank", "u_mshr", "u_wbuf", "u_regs", "top"]
SUMMARY_KEYS = ["clock_period_ps", "worst_setup_slack_ps", "tns_ps", "endpoints",
                "failing_endpoints", "total_cells"]


def section(path, title):
    lines = path.read_text().splitlines() if path.is_file() else []
    if not lines or lines[0].strip() != title:
        sys.exit(f"FAIL synth: {path.name} missing or without its {title} section")
    return lines[1:]


def main():
    reports = Path(sys.argv[1] if len(sys.argv) > 1 else "build/synth/reports")

    summary = {}
    for line in section(reports / "summary.rpt", "SUMMARY"):
        key, _, value = line.partition(" ")
        summary[key] = value.strip()
    for key in SUMMARY_KEYS:
        try:
            float(summary[key])
        except (KeyError, ValueError):
            sys.exit(f"FAIL synth: summary.rpt has no number for {key}")

    rows = {}
    for line in section(reports / "units.rpt", "UNITS")[1:]:
        fields = line.split(None, 6)
        if len(fields) == 7 and fields[1].isdigit():
            rows[fields[0]] = fields
    units = UNITS if summary.get("design") == "gyb_l2_top" else list(rows)
    missing = [unit for unit in units if unit not in rows]
    if missing:
        sys.exit(f"FAIL synth: units.rpt lacks {', '.join(missing)}")
    if not units or sum(int(rows[unit][1]) for unit in units) != int(summary["total_cells"]):
        sys.exit("FAIL synth: unit cell counts do not add up to the total")

    paths = [line for line in section(reports / "worst_paths.rpt", "WORST PATHS")[1:]
             if re.match(r"\s*\d+\s+-?\d", line)]
    if not paths:
        sys.exit("FAIL synth: worst_paths.rpt lists no path")
    stat = reports / "synth_stat.txt"
    if not stat.is_file() or "Chip area" not in stat.read_text(errors="replace"):
        sys.exit("FAIL synth: synth_stat.txt has no cell statistics")

    slack = float(summary["worst_setup_slack_ps"])
    macros = ", ".join(f"{key[6:]} {value}" for key, value in summary.items()
                       if key.startswith("macro:")) or "none"
    print(f"cells {summary['total_cells']}, macros: {macros}")
    print(f"WC setup: worst slack {slack:.1f} ps, TNS {float(summary['tns_ps']):.1f} ps, "
          f"{summary['failing_endpoints']} of {summary['endpoints']} endpoints failing")
    print(f"design {summary.get('design')}")
    for unit in units:
        fields = rows[unit]
        print(f"  {unit:<15} {fields[1]:>8} cells  worst {fields[5]:>8} ps  {fields[6]}")
    print("\n".join(paths))
    print(f"{'PASS' if slack >= 0 else 'VIOLATED'} synth: reports complete")


if __name__ == "__main__":
    main()
