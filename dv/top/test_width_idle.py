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


# The widening after the wake can stamp its first WIDTH_REQ into a flit that
# starts before the returning lanes send their first RESEED = 1. Seen at end a
# as requester and, in the coverage build, at end b as responder.
WIDTH_REQ_EARLY = pytest.mark.xfail(reason="first WIDTH_REQ of the widening after the wake can start on the "
                                           "wire before the returning lanes end a training sequence",
                                    strict=False)


# The decider of the sweep is each end once, as requester and as responder,
# and the long runs take all four with a wider sweep
@WIDTH_REQ_EARLY
@pytest.mark.parametrize("role, end", [("requester", "a"), ("responder", "b")])
def test_width_idle_coincide(role, end):
    run("width_idle_coincide", DEFAULT, JJ_ROLE=role, JJ_END=end, JJ_OFFSETS="-3,-2,-1,0,1,2,3")


@pytest.mark.long
@WIDTH_REQ_EARLY
@pytest.mark.parametrize("end", ["a", "b"])
@pytest.mark.parametrize("role", ["requester", "responder"])
def test_width_idle_coincide_long(role, end):
    run("width_idle_coincide", DEFAULT, JJ_ROLE=role, JJ_END=end, JJ_OFFSETS=",".join(map(str, range(-6, 7))))
