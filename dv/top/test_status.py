# ============================================================================
# test_status.py : Lane and window status tests of the two-end link
# ============================================================================

import link_build

DEFAULT = dict(lanes=16, depth_a=256, depth_b=256, classes=4)


def run(testcase):
    link_build.run(testcase, **DEFAULT, module="status_tests")


def test_status_counters():
    run("status_counters")


def test_status_lane_fault():
    run("status_lane_fault")
