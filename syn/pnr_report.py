#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path


def fail(message):
    print(f"error: {message}", file=sys.stderr)
    sys.exit(1)


def read_text(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def read_metric(path, key):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        fail(f"{path} is not valid JSON ({error})")
    if key not in metrics:
        fail(f"{path} has no {key}")
    return float(metrics[key])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("work", nargs="?", help="flow work folder, build/infra/pnr/<unit> by default")
    parser.add_argument("--corners", default="WC BC")
    args = parser.parse_args()

    root = Path(__file__).resolve().parent.parent
    work = Path(args.work) if args.work else root / "build" / "infra" / "pnr" / args.unit
    reports = work / "reports" / "asap7" / args.unit / "base"
    logs = work / "logs" / "asap7" / args.unit / "base"
    corners = args.corners.split()

    # routing
    read_text(reports / "6_finish.rpt")
    drc_report = read_text(reports / "5_route_drc.rpt")
    drc = len(re.findall(r"^\s*violation type:", drc_report, re.MULTILINE))
    drc_metric = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    if drc != drc_metric:
        fail(f"5_route_drc.rpt lists {drc} violations, the route metrics {drc_metric:g}")

    # size
    corner_report = read_text(reports / "6_corners.rpt")

    def field(pattern, name):
        found = re.search(pattern, corner_report, re.MULTILINE)
        if not found:
            fail(f"6_corners.rpt has no {name}")
        return found

    cells = int(field(r"^cells (\d+)$", "cell count").group(1))
    macros = int(field(r"^macros (\d+)$", "macro count").group(1))
    area = float(field(r"^area ([0-9.]+)$", "area").group(1))
    utilization = float(field(r"^utilization ([0-9.]+)$", "utilization").group(1))

    # corners
    unrouted = int(field(r"^unrouted nets (\d+)$", "unrouted net count").group(1))
    insertion = {}
    slack = {}
    for corner in corners:
        found = field(rf"^corner {corner} clock insertion min (-?[0-9.]+) max (-?[0-9.]+)$",
                      f"clock insertion delay for corner {corner}")
        insertion[corner] = (float(found.group(1)), float(found.group(2)))
        for check in ("setup", "hold"):
            pattern = rf"^corner {corner} {check} slack (-?[0-9.]+)$"
            found = re.search(pattern, corner_report, re.MULTILINE)
            if not found:
                fail(f"6_corners.rpt has no {check} slack for corner {corner}")
            slack[corner, check] = float(found.group(1))

    # the flow's own worst slack over every corner must agree
    for check in ("setup", "hold"):
        flow_worst = read_metric(logs / "6_report.json", f"finish__timing__{check}__ws")
        worst = min(slack[corner, check] for corner in corners)
        if abs(flow_worst - worst) > 0.011:
            fail(f"worst {check} slack {worst:g} ps disagrees with 6_report.json ({flow_worst:g} ps)")

    print(f"{args.unit}: {cells} cells and {macros} macros, area {area:.1f} um^2, "
          f"utilization {utilization:.1f}%")
    print(f"{args.unit}: unrouted nets {unrouted}, router DRC violations {drc}")
    for corner in corners:
        early, late = insertion[corner]
        print(f"{args.unit}: corner {corner} clock insertion delay {early:.2f} to {late:.2f} ps")
    for corner in corners:
        print(f"{args.unit}: corner {corner} worst setup slack {slack[corner, 'setup']:.2f} ps, "
              f"worst hold slack {slack[corner, 'hold']:.2f} ps")

    errors = []
    if unrouted:
        errors.append(f"{unrouted} unrouted nets")
    if drc:
        errors.append(f"{drc} router DRC violations")
    errors += [f"negative {check} slack at {corner}" for (corner, check), value in slack.items() if value < 0]
    if errors:
        print(f"{args.unit}: layout check failed: {', '.join(errors)}")
        sys.exit(1)
    print(f"{args.unit}: layout check passed")


if __name__ == "__main__":
    main()
