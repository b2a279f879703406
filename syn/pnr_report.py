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

    # corners
    corner_report = read_text(reports / "6_corners.rpt")
    found = re.search(r"^unrouted nets (\d+)$", corner_report, re.MULTILINE)
    if not found:
        fail("6_corners.rpt has no unrouted net count")
    unrouted = int(found.group(1))
    slack = {}
    for corner in corners:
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

    print(f"{args.unit}: unrouted nets {unrouted}, router DRC violations {drc}")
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
