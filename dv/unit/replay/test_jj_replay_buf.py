# ============================================================================
# test_jj_replay_buf.py : Replay buffer tests with payload and bank checks
# ============================================================================

import cocotb
import pytest

from replay_bench import Bench
from replay_model import SEQ_SPACE, msg_go_back, msg_selective
from runner import run

SOURCES = [
    "rtl/common/jj_tables_pkg.sv",
    "rtl/common/jj_pkg.sv",
    "rtl/common/jj_clock_gate.sv",
    "rtl/common/jj_sram_sp.sv",
    "rtl/common/jj_sram_sp_chk.sv",
    "rtl/common/jj_peer_if.sv",
    "rtl/common/jj_replay_if.sv",
    "rtl/tx/jj_retry_ctrl.sv",
    "rtl/tx/jj_retry_ctrl_chk.sv",
    "rtl/tx/jj_replay_buf.sv",
    "rtl/tx/jj_replay_buf_chk.sv",
    "dv/unit/replay/tb_jj_replay_buf.sv",
]
DEPTHS = [64, 128, 256]


# ============================================================================
# Payload through every bank, with sleep, collisions and retries
# ============================================================================


@cocotb.test()
async def payload_traffic(dut):
    bench = Bench(dut, payload=True, seed=31)
    await bench.start()
    rng = bench.rng
    for phase in range(16):
        bench.inputs.peer_depth = rng.randrange(3)
        await bench.run(2, link_down=1)
        light = phase % 4 == 0
        bench.peer.header_rate = rng.uniform(0.5, 1.0)
        bench.peer.advance_rate = 1.0 if light else rng.uniform(0.01, 0.4)
        bench.peer.selective_rate = rng.uniform(0.0, 0.3)
        bench.peer.go_back_rate = rng.uniform(0.0, 0.03)
        bench.peer.bad_ack_rate = rng.uniform(0.0, 0.03)
        bench.peer.lag = 0 if light else rng.randrange(min(bench.depth, 64 << bench.inputs.peer_depth))
        bench.new_rate = 0.05 if light else rng.uniform(0.3, 1.0)
        bench.rep_rate = rng.uniform(0.2, 1.0)
        for _ in range(700):
            await bench.cycle(retrain=int(rng.random() < 0.003))
    assert bench.stats["replays"] > 1000, bench.stats
    assert bench.stats["collisions"] > 50, bench.stats
    if bench.depth > 64:
        assert bench.stats["sleeping"] > 2000, bench.stats
    bench.report()


@cocotb.test()
async def payload_wrap_retries(dut):
    bench = Bench(dut, payload=True, seed=32)
    await bench.start()
    bench.peer.advance_rate = 0.2
    bench.peer.selective_rate = 0.1
    bench.peer.go_back_rate = 0.01
    bench.new_rate = 0.9
    bench.rep_rate = 0.8
    await bench.run(4000)
    assert bench.stats["wraps"] >= 2, bench.stats

    # Directed go-back across the wrap
    bench.peer.selective_rate = bench.peer.go_back_rate = 0.0
    bench.peer.advance_rate = 1.0
    bench.new_rate = 1.0
    while bench.model.next_seq != 1000:
        await bench.cycle()
    bench.new_rate = 0.0
    bench.peer.hold_ack = True
    bench.peer.forced = [(1, 999, 0)]
    await bench.run(20)
    start = 1000
    target = (start + 40) % SEQ_SPACE
    bench.new_rate = 1.0
    while bench.model.next_seq != target:
        await bench.cycle()
    bench.new_rate = 0.0
    bench.rep_rate = 1.0
    ack = 999
    bench.replayed.clear()
    bench.peer.forced = [(1, ack, msg_go_back())] + [(1, ack, 0)] * 50 + [(1, ack, msg_selective(3))]
    await bench.settle()
    expected = [(start + i) % SEQ_SPACE for i in range(40)] + [(start + 3) % SEQ_SPACE]
    assert bench.replayed == expected, bench.replayed
    bench.report()


@cocotb.test()
async def reset_mid_traffic(dut):
    bench = Bench(dut, payload=True, seed=33)
    await bench.start()
    bench.peer.advance_rate = 0.2
    bench.peer.selective_rate = 0.15
    bench.peer.go_back_rate = 0.01
    bench.rep_rate = 0.6
    for _ in range(25):
        await bench.run(bench.rng.randint(20, 250))
        if bench.rng.random() < 0.5:
            await bench.reset(bench.rng.randint(1, 3))
        else:
            await bench.run(bench.rng.randint(1, 3), link_down=1)
    bench.report()


@cocotb.test()
async def sleep_all_banks(dut):
    """Every bank sleeps while sleep_all is high with the buffer empty, and
    traffic resumes after it with the payloads checked."""
    bench = Bench(dut, payload=True, seed=34)
    await bench.start()
    bench.peer.selective_rate = 0.1
    bench.peer.go_back_rate = 0.01
    bench.rep_rate = 0.7
    all_banks = (1 << bench.banks) - 1
    for _ in range(6):
        bench.new_rate = 0.9
        bench.peer.advance_rate = 0.3
        await bench.run(bench.rng.randint(100, 400))

        # Drain: no new flits, every header acknowledges all
        bench.new_rate = 0.0
        bench.peer.selective_rate = bench.peer.go_back_rate = bench.peer.bad_ack_rate = 0.0
        bench.peer.advance_rate = 1.0
        bench.peer.lag = 0
        await bench.settle()
        for _ in range(2000):
            model = bench.model
            if model.next_seq == model.oldest and not (model.rep_valid or model.walk_active or model.queue):
                break
            await bench.cycle()
        await bench.cycle()
        assert int(dut.empty.value), "buffer not empty before sleep"

        bench.sleep_all = 1
        await bench.run(2)
        for _ in range(bench.rng.randint(1, 40)):
            await bench.cycle()
            assert int(dut.bank_sleep.value) == all_banks, "bank awake under sleep_all"
            assert int(dut.new_ok.value) == 0, "new flit offered under sleep_all"
        bench.sleep_all = 0
        bench.peer.selective_rate = 0.1
        bench.peer.go_back_rate = 0.01
    bench.report()


# ============================================================================
# pytest items
# ============================================================================


@pytest.mark.parametrize("depth", DEPTHS)
def test_jj_replay_buf(depth):
    run("tb_jj_replay_buf", "test_jj_replay_buf", sources=SOURCES, parameters={"DEPTH": depth})
