#!/usr/bin/env python3
import json
import sys
from pathlib import Path

# metric, test, meaning
CHECKS = [
    ("detailedroute__route__net", lambda v: v > 0, "nets routed"),
    ("detailedroute__route__drc_errors", lambda v: v == 0, "routing DRC errors"),
    ("finish__timing__setup__ws", lambda v: v >= 0, "worst setup slack over WC and BC (ps)"),
    ("finish__timing__hold__ws", lambda v: v >= 0, "worst hold slack over WC and BC (ps)"),
]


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
    return status


if __name__ == "__main__":
    sys.exit(main())
