#!/usr/bin/env python3

import json
import re
import sys
from pathlib import Path

CORNER_LINE = re.compile(
    r"corner (\w+) setup_ws (-?[\d.]+) setup_tns (-?[\d.]+) hold_ws (-?[\d.]+) hold_tns (-?[\d.]+)$")
PORT_LATENCY = re.compile(r"set_clock_latency -source ([\d.]+) \[get_clocks \{io_clock\}\]")


class ReportError(Exception):
    pass


def stage_dirs(unit):
    base = Path("build/pnr") / unit
    design = f"gdr_{unit}"
    return tuple(base / kind / "asap7" / design / "base" for kind in ("logs", "reports", "results"))


def read_metrics(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return float(metrics[key])


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    corners = {}
    for line in path.read_text().splitlines():
        match = CORNER_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: unparsed line '{line}'")
        corners[match[1]] = [float(value) for value in match.groups()[1:]]
    for corner in ("WC", "BC"):
        if corner not in corners:
            raise ReportError(f"{path}: no corner {corner}")
    return corners


# the virtual clock's latency as the run used it, since the flow fixes it at synthesis
def read_port_latency(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    figures = PORT_LATENCY.findall(path.read_text())
    if len(figures) != 1:
        raise ReportError(f"{path}: no single io_clock latency")
    return float(figures[0])


def unit_figures(unit):
    logs, reports, results = stage_dirs(unit)
    final_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    final = read_metrics(final_path)
    route = read_metrics(route_path)
    corners = read_corners(reports / "6_corners.rpt")
    return {
        "setup WC": corners["WC"][0],
        "setup BC": corners["BC"][0],
        "hold WC": corners["WC"][2],
        "hold BC": corners["BC"][2],
        "setup TNS": min(corners["WC"][1], corners["BC"][1]),
        "hold TNS": min(corners["WC"][3], corners["BC"][3]),
        "cell um2": metric(final, "finish__design__instance__area__stdcell", final_path),
        "macro um2": metric(final, "finish__design__instance__area__macros", final_path),
        "util %": 100 * metric(final, "finish__design__instance__utilization", final_path),
        "DRC": metric(route, "detailedroute__route__drc_errors", route_path),
        "antenna": metric(route, "detailedroute__antenna__violating__nets", route_path),
        "power mW": 1e3 * metric(final, "finish__power__total", final_path),
        "port ps": read_port_latency(results / "6_final.sdc"),
    }


def main(units):
    columns = ["setup WC", "setup BC", "hold WC", "hold BC", "setup TNS", "hold TNS",
               "cell um2", "macro um2", "util %", "DRC", "antenna", "power mW", "port ps"]
    print(f"{'unit':<16}" + "".join(f"{name:>11}" for name in columns) + "  result")
    status = 0
    for unit in units:
        try:
            figures = unit_figures(unit)
        except (ReportError, ValueError) as error:
            print(f"{unit:<16} no result: {error}")
            status = 1
            continue
        met = (min(figures[name] for name in ("setup WC", "setup BC", "hold WC", "hold BC")) >= 0
               and figures["DRC"] == 0 and figures["antenna"] == 0)
        status |= not met
        cells = "".join(f"{figures[name]:>11.{3 if name == 'power mW' else 1}f}" for name in columns)
        print(f"{unit:<16}{cells}  {'met' if met else 'missed'}")
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
