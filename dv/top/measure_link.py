#!/usr/bin/env python3
# ============================================================================
# measure_link.py : Latency, goodput, width and power targets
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
    runs = [("measure_latency", "link_tests"), ("measure_goodput", "link_tests"),
            ("measure_width_stall", "measure_tests"), ("measure_width_latency", "measure_tests"),
            ("measure_power", "measure_tests"), ("measure_idle", "measure_tests")]
    for testcase, module in runs:
        try:
            link_build.run(testcase, extra_env=env, module=module)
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

    rows += width_rows(results)
    figures = idle_rows(results)

    print(f"{'Target':<58}{'Measured':<24}{'Limit':<16}Result")
    for name, measured, limit, met in rows:
        print(f"{name:<58}{measured:<24}{limit:<16}{'met' if met else 'MISSED'}")
    for name, measured in figures:
        print(f"{name:<58}{measured:<24}{'none':<16}figure")
    for line in failed:
        print(f"run failed: {line}")
    return 0 if len(rows) == ROW_COUNT and all(row[3] for row in rows) and not failed else 1


# ============================================================================
# Width, power and idle figures
# ============================================================================

ROW_COUNT = 3 + 1 + 4 + 2


def width_rows(results):
    rows = []
    stall = results / "width_stall.json"
    if stall.exists():
        value = json.loads(stall.read_text())
        worst = max(value["steps"], key=lambda step: step["stall"])
        rows.append(("TX stream stall in a width change, full load", f"{value['max']} cycles "
                     f"(x{worst['from']} to x{worst['to']})", f"at most {value['limit']}",
                     value["max"] <= value["limit"]))
        for step in value["steps"]:
            print(f"width change x{step['from']} to x{step['to']}: longest stall {step['stall']} cycles, "
                  f"steady {step['baseline']}")
    latency = results / "width_latency.json"
    if latency.exists():
        value = json.loads(latency.read_text())
        for row in value["rows"]:
            rows.append((f"TX latency, x{row['width']} after {row['change']}", f"{row['tx_latency_max']} cycles",
                         f"at most {value['tx_limit']}", row["tx_latency_max"] <= value["tx_limit"]))
            rows.append((f"RX latency, x{row['width']} after {row['change']}", f"{row['rx_latency_max']} cycles",
                         f"at most {value['rx_limit']}", row["rx_latency_max"] <= value["rx_limit"]))
    power = results / "power.json"
    if power.exists():
        value = json.loads(power.read_text())
        for name, end in value["ends"].items():
            worst = max(end["fractions"], key=end["fractions"].get)
            rows.append((f"Busiest enable at x2, {100 * end['load']:.1f}% load, end {name}",
                         f"{100 * end['fractions'][worst]:.2f}% ({worst})", f"under {100 * value['limit']:.0f}%",
                         end["fractions"][worst] < value["limit"]))
            print(f"end {name} enables: " + ", ".join(f"{key} {100 * share:.2f}%"
                                                      for key, share in end["fractions"].items()))
    return rows


def idle_rows(results):
    idle = results / "idle.json"
    if not idle.exists():
        return []
    value = json.loads(idle.read_text())
    return [("Cycles in SLEEP at light load, IDLE_EN set", f"{100 * value['sleep_share']:.1f}%"),
            ("Wake time, beat offered in SLEEP to its flit on the wire",
             f"{value['wake_mean']} mean, {value['wake_max']} max cycles")]


if __name__ == "__main__":
    sys.exit(main())
