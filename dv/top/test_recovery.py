# ============================================================================
# test_recovery.py : Late lane losses and restarts in sleep
# ============================================================================

import pytest

import link_build

BUILDS = {"16-256-4": dict(lanes=16, depth_a=256, depth_b=256, classes=4),
          "4-64-1": dict(lanes=4, depth_a=64, depth_b=64, classes=1)}


def run(testcase, build, **env):
    link_build.run(testcase, **BUILDS[build], module="recovery_tests",
                   extra_env={key: str(value) for key, value in env.items()})


@pytest.mark.parametrize("build", ["4-64-1", "16-256-4"])
def test_late_loss_retrain(build):
    run("late_loss_retrain", build)


@pytest.mark.parametrize("build", ["4-64-1", "16-256-4"])
def test_late_loss_wake(build):
    run("late_loss_wake", build)


@pytest.mark.parametrize("build", ["4-64-1", "16-256-4"])
@pytest.mark.parametrize("after", ["retrain", "wake", "train"])
def test_lane_fall_first_flit(after, build):
    run("lane_fall_first_flit", build, JJ_AFTER=after)


@pytest.mark.parametrize("build", ["4-64-1", "16-256-4"])
@pytest.mark.parametrize("restart", ["reset", "link_en"])
def test_restart_in_sleep(restart, build):
    run("restart_in_sleep", build, JJ_RESTART=restart)
