import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from wrapper_ports import start as start_ports


async def start(dut):
    await start_ports(dut)
    dut.rst_async_n.value = 0
    await ClockCycles(dut.clk, 3)


@cocotb.test()
async def release_takes_two_edges(dut):
    await start(dut)
    assert int(dut.rst_sync_n.value) == 0

    await FallingEdge(dut.clk)
    dut.rst_async_n.value = 1
    await RisingEdge(dut.clk)
    await Timer(100, unit="ps")
    assert int(dut.rst_sync_n.value) == 0, "released after one edge"
    await RisingEdge(dut.clk)
    await Timer(100, unit="ps")
    assert int(dut.rst_sync_n.value) == 1, "not released after two edges"


@cocotb.test()
async def assertion_is_asynchronous(dut):
    await start(dut)
    dut.rst_async_n.value = 1
    await ClockCycles(dut.clk, 4)
    assert int(dut.rst_sync_n.value) == 1

    await FallingEdge(dut.clk)
    await Timer(300, unit="ps")
    dut.rst_async_n.value = 0
    await Timer(100, unit="ps")
    assert int(dut.rst_sync_n.value) == 0, "reset did not assert without a clock edge"
