#!/usr/bin/env python3
import json
import math
import re
import sys
from pathlib import Path

# metric, test, meaning
CHECKS = [
    ("detailedroute__route__net", lambda v: v > 0, "nets routed"),
    ("detailedroute__route__drc_errors", lambda v: v == 0, "routing DRC errors"),
    ("finish__timing__setup__ws", lambda v: v >= 0, "worst setup slack over WC and BC (ps)"),
    ("finish__timing__hold__ws", lambda v: v >= 0, "worst hold slack over WC and BC (ps)"),
]

# lines of the reset report, as "reset <corner> <check> <slack>"
RESET_LOG = "6_reset.log"
RESET_CHECKS = [(corner, check) for corner in ("WC", "BC") for check in ("setup", "hold")]


def check_reset(logs):
    path = logs / RESET_LOG
    if not path.is_file():
        print(f"pnr: reset slack: {path.name} is missing")
        return 1
    found = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"reset (\S+) (\S+) (\S+)", line.strip())
        if match:
            found[match.group(1), match.group(2)] = match.group(3)
    status = 0
    for corner, check in RESET_CHECKS:
        meaning = f"worst {check} slack from i_rst_n at {corner} (ps)"
        text = found.get((corner, check))
        try:
            value = float(text)
        except (TypeError, ValueError):
            print(f"pnr: {meaning}: {text or 'not reported'} FAILED")
            status = 1
            continue
        good = math.isfinite(value) and value >= 0
        print(f"pnr: {meaning}: {value} {'ok' if good else 'FAILED'}")
        status |= 0 if good else 1
    return status


def main():
    logs = Path(sys.argv[1])
    metrics = {}
    status = 0
    for path in sorted(logs.glob("*.json")):
        try:
            data = json.loads(path.read_text())
        except json.JSONDecodeError as err:
            print(f"pnr: {path.name} does not parse: {err}")
            status = 1
            continue
        if isinstance(data, dict):
            metrics.update(data)
    for key, test, meaning in CHECKS:
        if key not in metrics:
            print(f"pnr: {meaning}: {key} not reported")
            status = 1
            continue
        value = metrics[key]
        good = test(value)
        print(f"pnr: {meaning}: {value} {'ok' if good else 'FAILED'}")
        status |= 0 if good else 1
    status |= check_reset(logs)
    return status


if __name__ == "__main__":
    sys.exit(main())
