# ============================================================================
# test_width_idle.py : Width changes around low-power idle
# ============================================================================

import pytest

import link_build

DEFAULT = dict(lanes=16, depth_a=256, depth_b=256, classes=4)
BUILD_4 = dict(lanes=4, depth_a=256, depth_b=256, classes=4)


def run(testcase, build=None, **env):
    link_build.run(testcase, **(build or BUILD_4), module="width_idle_tests",
                   extra_env={key: str(value) for key, value in env.items()})


def test_width_idle_round():
    run("width_idle_round")


# The decider of the sweep is each end once, as requester and as responder,
# and the long runs take all four with a wider sweep
@pytest.mark.parametrize("role, end", [("requester", "a"), ("responder", "b")])
def test_width_idle_coincide(role, end):
    run("width_idle_coincide", DEFAULT, JJ_ROLE=role, JJ_END=end, JJ_OFFSETS="-3,-2,-1,0,1,2,3")


@pytest.mark.long
@pytest.mark.parametrize("end", ["a", "b"])
@pytest.mark.parametrize("role", ["requester", "responder"])
def test_width_idle_coincide_long(role, end):
    run("width_idle_coincide", DEFAULT, JJ_ROLE=role, JJ_END=end, JJ_OFFSETS=",".join(map(str, range(-6, 7))))
