# ============================================================================
# test_cover.py : Two-end tests that close coverage holes
# ============================================================================

import pytest

import link_build

DEFAULT = dict(lanes=16, depth_a=256, depth_b=256, classes=4)
BUILD_8 = dict(lanes=8, depth_a=256, depth_b=256, classes=4)
BUILD_4 = dict(lanes=4, depth_a=256, depth_b=256, classes=4)


def run(testcase, build=None, **env):
    link_build.run(testcase, **(build or DEFAULT), module="cover_tests",
                   extra_env={key: str(value) for key, value in env.items()})


# Every ordered pair at LANES 8 and 4 runs in make long only, to keep CI short
@pytest.mark.parametrize("build", [
    pytest.param(DEFAULT, id="16"),
    pytest.param(BUILD_8, id="8", marks=pytest.mark.long),
    pytest.param(BUILD_4, id="4", marks=pytest.mark.long),
])
def test_width_every_step(build):
    run("width_every_step", build)


# The pairs with x2 at LANES 8, which no other test of make test takes
def test_width_via_x2():
    run("width_via_x2", BUILD_8)


def test_three_holes():
    run("three_holes")


def test_nop_received():
    run("nop_received")


def test_data_beyond_window():
    run("data_beyond_window")


def test_width_req_current():
    run("width_req_current")


def test_retrain_request():
    run("retrain_request")


def test_retrain_in_init():
    run("retrain_in_init")


def test_sw_width_out_of_range():
    run("sw_width_out_of_range")


def test_deskew_spread():
    run("deskew_spread")


def test_idle_req_repeat():
    run("idle_req_repeat")


def test_read_in_flight_at_core_reset():
    run("read_in_flight_at_core_reset")
