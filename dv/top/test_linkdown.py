# ============================================================================
# test_linkdown.py : Two-end tests of the link-down stretch
# ============================================================================

import pytest

import link_build

DEFAULT = dict(lanes=16, depth_a=256, depth_b=256, classes=4)
SMALL = dict(lanes=4, depth_a=64, depth_b=64, classes=1)
BUILDS = [pytest.param(SMALL, id="4-64-1"), pytest.param(DEFAULT, id="16-256-4")]


def run(testcase, build, **env):
    link_build.run(testcase, **build, module="linkdown_tests",
                   extra_env={key: str(value) for key, value in env.items()})


@pytest.mark.parametrize("build", BUILDS)
def test_linkdown_framing(build):
    run("linkdown_framing", build)


@pytest.mark.parametrize("case", ["switch", "auto"])
@pytest.mark.parametrize("build", BUILDS)
def test_linkdown_width(build, case):
    run("linkdown_width", build, JJ_CASE=case)
