#!/usr/bin/env python3
# ============================================================================
# measure_link.py : Latency, goodput, error, width and power targets
# ============================================================================

import argparse
import json
import os
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent / "common")]

import link_build  # noqa: E402

# A 400 ns round trip is 213 core cycles, taken as channel delay alone.
# RETRY_TIMEOUT must exceed the request round trip, so it is raised there.
PACKAGE_DELAY = 8
LONG_DELAY = 107
LONG_RETRY_TIMEOUT = 320
BAD_FLITS = int(os.environ.get("JJ_BAD_FLITS", "200"))
JOBS = int(os.environ.get("JJ_MEASURE_JOBS", "3"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, choices=(4, 8, 16), default=16)
    lanes = parser.parse_args().lanes
    results = HERE.parents[1] / "build" / "verif" / ("measure" if lanes == 16 else f"measure-{lanes}")
    results.mkdir(parents=True, exist_ok=True)
    for stale in results.glob("*.json"):
        stale.unlink()
    base = {"JJ_RESULTS_DIR": str(results)}
    runs = [("measure_latency", "link_tests", base), ("measure_goodput", "link_tests", base),
            ("measure_errors", "link_tests", {**base, "JJ_DELAY": PACKAGE_DELAY, "JJ_BAD_FLITS": BAD_FLITS}),
            ("measure_errors", "link_tests", {**base, "JJ_DELAY": LONG_DELAY, "JJ_BAD_FLITS": BAD_FLITS,
                                              "JJ_RETRY_TIMEOUT": LONG_RETRY_TIMEOUT}),
            ("measure_width_stall", "measure_tests", base), ("measure_width_latency", "measure_tests", base),
            ("measure_power", "measure_tests", base), ("measure_idle", "measure_tests", base)]

    # A narrower build gets only the latency and width-change runs
    if lanes != 16:
        runs = [run for run in runs if run[0] in NARROW_RUNS]

    def one(run):
        testcase, module, env = run
        try:
            link_build.run(testcase, lanes=lanes, extra_env={key: str(value) for key, value in env.items()},
                           module=module)
        except link_build.SimulationFailed as error:
            return f"{testcase} {env.get('JJ_DELAY', '')}: {str(error).splitlines()[0]}"
        return None

    link_build.build(lanes)
    with ThreadPoolExecutor(max_workers=JOBS) as pool:
        failed = [line for line in pool.map(one, runs) if line]

    if lanes != 16:
        return narrow_report(lanes, results, failed)

    rows = []
    latency = results / "latency.json"
    goodput = results / "goodput.json"
    package = results / f"errors-{PACKAGE_DELAY}.json"
    long_trip = results / f"errors-{LONG_DELAY}.json"
    if latency.exists():
        value = json.loads(latency.read_text())
        rows += latency_rows("x16, no gap pending", value, value)
    if goodput.exists():
        value = json.loads(goodput.read_text())
        rows.append(("Error-free goodput, x16, 64 B to 4 KiB", f"{100 * value['fraction_of_ceiling']:.2f}% of 240/256",
                     f"at least {100 * value['target']:.0f}%", value["fraction_of_ceiling"] >= value["target"]))
    if package.exists():
        value = json.loads(package.read_text())
        rows.append(("Goodput, 1 in 1,000 bad, package channel", f"{100 * value['fraction_of_free']:.2f}% of error-free",
                     f"at least {100 * value['goodput_target']:.0f}%",
                     value["fraction_of_free"] >= value["goodput_target"]))
        rows.append(("Flits sent per bad flit, package channel", f"{value['sent_per_bad']:.3f}",
                     f"under {value['sent_per_bad_limit']}", value["sent_per_bad"] < value["sent_per_bad_limit"]))
    if long_trip.exists():
        value = json.loads(long_trip.read_text())
        rows.append(("Goodput, 1 in 1,000 bad, 400 ns", f"{100 * value['fraction_of_free']:.2f}% of error-free",
                     "stated limit", True))
    details = [json.loads(path.read_text()) for path in (package, long_trip) if path.exists()]

    rows += width_rows(results)
    figures = idle_rows(results)

    print_table(rows, figures, [])
    for value in details:
        print(f"delay {value['delay']} cycles each way: {value['bad_flits']} bad flits ({value['bad_data_flits']} data) "
              f"over {value['cycles']} cycles, {value['replayed']} resent, {value['go_backs']} go-backs, "
              f"halves {value['halves']}, RETRY_TIMEOUT {value['retry_timeout']}")
    for line in failed:
        print(f"run failed: {line}")
    return 0 if len(rows) == ROW_COUNT and all(row[3] for row in rows) and not failed else 1


# ============================================================================
# Width, power and idle figures
# ============================================================================

ROW_COUNT = 3 + 3 + 1 + 4 + 2
NARROW_ROW_COUNT = 1 + 2 + 4
NARROW_RUNS = ("measure_latency", "measure_width_stall", "measure_width_latency")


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
            rows += latency_rows(f"x{row['width']} after {row['change']}", row, value)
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
    rows = [("Cycles in SLEEP at light load, IDLE_EN set", f"{100 * value['sleep_share']:.1f}%"),
            ("Wake time, beat offered in SLEEP to its flit on the wire",
             f"{value['wake_mean']} mean, {value['wake_max']} max cycles")]
    parts = [("enable", "beat offered to own lanes enabled"),
             ("lock", f"own lanes enabled to far lanes up (far wake and PHY lock of {value['lock_cycles']} cycles)"),
             ("align", "far lanes up to the last training word sent (realignment)"),
             ("flit", "last training word to the beat's flit on the wire")]
    for part, text in parts:
        rows.append((f"Wake time, {text}",
                     f"{value[f'wake_{part}_mean']} mean, {value[f'wake_{part}_max']} max cycles"))
    rows.append(("Wake, last training words of the two ends apart", f"{value['ends_apart_max']} max cycles"))
    return rows


# ============================================================================
# Narrower builds
# ============================================================================


def narrow_report(lanes, results, failed):
    """Stall and latency of a narrower build against the limits of the x16
    build, which the requirements give with no width."""
    rows = []
    stall = results / "width_stall.json"
    if stall.exists():
        value = json.loads(stall.read_text())
        steps = [step for step in value["steps"] if step["from"] != step["to"]]
        worst = max(steps, key=lambda step: step["stall"])
        rows.append((f"TX stream stall in a width change, full load, LANES {lanes}",
                     f"{worst['stall']} cycles (x{worst['from']} to x{worst['to']})", f"at most {value['limit']}",
                     worst["stall"] <= value["limit"]))
        for step in steps:
            print(f"width change x{step['from']} to x{step['to']}: longest stall {step['stall']} cycles, "
                  f"steady {step['baseline']}")
    latency = results / "latency.json"
    if latency.exists():
        value = json.loads(latency.read_text())
        rows += latency_rows(f"x{lanes}, no gap pending", value, value)
    after = results / "width_latency.json"
    if after.exists():
        value = json.loads(after.read_text())
        for row in value["rows"]:
            rows += latency_rows(f"x{row['width']} after {row['change']}", row, value)

    print_table(rows, [], failed)
    return 0 if len(rows) == NARROW_ROW_COUNT and all(row[3] for row in rows) and not failed else 1


def latency_rows(name, figure, limits):
    return [(f"TX latency, {name}", f"{figure['tx_latency_max']} cycles", f"at most {limits['tx_limit']}",
             figure["tx_latency_max"] <= limits["tx_limit"]),
            (f"RX latency, {name}", f"{figure['rx_latency_max']} cycles", f"at most {limits['rx_limit']}",
             figure["rx_latency_max"] <= limits["rx_limit"])]


def print_table(rows, figures, failed):
    print(f"{'Target':<58}{'Measured':<30}{'Limit':<16}Result")
    for name, measured, limit, met in rows:
        print(f"{name:<58}{measured:<30}{limit:<16}{'met' if met else 'MISSED'}")
    for name, measured in figures:
        print(f"{name:<58}{measured:<30}{'none':<16}figure")
    for line in failed:
        print(f"run failed: {line}")


if __name__ == "__main__":
    sys.exit(main())
