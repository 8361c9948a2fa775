# ============================================================================
# test_idle.py : Low-power idle tests of the two-end link
# ============================================================================

import pytest

import link_build

DEFAULT = dict(lanes=16, depth_a=256, depth_b=256, classes=4)
SMALL = dict(lanes=4, depth_a=64, depth_b=64, classes=1)
MODEL_CASES = ["model_idle_data_after_request", "model_idle_answer_data", "model_idle_ack_lost",
               "model_idle_cross_refused"]


def run(testcase, build=None, **env):
    link_build.run(testcase, **(build or DEFAULT), module="idle_tests",
                   extra_env={key: str(value) for key, value in env.items()})


@pytest.mark.parametrize("event", ["beat", "tx_wake", "credit", "wake_det", "retrain_req"])
def test_idle_wake(event):
    run("idle_wake", JJ_WAKE=event, JJ_ROUNDS=2)


@pytest.mark.parametrize("end", ["a", "b"])
def test_idle_last_closing_lost(end):
    run("idle_last_closing_lost", JJ_END=end)


@pytest.mark.parametrize("case", MODEL_CASES)
def test_idle_model_case(case):
    run("idle_model_case", JJ_CASE=case)


# The responder repeats IDLE_ACK in every header that rules 1 to 4 leave free
@pytest.mark.parametrize("build", [DEFAULT, SMALL], ids=["16-256-4", "4-64-1"])
def test_idle_ack_headers(build):
    run("idle_ack_headers", build)


def test_idle_nak():
    run("idle_nak")


def test_idle_retry_cross():
    run("idle_retry_cross")


@pytest.mark.parametrize("trigger", ["request", "health"])
def test_idle_retrain_one_asleep(trigger):
    run("idle_retrain_one_asleep", JJ_TRIGGER=trigger)


def test_idle_core_reset():
    run("idle_core_reset")


def test_idle_wake_timeout():
    run("idle_wake_timeout")


def test_scan_clocks():
    run("scan_clocks")


@pytest.mark.parametrize("trigger", ["crc", "request"])
def test_idle_woken_by_retrain(trigger):
    run("idle_woken_by_retrain", JJ_TRIGGER=trigger)


@pytest.mark.long
@pytest.mark.parametrize("event", ["beat", "tx_wake", "credit", "wake_det", "retrain_req"])
def test_idle_wake_long(event):
    run("idle_wake", JJ_WAKE=event, JJ_ROUNDS=12)
