import cocotb
from link_power import PowerEnv, power_link_up
from jj_link_model import decode_msg
from idle_tests import idle_setup


@cocotb.test()
async def debug_idle(dut):
    env = PowerEnv(dut, beat_mode="packet")
    await power_link_up(env)
    env.checkers["a"].error = lambda text: dut._log.info("CHECK %s", text)
    env.checkers["b"].error = lambda text: dut._log.info("CHECK %s", text)
    for name in "ab":
        def heard(record, name=name):
            kind, fields = decode_msg(record.flit & 0x7FF)
            if kind != "CREDIT" or not record.sealed:
                dut._log.info("%s flit %d cycles %d-%d data %d seq %d %s %s sealed %s lanes %x", name, record.index,
                              record.first_cycle, record.last_cycle, record.data, record.seq, kind, fields,
                              record.sealed, int(env.ends[name].sig["phy_tx_lane_en"].value))
        env.directions[name].tap.listeners.append(heard)
    last = {}
    def lanes(cycle):
        for name in "ab":
            value = (int(env.ends[name].sig["phy_tx_lane_en"].value), int(env.ends[name].sig["phy_rx_lane_en"].value),
                     int(env.ends[name].sig["phy_wake_req"].value))
            if last.get(name) != value:
                dut._log.info("cycle %d end %s tx_lane_en %x rx_lane_en %x wake_req %d", cycle, name, *value)
                last[name] = value
    env.sample(lanes)
    await idle_setup(env)
    await env.cycles(1500)
    dut._log.info("RETRAIN_REQ at b")
    await env.ends["b"].write("CMD", 1)
    await env.cycles(1500)
    dut._log.info("counters a %s", await env.ends["a"].counters())
    dut._log.info("counters b %s", await env.ends["b"].counters())
