#!/usr/bin/env python3
# ============================================================================
# measure_link.py : Latency and goodput targets of the link
# ============================================================================

import json
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent / "common")]

import link_build  # noqa: E402


def main():
    results = HERE.parents[1] / "build" / "verif" / "measure"
    results.mkdir(parents=True, exist_ok=True)
    env = {"JJ_RESULTS_DIR": str(results)}
    failed = []
    for testcase in ("measure_latency", "measure_goodput"):
        try:
            link_build.run(testcase, extra_env=env)
        except link_build.SimulationFailed as error:
            failed.append(f"{testcase}: {str(error).splitlines()[0]}")

    rows = []
    latency = results / "latency.json"
    goodput = results / "goodput.json"
    if latency.exists():
        value = json.loads(latency.read_text())
        rows.append(("TX latency, x16, no gap pending", f"{value['tx_latency_max']} cycles",
                     f"at most {value['tx_limit']}", value["tx_latency_max"] <= value["tx_limit"]))
        rows.append(("RX latency, x16, no gap pending", f"{value['rx_latency_max']} cycles",
                     f"at most {value['rx_limit']}", value["rx_latency_max"] <= value["rx_limit"]))
    if goodput.exists():
        value = json.loads(goodput.read_text())
        rows.append(("Error-free goodput, x16, 64 B to 4 KiB", f"{100 * value['fraction_of_ceiling']:.2f}% of 240/256",
                     f"at least {100 * value['target']:.0f}%", value["fraction_of_ceiling"] >= value["target"]))

    print(f"{'Target':<42}{'Measured':<24}{'Limit':<16}Result")
    for name, measured, limit, met in rows:
        print(f"{name:<42}{measured:<24}{limit:<16}{'met' if met else 'MISSED'}")
    for line in failed:
        print(f"run failed: {line}")
    return 0 if rows and len(rows) == 3 and all(row[3] for row in rows) and not failed else 1


if __name__ == "__main__":
    sys.exit(main())
