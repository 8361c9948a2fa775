# ============================================================================
# test_jj_retry_ctrl.py : Retry controller tests against the cycle model
# ============================================================================

import cocotb
import pytest

from replay_bench import Bench
from replay_model import SEQ_SPACE, diff, msg_go_back, msg_selective
from runner import SimulationFailed, run

SOURCES = [
    "rtl/common/jj_tables_pkg.sv",
    "rtl/common/jj_pkg.sv",
    "rtl/common/jj_clock_gate.sv",
    "rtl/tx/jj_retry_ctrl.sv",
    "rtl/tx/jj_retry_ctrl_chk.sv",
]
DEPTHS = [64, 128, 256]


# ============================================================================
# Helpers
# ============================================================================


async def fill_to(bench, target, ack_hold=True):
    """Send new flits until N reaches target, the peer ACK held still."""
    bench.peer.hold_ack = ack_hold
    bench.new_rate = 1.0
    for _ in range(4 * SEQ_SPACE):
        if bench.model.next_seq == target:
            break
        await bench.cycle()
    assert bench.model.next_seq == target, f"N stuck at {bench.model.next_seq}"
    bench.new_rate = 0.0


def header_list(*headers):
    return [(1, ack % SEQ_SPACE, msg) for ack, msg in headers]


# ============================================================================
# Window
# ============================================================================


@cocotb.test()
async def window_fill(dut):
    bench = Bench(dut, seed=11)
    await bench.start()
    for code in (0, 1, 2):
        bench.inputs.peer_depth = code
        await bench.run(3, link_down=1)
        window = min(bench.depth, 64 << code)

        # No ACK progress, so exactly one window of flits leaves
        bench.peer.hold_ack = True
        bench.new_rate = 1.0
        start = bench.stats["new"]
        await bench.run(window + 40)
        assert bench.stats["new"] - start == window
        assert int(dut.window_full.value) == 1 and int(dut.new_ok.value) == 0

        # Full ACK frees every entry
        bench.new_rate = 0.0
        bench.peer.hold_ack = False
        bench.peer.advance_rate = 1.0
        await bench.run(20)
        assert int(dut.empty.value) == 1 and int(dut.window_full.value) == 0
    bench.report()


@cocotb.test()
async def ack_stall(dut):
    bench = Bench(dut, seed=10)
    await bench.start()

    # The ACK stops for a long time at window full. There is no ACK timer,
    # so nothing is resent and the flits leave once the ACK moves again.
    bench.peer.header_rate = 1.0
    await fill_to(bench, min(bench.depth, 256))
    bench.new_rate = 1.0
    await bench.run(3000)
    assert bench.stats["replays"] == 0 and bench.stats["go_backs"] == 0
    assert int(dut.window_full.value) == 1
    bench.peer.hold_ack = False
    bench.peer.advance_rate = 0.5
    await bench.run(200)
    assert bench.stats["replays"] == 0 and bench.stats["new"] > min(bench.depth, 256)
    bench.report()


# ============================================================================
# ACK processing
# ============================================================================


@cocotb.test()
async def ack_wrap(dut):
    bench = Bench(dut, seed=12)
    await bench.start()
    bench.peer.advance_rate = 0.3
    bench.new_rate = 0.9
    await bench.run(3000)
    assert bench.stats["wraps"] >= 2, bench.stats

    bench.new_rate = 0.0
    bench.peer.advance_rate = 1.0
    await bench.run(40)
    assert int(dut.empty.value) == 1
    bench.report()


@cocotb.test()
async def stale_acks(dut):
    bench = Bench(dut, seed=13)
    await bench.start()

    # Directed: U = 10, N = 20
    await fill_to(bench, 20)
    bench.peer.forced = header_list((9, 0))
    await bench.run(4)
    assert bench.model.oldest == 10

    # A RETRY beside a stale ACK still acts, against U
    bench.peer.forced = header_list((5, msg_go_back()), (9, 0))
    await bench.settle()
    bench.peer.forced = header_list((3, msg_selective(10)), (700, msg_selective(20)), (9, 0))
    await bench.settle()
    assert bench.replayed == list(range(10, 20)) + [14]
    assert bench.stats["protocol"] == 3 and bench.model.oldest == 10

    before = bench.stats["protocol"]
    bench.peer.forced = header_list((5, 0), (8, 0), (20, 0), (500, 0), (9, 0), (19, 0))
    await bench.run(10)
    assert bench.stats["protocol"] - before == 4
    assert bench.model.oldest == 20 and int(dut.empty.value) == 1

    # Random mix of good and bad ACKs
    bench.peer.hold_ack = False
    bench.peer.bad_ack_rate = 0.15
    bench.peer.advance_rate = 0.3
    bench.new_rate = 0.8
    await bench.run(2500)
    assert bench.stats["stale_acks"] > 100, bench.stats
    bench.report()


# ============================================================================
# Selective retries
# ============================================================================


@cocotb.test()
async def selective_wrap(dut):
    bench = Bench(dut, seed=14)
    await bench.start()
    bench.peer.advance_rate = 0.5
    bench.new_rate = 0.9
    for _ in range(6 * SEQ_SPACE):
        if diff(bench.model.next_seq, 990) < 10:
            break
        await bench.cycle()
    bench.peer.forced = header_list(((bench.model.next_seq - 1), 0))
    await bench.run(3)

    # The window now spans the wrap to 0
    await fill_to(bench, (bench.model.next_seq + min(bench.depth, 256) - 8) % SEQ_SPACE)
    assert bench.model.next_seq < 300
    bench.peer.hold_ack = True
    bench.peer.selective_rate = 0.4
    bench.rep_rate = 0.7
    await bench.run(800)
    assert any(seq >= 990 for seq in bench.replayed), bench.replayed
    assert any(seq < 100 for seq in bench.replayed), bench.replayed
    bench.report()


@cocotb.test()
async def duplicate_requests(dut):
    bench = Bench(dut, seed=15)
    await bench.start()
    await fill_to(bench, 40)
    ack = 9
    bench.peer.forced = header_list((ack, 0))
    await bench.run(3)

    # Requests repeat while the builder holds the first replay. A request
    # for the offered flit queues it again, because it is no longer queued.
    bench.rep_rate = 0.0
    requests = [5, 5, 7, 5, 7, 7, 12, 5, 12]
    bench.peer.forced = header_list(*[(ack, msg_selective(offset)) for offset in requests])
    await bench.run(len(requests) + 4)
    assert len(bench.model.queue) == 3
    bench.rep_rate = 1.0
    await bench.settle()
    assert bench.replayed == [ack + 1 + offset for offset in (5, 7, 5, 12)]

    # Past N - 1 is ignored
    before = bench.stats["protocol"]
    bench.peer.forced = header_list((ack, msg_selective(30)), (ack, msg_selective(29)))
    await bench.settle()
    assert bench.stats["protocol"] == before
    assert bench.replayed[-1] == 39 and 40 not in bench.replayed
    bench.report()


@cocotb.test()
async def queue_overflow(dut):
    bench = Bench(dut, seed=16)
    await bench.start()
    await fill_to(bench, 60)
    bench.rep_rate = 0.0
    bench.peer.forced = header_list(*[(19, msg_selective(offset)) for offset in range(12)])
    await bench.run(16)
    assert bench.stats["overflows"] == 3
    bench.rep_rate = 1.0
    await bench.settle()
    assert bench.replayed == list(range(20, 29))
    bench.report()


# ============================================================================
# Go-back
# ============================================================================


@cocotb.test()
async def go_back_repeated(dut):
    bench = Bench(dut, seed=17)
    await bench.start()
    await fill_to(bench, 50)
    bench.rep_rate = 1.0

    # A repeated request after the walk resends the same run again
    bench.peer.forced = header_list((29, msg_go_back()))
    await bench.settle()
    bench.peer.forced = header_list((29, msg_go_back()))
    await bench.settle()
    assert bench.replayed == list(range(30, 50)) * 2

    # A request during the walk restarts it from the new ACK + 1
    bench.replayed.clear()
    bench.peer.forced = header_list((29, msg_go_back()), (29, 0), (29, 0), (29, 0), (31, msg_go_back()))
    await bench.settle()
    assert bench.replayed[:3] == [30, 31, 32]
    assert bench.replayed[-18:] == list(range(32, 50))
    assert bench.stats["go_backs"] == 4
    bench.report()


@cocotb.test()
async def go_back_with_acks(dut):
    bench = Bench(dut, seed=18)
    await bench.start()
    await fill_to(bench, 60)
    bench.rep_rate = 0.6

    # ACKs overtake the walk, which skips the freed entries
    bench.peer.forced = header_list((9, msg_go_back()), (9, 0), (20, 0), (21, 0), (40, 0), (41, 0))
    await bench.settle()
    assert bench.replayed[0] == 10
    assert all(seq > 40 for seq in bench.replayed[-10:])
    assert len(bench.replayed) < 50

    # Random go-back, selective and ACK traffic
    bench.peer.hold_ack = False
    bench.peer.advance_rate = 0.1
    bench.peer.go_back_rate = 0.02
    bench.peer.selective_rate = 0.1
    bench.new_rate = 0.7
    await bench.run(4000)
    assert bench.stats["go_backs"] > 20
    bench.report()


# ============================================================================
# Banks
# ============================================================================


@cocotb.test()
async def bank_collisions(dut):
    bench = Bench(dut, seed=19)
    await bench.start()
    bench.peer.advance_rate = 0.1
    bench.peer.selective_rate = 0.3
    bench.peer.go_back_rate = 0.01
    bench.new_rate = 1.0
    bench.rep_rate = 0.5
    await bench.run(4000)
    assert bench.stats["collisions"] > 20, bench.stats
    bench.report()


@cocotb.test()
async def bank_sleep(dut):
    bench = Bench(dut, seed=20)
    await bench.start()
    bench.peer.header_rate = 1.0
    bench.peer.advance_rate = 1.0
    bench.new_rate = 0.05
    await bench.run(4000)
    if bench.depth > 64:
        assert bench.stats["sleeping"] > 3000, bench.stats
    bench.report()


# ============================================================================
# Resets and link events
# ============================================================================


@cocotb.test()
async def reset_mid_traffic(dut):
    bench = Bench(dut, seed=21)
    await bench.start()
    bench.peer.advance_rate = 0.2
    bench.peer.selective_rate = 0.1
    bench.peer.go_back_rate = 0.01
    bench.rep_rate = 0.6
    for _ in range(30):
        await bench.run(bench.rng.randint(20, 250))
        event = bench.rng.choice(["rst", "link_down", "retrain"])
        if event == "rst":
            await bench.reset(bench.rng.randint(1, 3))
        elif event == "link_down":
            bench.inputs.peer_depth = bench.rng.randrange(3)
            await bench.run(bench.rng.randint(1, 3), link_down=1)
        else:
            await bench.cycle(retrain=1)
    bench.report()


@cocotb.test()
async def random_traffic(dut):
    bench = Bench(dut, seed=22)
    await bench.start()
    rng = bench.rng
    for phase in range(12):
        bench.inputs.peer_depth = rng.randrange(3)
        window = min(bench.depth, 64 << bench.inputs.peer_depth)
        await bench.run(2, link_down=1)

        # Every third phase runs without retries against a long round trip
        retries = phase % 3 != 0
        bench.peer.header_rate = rng.uniform(0.3, 1.0)
        bench.peer.advance_rate = rng.uniform(0.005, 0.5)
        bench.peer.selective_rate = rng.uniform(0.0, 0.3) * retries
        bench.peer.go_back_rate = rng.uniform(0.0, 0.03) * retries
        bench.peer.bad_ack_rate = rng.uniform(0.0, 0.05)
        bench.peer.bad_offset_rate = rng.uniform(0.0, 0.1)
        bench.peer.lag = rng.randrange(window) if retries else window - 4
        bench.new_rate = rng.uniform(0.1, 1.0) if retries else 1.0
        bench.rep_rate = rng.uniform(0.2, 1.0)
        for _ in range(600):
            await bench.cycle(retrain=int(rng.random() < 0.002))
    assert bench.stats["window_full"] > 100, bench.stats
    bench.report()


# ============================================================================
# pytest items
# ============================================================================


@pytest.mark.parametrize("depth", DEPTHS)
def test_jj_retry_ctrl(depth):
    run("jj_retry_ctrl", "test_jj_retry_ctrl", sources=SOURCES, parameters={"DEPTH": depth})


@pytest.mark.parametrize(
    "testcase, assertion",
    [
        ("take_without_ok", "new_take_allowed"),
        ("take_without_offer", "rep_take_allowed"),
    ],
)
def test_jj_retry_ctrl_chk(testcase, assertion):
    with pytest.raises(SimulationFailed) as failure:
        run("jj_retry_ctrl", "replay_chk_cases", sources=SOURCES, parameters={"DEPTH": 64}, testcase=testcase)
    assert assertion in failure.value.log.read_text()
