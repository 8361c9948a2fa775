# ============================================================================
# test_hunt.py : Combined faults and races on the two-end link
# ============================================================================

import pytest

import link_build

DEFAULT = dict(lanes=16, depth_a=256, depth_b=256, classes=4)
BUILD_8 = dict(lanes=8, depth_a=256, depth_b=256, classes=4)
BUILD_4 = dict(lanes=4, depth_a=256, depth_b=256, classes=4)
MIXED = dict(lanes=16, depth_a=64, depth_b=256, classes=4)
SMALL = dict(lanes=4, depth_a=64, depth_b=64, classes=2)
MIXED_8 = dict(lanes=8, depth_a=128, depth_b=64, classes=3)
LANE_BUILDS = [pytest.param(DEFAULT, id="16"), pytest.param(BUILD_8, id="8"), pytest.param(BUILD_4, id="4")]
NARROW_LONG = [pytest.param(DEFAULT, id="16"), pytest.param(BUILD_8, id="8", marks=pytest.mark.long),
               pytest.param(BUILD_4, id="4", marks=pytest.mark.long)]


def run(testcase, build=None, seed=None, **env):
    link_build.run(testcase, **(build or DEFAULT), seed=seed, module="hunt_tests",
                   extra_env={key: str(value) for key, value in env.items()})


def test_hunt_register_race():
    run("hunt_register_race")


WIDTH_FAULTS = ["grant_lost", "request_lost", "returning_drop", "active_drop", "switch_drop", "leaving_down",
                "countdown_crc"]
IDLE_FAULTS = ["request_lost", "requester_drop", "responder_drop", "crc_entry"]


def test_hunt_apb_storm():
    run("hunt_apb_storm")


def test_hunt_apb_storm_8():
    run("hunt_apb_storm", BUILD_8, seed=2)


def test_hunt_apb_storm_4():
    run("hunt_apb_storm", BUILD_4, seed=3)


@pytest.mark.parametrize("build", NARROW_LONG)
def test_hunt_retrain_far_switch(build):
    run("hunt_retrain_far_switch", build)


@pytest.mark.parametrize("build", NARROW_LONG)
def test_hunt_second_retrain(build):
    run("hunt_second_retrain", build)


@pytest.mark.parametrize("fault", WIDTH_FAULTS)
def test_hunt_width_fault(fault):
    run("hunt_width_fault", JJ_FAULT=fault)


@pytest.mark.parametrize("fault", IDLE_FAULTS)
def test_hunt_idle_fault(fault):
    run("hunt_idle_fault", JJ_FAULT=fault)


@pytest.mark.parametrize("build", [DEFAULT, MIXED, MIXED_8], ids=["16-256-4", "16-64-256-4", "8-128-64-3"])
def test_hunt_rx_starve(build):
    run("hunt_rx_starve", build)


@pytest.mark.parametrize("build", [DEFAULT, SMALL, MIXED_8], ids=["16-256-4", "4-64-2", "8-128-64-3"])
def test_hunt_edge_starved(build):
    run("hunt_edge_starved", build)


@pytest.mark.parametrize("build", [DEFAULT, SMALL], ids=["16-256-4", "4-64-2"])
def test_hunt_wrap_retry(build):
    run("hunt_wrap_retry", build)


def test_hunt_abandoned_grant():
    run("hunt_abandoned_grant")


def test_hunt_adv_retrain():
    run("hunt_adv_retrain")


@pytest.mark.parametrize("build", [DEFAULT, SMALL], ids=["16-256-4", "4-64-2"])
def test_hunt_link_en_toggle(build):
    run("hunt_link_en_toggle", build)


def test_hunt_reorder_release():
    run("hunt_reorder_release")


EDGE_BUILDS = [pytest.param(DEFAULT, id="16-256-4"), pytest.param(SMALL, id="4-64-2"),
               pytest.param(MIXED, id="16-64-256-4", marks=pytest.mark.long),
               pytest.param(MIXED_8, id="8-128-64-3", marks=pytest.mark.long)]


@pytest.mark.parametrize("build", EDGE_BUILDS)
def test_hunt_window_edge_retry(build):
    run("hunt_window_edge_retry", build)


def test_hunt_request_cluster():
    run("hunt_request_cluster")


# ============================================================================
# Longer runs and the narrower builds
# ============================================================================


@pytest.mark.long
@pytest.mark.parametrize("build", LANE_BUILDS)
def test_hunt_apb_storm_long(build):
    run("hunt_apb_storm", build, JJ_CYCLES=30000)


@pytest.mark.long
@pytest.mark.parametrize("fault", WIDTH_FAULTS)
@pytest.mark.parametrize("build", LANE_BUILDS[1:])
def test_hunt_width_fault_builds(build, fault):
    run("hunt_width_fault", build, JJ_FAULT=fault)


@pytest.mark.long
@pytest.mark.parametrize("fault", IDLE_FAULTS)
@pytest.mark.parametrize("build", LANE_BUILDS[1:])
def test_hunt_idle_fault_builds(build, fault):
    run("hunt_idle_fault", build, JJ_FAULT=fault)


@pytest.mark.long
@pytest.mark.parametrize("build", [DEFAULT, MIXED], ids=["16-256-4", "16-64-256-4"])
def test_hunt_rx_starve_long(build):
    run("hunt_rx_starve", build, JJ_ROUNDS=10)


@pytest.mark.long
@pytest.mark.parametrize("build", LANE_BUILDS)
def test_hunt_request_cluster_long(build):
    run("hunt_request_cluster", build, JJ_CYCLES=30000)


# A selective RETRY takes the place of countdown 31 at cycle 22067
@pytest.mark.long
def test_hunt_request_cluster_retry_first():
    run("hunt_request_cluster", seed=25, JJ_CYCLES=30000)
