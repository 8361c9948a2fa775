# ============================================================================
# test_control.py : Link control corner cases of the two-end link
# ============================================================================

import pytest

import link_build

DEFAULT = dict(lanes=16, depth_a=256, depth_b=256, classes=4)


def run(testcase, **env):
    link_build.run(testcase, **DEFAULT, module="control_tests",
                   extra_env={key: str(value) for key, value in env.items()})


@pytest.mark.parametrize("far", ["timeout", "reset"])
def test_far_down_wait(far):
    run("far_down_wait", JJ_FAR=far)


def test_far_timeout_init_wait():
    run("far_timeout_init_wait")


# Four failures put two into one window of 2 cycles wherever the windows and
# the strobe gap fall
@pytest.mark.parametrize("window, threshold, burst", [(1, 1, 1), (0, 1, 1), (2, 2, 4)],
                         ids=["window1", "window0", "window2"])
def test_crc_short_window(window, threshold, burst):
    run("crc_short_window", JJ_WINDOW=window, JJ_THRESHOLD=threshold, JJ_BURST=burst)


def test_auto_width_dead_lane():
    run("auto_width_dead_lane")


# Repeats of an unanswered request at RETRY_TIMEOUT 0, 1, 2 and 4
@pytest.mark.parametrize("message", ["idle", "width"])
def test_control_repeat_spacing(message):
    run("control_repeat_spacing", JJ_MESSAGE=message)
