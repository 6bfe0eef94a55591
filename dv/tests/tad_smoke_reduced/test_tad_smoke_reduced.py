import sys
from pathlib import Path

import numpy as np
import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "tad_smoke"))

import test_top  # noqa: E402
from test_top import finish, noiseless, readback, rows_of, started  # noqa: E402
from topenv import IRQ_STATUS, port_sectors  # noqa: E402
from test_tad_smoke import (DATA_BITS, TAD_EVENT, TAD_SECTOR, TAD_WORDS, VERSION, live_bank, plan_of,  # noqa: E402
                            with_samples)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_reduced_build_never_erases(dut):
    """Without the detector a saturated stretch sets no erasure, the registers read zero and the sector closes."""
    env = await started(dut, 33, ready_rate=1.0)
    assert (await env.read(VERSION)) == 0x00000100
    await env.commit(0, live_bank())
    await env.write(IRQ_STATUS, 0xFFFFFFFF)

    clean = readback(noiseless(phase=0.3), DATA_BITS, 5)
    hit = with_samples(clean, 2000, 200, lambda samples: np.full_like(samples, 31))
    await env.send(rows_of([plan_of(hit), plan_of(clean)]))
    await env.wait_beats_for(2, limit=4000)

    statuses = [status for _, status, _ in env.dones]
    assert statuses == [0, 0], f"statuses {[hex(s) for s in statuses]}"
    assert await env.read(TAD_SECTOR) == 0
    assert await env.read(TAD_WORDS) == 0
    assert not (await env.read(IRQ_STATUS)) & TAD_EVENT

    port, _ = port_sectors(env.beats)
    test_top.assert_decodes(port[1], clean.data_bits, "sector after the saturated one")
    await finish(env)
