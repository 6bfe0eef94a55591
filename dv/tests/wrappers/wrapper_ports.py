import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

# name, two ports, depth, width, expected macro scope or None for flops
RAMS = [
    ("rf_small", True, 16, 12, None),
    ("rf_tiled", True, 160, 70, "gen_32x46"),
    ("rf_exact", True, 128, 64, "gen_128x64"),
    ("rf_wide", True, 12, 400, "gen_32x46"),
    ("sp_small", False, 32, 16, None),
    ("sp_tiled", False, 300, 40, "gen_64x21"),
    ("sp_wide", False, 32, 200, "gen_64x25"),
    ("sp_deep", False, 2048, 39, "gen_2048x39"),
]


class RamPort:
    def __init__(self, dut, name, two_ports, depth, width):
        self.dut = dut
        self.name = name
        self.two_ports = two_ports
        self.depth = depth
        self.width = width

    def signal(self, suffix):
        return getattr(self.dut, f"{self.name}_{suffix}")

    def idle(self):
        self.signal("wr_en").value = 0
        self.signal("rd_en").value = 0
        self.signal("wr_data").value = 0
        if self.two_ports:
            self.signal("wr_addr").value = 0
            self.signal("rd_addr").value = 0
        else:
            self.signal("addr").value = 0


async def start(dut):
    dut.rst_async_n.value = 0
    for name, two_ports, depth, width, _ in RAMS:
        RamPort(dut, name, two_ports, depth, width).idle()
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await RisingEdge(dut.clk)
    dut.rst_async_n.value = 1
