#!/usr/bin/env python3
import json
import os
import sys
from pathlib import Path

UNITS = ("regs crossbar route_compute vc_alloc sw_alloc local_output "
         "output_port input_port local_input label_engine reconfig").split()
CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def metric(path, key):
    if not path.is_file():
        raise Missing(f"no {path.name}")
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise Missing(f"no {key} in {path.name}")
    return metrics[key]


def checks(path):
    """Reads the worst path lines written by pnr_corners.tcl."""
    if not path.is_file():
        raise Missing(f"no {path.name}")
    found = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 5:
            found[(fields[0], fields[1])] = (float(fields[2]), fields[3], fields[4])
        elif len(fields) == 2 and fields[0] in ("unrouted", "reset"):
            found[fields[0]] = fields[1]
        else:
            raise Missing(f"unparsed line in {path.name}: {line}")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if (check, corner) not in found:
                raise Missing(f"no {check} {corner} in {path.name}")
    if "unrouted" not in found:
        raise Missing(f"no unrouted count in {path.name}")
    if found.get("reset") != "unused":
        for check in ("reset_setup", "reset_hold"):
            for corner in CORNERS:
                if (check, corner) not in found:
                    raise Missing(f"no {check} {corner} in {path.name}")
    return found


def unit_row(base, unit):
    work = base / unit
    design = f"sr_pnr_{unit}"
    logs = work / "logs" / "asap7" / design / "base"
    reports = work / "reports" / "asap7" / design / "base"
    run = (work / "run_time.txt").read_text().split() if (work / "run_time.txt").is_file() else []
    if len(run) != 4:
        raise Missing("flow did not finish")
    if run[1] != "done":
        raise Missing(f"flow failed, see {work / 'flow.log'}")
    final = logs / "6_report.json"
    found = checks(reports / "6_corners.rpt")
    row = {
        "cells": metric(final, "finish__design__instance__count__stdcell"),
        "area": metric(final, "finish__design__instance__area__stdcell"),
        "drc": metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"),
        "unrouted": int(found["unrouted"]),
        "minutes": int(run[2]) / 60,
        "paths": [],
    }
    for check in ("setup", "hold", "reset_setup", "reset_hold"):
        for corner in CORNERS:
            if (check, corner) in found:
                slack, start, end = found[(check, corner)]
                row[(check, corner)] = slack
                if slack < 0:
                    row["paths"].append(f"{check} {corner} {slack:.1f} ps from {start} to {end}")
    return row


def main():
    base = Path(os.environ.get("SR_PNR_DIR", "build/pnr"))
    units = os.environ.get("UNITS", "").split() or UNITS
    columns = [("setup", c) for c in CORNERS] + [("hold", c) for c in CORNERS]
    reset_columns = [("reset_setup", c) for c in CORNERS] + [("reset_hold", c) for c in CORNERS]
    print(f"{'unit':14} {'cells':>7} {'area um2':>9} "
          + " ".join(f"{k[0] + ' ' + k[1]:>9}" for k in columns)
          + " " + " ".join(f"{'rst ' + k[0][6:] + ' ' + k[1]:>12}" for k in reset_columns)
          + f" {'drc':>4} {'unrouted':>8} {'minutes':>7}")
    failed = []
    notes = []
    for unit in units:
        try:
            row = unit_row(base, unit)
        except (Missing, OSError, ValueError) as error:
            print(f"{unit:14} FAILED: {error}")
            failed.append(unit)
            continue
        resets = " ".join(f"{row[k]:12.1f}" if k in row else f"{'unused':>12}" for k in reset_columns)
        print(f"{unit:14} {row['cells']:7d} {row['area']:9.1f} "
              + " ".join(f"{row[k]:9.1f}" for k in columns) + " " + resets
              + f" {row['drc']:4d} {row['unrouted']:8d} {row['minutes']:7.1f}")
        if row["paths"] or row["drc"] or row["unrouted"]:
            failed.append(unit)
        notes += [f"{unit}: {path}" for path in row["paths"]]
    for note in notes:
        print(note)
    print(f"{len(units) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
