import cocotb
from cocotb.triggers import FallingEdge

import topenv
from test_top import finish, on_bank, rows_of, started, three_banks


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_drained_bank_idle_ten_cycles_after_sector_done(dut):
    """Banks 0 then 1: bank 0 stays draining until ten cycles after its sector done, then is idle."""
    env = await started(dut, 16)
    banks = three_banks()
    for index in range(2):
        await env.commit(index, banks[index])
    plans = [on_bank(banks, bank, seed=70 + bank, lead=1, gap=4) for bank in range(2)]
    states = []

    # the bank state is read inside the block, one sample a cycle
    async def watch():
        while True:
            await FallingEdge(dut.clk)
            states.append((int(dut.fmt_sector_done.value), int(dut.u_top.u_cfg.bank_state.value) & 3))

    watcher = cocotb.start_soon(watch())
    dones = len(env.dones)
    await env.send(rows_of(plans))
    await env.wait_dones(dones + 2)
    await env.cycles(20)
    watcher.cancel()
    done = next(index for index, (pulse, _) in enumerate(states) if pulse)
    idle = next(index for index in range(done, len(states)) if states[index][1] == topenv.IDLE)
    assert all(state == topenv.DRAINING for _, state in states[done:idle]), "bank 0 left draining early"
    assert idle - done == 10, f"bank 0 idle {idle - done} cycles after its sector done, expected 10"
    await finish(env)
