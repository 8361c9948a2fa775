# ============================================================================
# test_grant.py : Stale width grants, and retrains that meet a width change
# ============================================================================

import pytest

import link_build

BUILDS = {16: dict(lanes=16, depth_a=256, depth_b=256, classes=4),
          8: dict(lanes=8, depth_a=256, depth_b=256, classes=4)}


def run(testcase, lanes, **env):
    link_build.run(testcase, **BUILDS[lanes], module="grant_tests",
                   extra_env={key: str(value) for key, value in env.items()})


# A stale grant that reaches end a after the abandoned width is due again
@pytest.mark.parametrize("lanes", [16, 8])
@pytest.mark.parametrize("change", ["narrow", "widen"])
def test_stale_grant_new_request(lanes, change):
    run("stale_grant_new_request", lanes, JJ_CHANGE=change)


# The granting end retrains before, at and after its grant is stamped
@pytest.mark.parametrize("lanes", [16, 8])
def test_grant_in_flight_retrain(lanes):
    run("grant_in_flight_retrain", lanes)


# A widening dropped while its returning lanes train, at end a's transmit
# port, whose training words must end on a RESEED word
@pytest.mark.parametrize("drop", ["retrain", "linkdown", "framing", "disable", "timeout"])
def test_widening_dropped(drop):
    run("widening_dropped", 16, JJ_DROP=drop)


# LINK_EN of end a written to 0 while every lane of its width trains, at
# each word of a sequence, at end a's transmit port
@pytest.mark.parametrize("lanes", [16, 8])
def test_disable_in_training(lanes):
    run("disable_in_training", lanes)


# A retrain from either end while end b's returning lanes train
@pytest.mark.parametrize("lanes", [16, 8])
def test_retrain_far_widen(lanes):
    run("retrain_far_widen", lanes)
