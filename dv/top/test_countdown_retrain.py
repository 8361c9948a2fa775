# ============================================================================
# test_countdown_retrain.py : Retrain causes inside a width countdown
# ============================================================================

import pytest

import link_build

BUILDS = {16: dict(lanes=16, depth_a=256, depth_b=256, classes=4),
          8: dict(lanes=8, depth_a=256, depth_b=256, classes=4),
          4: dict(lanes=4, depth_a=256, depth_b=256, classes=4)}


def run(testcase, lanes, **env):
    link_build.run(testcase, **BUILDS[lanes], module="countdown_retrain_tests",
                   extra_env={key: str(value) for key, value in env.items()})


# A trigger from countdown 31 on drops the countdown at once or sends the
# switch slot at the old width, so 13 of the 16 cases of each build fail
@pytest.mark.xfail(strict=False, reason="a retrain trigger inside a countdown is not held until the switch flit")
@pytest.mark.parametrize("lanes", [16, 8, 4])
def test_countdown_retrain(lanes):
    run("countdown_retrain", lanes)
