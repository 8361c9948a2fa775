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


# The narrower builds are compiled for make long only, to keep CI short
@pytest.mark.parametrize("build", [
    pytest.param(DEFAULT, id="16"),
    pytest.param(BUILD_8, id="8", marks=pytest.mark.long),
    pytest.param(BUILD_4, id="4", marks=pytest.mark.long),
])
def test_width_every_step(build):
    run("width_every_step", build)


def test_three_holes():
    run("three_holes")


def test_retrain_request():
    run("retrain_request")


def test_sw_width_out_of_range():
    run("sw_width_out_of_range")


def test_read_in_flight_at_core_reset():
    run("read_in_flight_at_core_reset")
