# ============================================================================
# test_retrain.py : Retrain tests of the two-end link
# ============================================================================

import pytest

import link_build

DEFAULT = dict(lanes=16, depth_a=256, depth_b=256, classes=4)
BUILD_4 = dict(lanes=4, depth_a=256, depth_b=256, classes=4)

def run(testcase, build=None, **env):
    link_build.run(testcase, **(build or DEFAULT), module="retrain_tests",
                   extra_env={key: str(value) for key, value in env.items()})


@pytest.mark.parametrize("burst", ["under", "over"])
def test_retrain_crc_burst(burst):
    run("retrain_crc_burst", JJ_BURST=burst)


def test_retrain_crc_burst_skew():
    run("retrain_crc_burst", JJ_BURST="over", JJ_SKEW="words")


def test_retrain_after_drain():
    run("retrain_after_drain")


def test_retrain_silent():
    run("retrain_silent")


@pytest.mark.parametrize("where,phases", [("a", "both"), ("b", "traffic"), ("ab", "traffic")])
def test_retrain_request(where, phases):
    run("retrain_request", JJ_WHERE=where, JJ_PHASES=phases)


# The RETRAIN message fails its CRC, so the far end joins on the training words
def test_retrain_request_lost():
    run("retrain_request", JJ_WHERE="b", JJ_PHASES="traffic", JJ_LOSE=1)


def test_retrain_training_length():
    run("retrain_request", JJ_WHERE="b", JJ_PHASES="quiet", JJ_TRAINING_MIN=1)


# Whole sequences after alignment in TRAIN, RETRAIN and WAKE, on the wire
def test_training_sequences():
    run("training_sequences", JJ_SKEW="both")


# The responder in IDLE_ENTRY wakes or retrains, each end by its own count
@pytest.mark.parametrize("path", ["wake_det", "message"])
def test_retrain_reaches_idle_entry(path):
    run("retrain_reaches_entry", JJ_PATH=path)


def test_retrain_lane_lost():
    run("retrain_lane_lost")


def test_retrain_selective():
    run("retrain_selective")


def test_retrain_goback():
    run("retrain_goback")


def test_retrain_countdown():
    run("retrain_countdown")


# A retrain in a widening from x2 at LANES 4, requested at the transmitting
# end just after countdown 31 and late in the countdown, and at the receiving
# end once it has placed the switch flit
@pytest.mark.parametrize("where, at", [("a", 31), ("a", 8), ("b", 16)], ids=["a-31", "a-8", "b-16"])
def test_retrain_in_countdown(where, at):
    run("retrain_in_countdown", BUILD_4, JJ_WHERE=where, JJ_AT=at)


def test_retrain_window_full():
    run("retrain_window_full")


# ============================================================================
# Longer runs with lane skew and bit offsets
# ============================================================================


@pytest.mark.long
@pytest.mark.parametrize("testcase,options", [
    ("retrain_crc_burst", dict(JJ_BURST="over")),
    ("retrain_request", dict(JJ_WHERE="a", JJ_PHASES="both")),
    ("retrain_request", dict(JJ_WHERE="b", JJ_PHASES="both")),
    ("retrain_request", dict(JJ_WHERE="ab", JJ_PHASES="both")),
    ("retrain_selective", {}),
    ("retrain_goback", {}),
    ("retrain_countdown", {}),
    ("retrain_window_full", {}),
], ids=["crc_burst", "request_a", "request_b", "request_ab", "selective", "goback", "countdown", "window_full"])
def test_retrain_skew_long(testcase, options):
    run(testcase, JJ_SKEW="both", JJ_TRAINING_MIN=1, **options)
