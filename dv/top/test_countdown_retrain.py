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


# Each retrain cause at countdown 31, 16, 1 and on the switch flit
@pytest.mark.parametrize("lanes", [16, 8, 4])
def test_countdown_retrain(lanes):
    run("countdown_retrain", lanes)
