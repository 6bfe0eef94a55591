import random

import cocotb
from cocotb.triggers import FallingEdge

from wrapper_ports import RAMS, RamPort, start

CYCLES = 3000

async def random_traffic(dut, port, seed):
    rng = random.Random(seed)
    reference = {}
    expected = None
    errors = 0
    reads = 0

    # Addresses cluster in a few hot spots near the row boundaries of
    # the tiled shapes, so row changes and rereads are frequent.
    hot = [0, port.depth - 1, port.depth // 2, 31, 32, 63, 64, 127, 128, 255, 256]
    hot = [a for a in hot if a < port.depth]

    def pick_address():
        if rng.random() < 0.5:
            return rng.choice(hot)
        return rng.randrange(port.depth)

    for _ in range(CYCLES):
        await FallingEdge(dut.clk)
        if expected is not None:
            address, value = expected
            seen = port.signal("rd_data").value
            if not seen.is_resolvable or int(seen) != value:
                errors += 1
                dut._log.error("%s: address %d read %s, expected %#x", port.name, address,
                               seen, value)
            reads += 1
        expected = None

        wr_en = rng.random() < 0.4
        rd_en = rng.random() < 0.5
        wr_addr = pick_address()
        rd_addr = pick_address()
        if port.two_ports:
            if wr_en and rd_en and wr_addr == rd_addr:
                rd_en = False
        else:
            if wr_en and rd_en:
                wr_en = rng.random() < 0.5
                rd_en = not wr_en
            rd_addr = wr_addr if wr_en else rd_addr
        if rd_en and rd_addr not in reference:
            rd_en = False
        wr_data = rng.getrandbits(port.width)

        port.signal("wr_en").value = int(wr_en)
        port.signal("rd_en").value = int(rd_en)
        port.signal("wr_data").value = wr_data
        if port.two_ports:
            port.signal("wr_addr").value = wr_addr
            port.signal("rd_addr").value = rd_addr
        else:
            port.signal("addr").value = wr_addr if wr_en else rd_addr

        if rd_en:
            expected = (rd_addr, reference[rd_addr])
        if wr_en:
            reference[wr_addr] = wr_data

    await FallingEdge(dut.clk)
    port.idle()
    return errors, reads


def make_test(name, two_ports, depth, width, macro, rows, columns):
    async def body(dut):
        await start(dut)
        port = RamPort(dut, name, two_ports, depth, width)

        if macro is not None:
            shape = getattr(getattr(dut, f"u_{name}"), "gen_macro")
            assert shape is not None
            scope = shape.gen_row[0].gen_column[0]
            assert hasattr(scope, macro), f"{name} did not select {macro}"
            assert int(shape.ROWS.value) == rows, f"{name} has {int(shape.ROWS.value)} macro rows"
            assert int(shape.COLUMNS.value) == columns, \
                f"{name} has {int(shape.COLUMNS.value)} macro columns"

        errors, reads = await random_traffic(dut, port, seed=depth * 1000 + width)
        assert reads > CYCLES // 10, f"only {reads} reads checked"
        assert errors == 0, f"{errors} read mismatches"

    body.__name__ = f"random_{name}"
    body.__qualname__ = body.__name__
    return cocotb.test()(body)


for ram in RAMS:
    globals()[f"random_{ram[0]}"] = make_test(*ram)
