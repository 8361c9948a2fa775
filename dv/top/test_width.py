# ============================================================================
# test_width.py : Width-change tests of the two-end link
# ============================================================================

import pytest

import link_build

DEFAULT = dict(lanes=16, depth_a=256, depth_b=256, classes=4)
BUILD_8 = dict(lanes=8, depth_a=256, depth_b=256, classes=4)
BUILD_4 = dict(lanes=4, depth_a=256, depth_b=256, classes=4)
BUILD_64_1 = dict(lanes=16, depth_a=64, depth_b=64, classes=1)

def run(testcase, build=None, **env):
    link_build.run(testcase, **(build or DEFAULT), module="width_tests",
                   extra_env={key: str(value) for key, value in env.items()})


# ============================================================================
# CI runs at the default build
# ============================================================================


@pytest.mark.parametrize("load", ["full", "light"])
def test_width_random(load):
    run("width_random", JJ_LOAD=load, JJ_STEPS=5, JJ_PACKETS=300)


# Short runs of the narrower builds and of the smallest window
@pytest.mark.parametrize("build, load", [(BUILD_8, "full"), (BUILD_4, "light"), (BUILD_64_1, "full")],
                         ids=["8", "4", "64-1"])
def test_width_random_builds(build, load):
    run("width_random", build, JJ_LOAD=load, JJ_STEPS=4, JJ_PACKETS=200)


def test_width_during_goback():
    run("width_during_goback")


def test_width_selective_retry():
    run("width_selective_retry")


@pytest.mark.parametrize("loss", ["some", "all", "switch"])
def test_width_countdown_loss(loss):
    run("width_countdown_loss", JJ_LOSS=loss)


def test_width_returning_skew():
    run("width_returning_skew")


def test_width_lane_never_up():
    run("width_lane_never_up")


# Every WIDTH_GRANT lost: the far receiver drops its grant and accepts idle
@pytest.mark.parametrize("change", ["widen", "narrow"])
def test_width_grants_lost(change):
    run("width_grants_lost", JJ_CHANGE=change)


# A wider WIDTH_REQ while a narrowing grant waits behind the far end's own countdown
def test_width_grant_waits():
    run("width_grant_waits")


def test_width_lane_down_countdown():
    run("width_lane_down_countdown")


# Stepping from x2 to x16 at the default WIDTH_THRESH needs more than 735
# data flits over three load windows (section 8.1)
def test_width_auto():
    run("width_auto", JJ_PACKETS=2000)


# ============================================================================
# Longer random runs and the narrower builds
# ============================================================================


@pytest.mark.long
@pytest.mark.parametrize("build", [DEFAULT, BUILD_8, BUILD_4], ids=["16", "8", "4"])
@pytest.mark.parametrize("load", ["full", "light"])
def test_width_random_long(build, load):
    run("width_random", build, JJ_LOAD=load, JJ_STEPS=25, JJ_PACKETS=2000)


@pytest.mark.long
@pytest.mark.parametrize("build", [BUILD_8, BUILD_4], ids=["8", "4"])
def test_width_returning_skew_builds(build):
    run("width_returning_skew", build)
