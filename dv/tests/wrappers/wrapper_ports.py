import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

# name, two ports, depth, width, expected macro scope or None for flops, macro rows and columns
# The fewest macros win and the smaller area breaks a tie (rf_wide, sp_tiled, sp_wide).
RAMS = [
    ("rf_small", True, 16, 12, None, 0, 0),
    ("rf_tiled", True, 160, 70, "gen_128x64", 2, 2),
    ("rf_exact", True, 128, 64, "gen_128x64", 1, 1),
    ("rf_wide", True, 12, 400, "gen_64x64", 1, 7),
    ("rf_decision", True, 160, 224, "gen_128x64", 2, 4),
    ("sp_small", False, 32, 16, None, 0, 0),
    ("sp_tiled", False, 300, 40, "gen_256x256", 2, 1),
    ("sp_wide", False, 32, 200, "gen_64x256", 1, 1),
    ("sp_deep", False, 2048, 39, "gen_2048x39", 1, 1),
    ("sp_buffer", False, 2576, 226, "gen_256x256", 11, 1),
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
    for name, two_ports, depth, width, *_ in RAMS:
        RamPort(dut, name, two_ports, depth, width).idle()
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await RisingEdge(dut.clk)
    dut.rst_async_n.value = 1
