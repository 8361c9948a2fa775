# ============================================================================
# test_link.py : Two-end tests of the link, one simulation each
# ============================================================================

import pytest

import link_build

DEFAULT = dict(lanes=16, depth_a=256, depth_b=256, classes=4)
MIXED = dict(lanes=16, depth_a=64, depth_b=256, classes=4)
SMALL = dict(lanes=4, depth_a=64, depth_b=64, classes=2)


def run(testcase, build=None, **env):
    link_build.run(testcase, **(build or DEFAULT), extra_env={key: str(value) for key, value in env.items()})


# ============================================================================
# Default build
# ============================================================================


@pytest.mark.parametrize("build,width,width_b", [
    pytest.param(DEFAULT, 16, None, id="16-256-4-x16"),
    pytest.param(DEFAULT, 8, None, id="16-256-4-x8"),
    pytest.param(DEFAULT, 4, None, id="16-256-4-x4"),
    pytest.param(DEFAULT, 2, None, id="16-256-4-x2"),
    pytest.param(DEFAULT, 16, 2, id="16-256-4-x16-x2"),
    pytest.param(SMALL, 4, None, id="4-64-2-x4"),
    pytest.param(SMALL, 2, None, id="4-64-2-x2"),
    pytest.param(SMALL, 4, 2, id="4-64-2-x4-x2"),
])
def test_bringup(build, width, width_b):
    extra = {"JJ_WIDTH_B": width_b} if width_b else {}
    run("bringup", build, JJ_WIDTH=width, **extra)


@pytest.mark.parametrize("build", [DEFAULT, SMALL], ids=["16-256-4", "4-64-2"])
def test_core_reset_one_end(build):
    run("core_reset_one_end", build)


def test_register_sweep():
    run("register_sweep")


@pytest.mark.parametrize("width", [16, 8, 4, 2])
def test_traffic(width):
    run("traffic", JJ_WIDTH=width, JJ_PACKETS=150 if width >= 8 else 60)


def test_credit_release_next_cycle():
    run("credit_release_next_cycle")


def test_single_class():
    run("single_class")


def test_fec_correctable():
    run("fec_correctable")


def test_forced_losses():
    run("forced_losses")


def test_retransmit_lost():
    run("retransmit_lost")


@pytest.mark.parametrize("build", [DEFAULT, MIXED], ids=["16-256-4", "16-64-256-4"])
def test_ack_lost_at_window_full(build):
    run("ack_lost_at_window_full", build)


def test_wrap_selective():
    run("wrap_selective")


def test_crc_count_after_retrain():
    run("crc_count_after_retrain")


def test_model_goback_untracked_loss():
    run("goback_untracked_loss")


def test_model_control_request_lost():
    run("control_request_lost")


def test_model_restart_credit():
    run("restart_credit")


def test_model_rx_bypass_read_in_flight():
    run("bypass_read_in_flight")


def test_starved_class():
    run("starved_class")


def test_light_load():
    run("light_load")


def test_bubbles():
    run("bubbles")


def test_rx_stall():
    run("rx_stall")


@pytest.mark.parametrize("which", [
    "a_core",
    "b_core",
    "a_apb",
    "b_apb",
])
def test_reset_alone(which):
    run("reset_alone", JJ_RESET=which)


def test_skew_offsets():
    run("skew_offsets")


# ============================================================================
# Builds of different DEPTH back to back
# ============================================================================


def test_mixed_depth():
    run("mixed_depth", MIXED)


# ============================================================================
# Longer runs and the rest of the parameter range
# ============================================================================


@pytest.mark.long
def test_lossy():
    run("lossy")


def test_idle_sleep_wake():
    run("idle_sleep_wake")


@pytest.mark.long
def test_lane_down():
    run("lane_down")


@pytest.mark.long
def test_long_random():
    run("long_random")


def test_short_random():
    run("short_random")


@pytest.mark.long
@pytest.mark.parametrize("build", [
    dict(lanes=4, depth_a=256, depth_b=256, classes=4),
    dict(lanes=8, depth_a=256, depth_b=256, classes=4),
    dict(lanes=16, depth_a=128, depth_b=64, classes=4),
    dict(lanes=16, depth_a=256, depth_b=256, classes=1),
    dict(lanes=16, depth_a=256, depth_b=256, classes=2),
    dict(lanes=16, depth_a=256, depth_b=256, classes=3),
], ids=lambda build: "-".join(str(value) for value in build.values()))
def test_build_range(build):
    run("bringup", build)
    run("traffic", build, JJ_PACKETS=60)
    for width in (2, 4, 8):
        if width < build["lanes"] and build["classes"] == 4 and build["depth_a"] == 256:
            run("traffic", build, JJ_WIDTH=width, JJ_PACKETS=30)


# ============================================================================
# Measured targets, printed by measure_link.py
# ============================================================================


def test_measure_latency():
    run("measure_latency")


def test_measure_goodput():
    run("measure_goodput")