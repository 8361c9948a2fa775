# ============================================================================
# test_width_idle.py : Width changes around low-power idle
# ============================================================================

import link_build

BUILD_4 = dict(lanes=4, depth_a=256, depth_b=256, classes=4)


def run(testcase, build=None, **env):
    link_build.run(testcase, **(build or BUILD_4), module="width_idle_tests",
                   extra_env={key: str(value) for key, value in env.items()})


def test_width_idle_round():
    run("width_idle_round")

