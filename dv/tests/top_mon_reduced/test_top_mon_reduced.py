import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top_mon"))

import test_top  # noqa: E402
import topenv  # noqa: E402
from test_top_mon import MON_HIST, MON_COUNT, MON_MARGIN, MON_SEQ, MON_SNR, MON_SSE, VERSION, signal_db  # noqa: E402
from topenv import port_sectors  # noqa: E402

MON_REGISTERS = (MON_SEQ, MON_SSE, MON_COUNT, MON_SNR, MON_MARGIN, *MON_HIST)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_reduced_monitor_reads_zero(dut):
    """Reduced build: VERSION.MON clear, and every monitor register reads zero, unrefused, after a sector."""
    env = await test_top.started(dut, 42)
    assert await env.read(VERSION) == 0x00000100, "VERSION in the reduced build"
    banks = test_top.three_banks()
    banks[0]["mon"].update(margin_thresh=9, signal_db=signal_db(test_top.TARGET))
    await env.commit(0, banks[0])

    plan = test_top.on_bank(banks, 0, seed=60, snr=20.0, lead=2, gap=8)
    await env.send(topenv.sector_rows(plan, 0))
    await env.wait_dones(1)
    await env.wait_beats_for(1, limit=3000)
    port, _ = port_sectors(env.beats)
    assert len(port) == 1 and port[0][-1].status == 0, "sector did not close normally"

    for address in MON_REGISTERS:
        assert await env.read(address) == 0, f"{address:#06x} reads nonzero in the reduced build"
    await test_top.finish(env)
