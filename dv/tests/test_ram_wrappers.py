import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import kal_sim

CLOCK_NS = 10


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


class Mirror:
    """Words with the bits known to the test, the rest being the array's random start state."""

    def __init__(self, width):
        self.full = (1 << width) - 1
        self.value = {}
        self.known = {}

    def write(self, address, data, mask):
        old = self.value.get(address, 0)
        self.value[address] = (old & ~mask) | (data & mask)
        self.known[address] = self.known.get(address, 0) | mask

    def check(self, address, got, what):
        known = self.known.get(address, 0)
        expected = self.value.get(address, 0)
        assert (got ^ expected) & known == 0, (
            f"{what}: address {address:#x} read {got:#x}, expected {expected:#x} on bits {known:#x}")


# KAL_RAM_1P


def ram_1p_idle(dut):
    dut.i_req.value = 0
    dut.i_we.value = 0
    dut.i_addr.value = 0
    dut.i_wdata.value = 0
    dut.i_wmask.value = 0


@cocotb.test()
async def ram_1p_latency_and_mask(dut):
    ram_1p_idle(dut)
    await start(dut)
    mirror = Mirror(64)
    full = mirror.full
    pending = [None, None]  # reads issued one and two cycles ago
    held = None
    addresses = random.sample(range(2048), 24)

    # Full writes, then masked writes and reads mixed at random, one request per cycle at most.
    plan = [("write", a, random.getrandbits(64), full) for a in addresses]
    for _ in range(600):
        address = random.choice(addresses)
        choice = random.random()
        if choice < 0.3:
            plan.append(("write", address, random.getrandbits(64), random.getrandbits(64)))
        elif choice < 0.85:
            plan.append(("read", address, 0, 0))
        else:
            plan.append(("idle", 0, 0, 0))
    plan += [("idle", 0, 0, 0)] * 3

    reads = 0
    for kind, address, data, mask in plan:
        await FallingEdge(dut.clk)

        done = pending.pop()
        assert int(dut.o_rvalid.value) == (done is not None), "o_rvalid must rise exactly two cycles after a read"
        if done is not None:
            read_address, expected_value, expected_known = done
            got = int(dut.o_rdata.value)
            assert (got ^ expected_value) & expected_known == 0, (
                f"read of {read_address:#x} returned {got:#x}, expected {expected_value:#x}")
            held = got
            reads += 1
        elif held is not None:
            assert int(dut.o_rdata.value) == held, "o_rdata must hold between reads"

        if kind == "write":
            dut.i_req.value = 1
            dut.i_we.value = 1
            dut.i_addr.value = address
            dut.i_wdata.value = data
            dut.i_wmask.value = mask
            mirror.write(address, data, mask)
            pending.insert(0, None)
        elif kind == "read":
            dut.i_req.value = 1
            dut.i_we.value = 0
            dut.i_addr.value = address
            dut.i_wdata.value = random.getrandbits(64)
            dut.i_wmask.value = random.getrandbits(64)
            pending.insert(0, (address, mirror.value[address], mirror.known[address]))
        else:
            ram_1p_idle(dut)
            pending.insert(0, None)
    assert reads > 300


@cocotb.test()
async def ram_1p_mask_bits(dut):
    ram_1p_idle(dut)
    await start(dut)
    full = (1 << 64) - 1
    address = 0x5A5
    for mask in (0x0000_0000_FFFF_FFFF, 0x8000_0000_0000_0001, 0x0123_4567_89AB_CDEF, 0):
        for data, write_mask in ((full, full), (0, mask)):
            await FallingEdge(dut.clk)
            dut.i_req.value = 1
            dut.i_we.value = 1
            dut.i_addr.value = address
            dut.i_wdata.value = data
            dut.i_wmask.value = write_mask
        await FallingEdge(dut.clk)
        dut.i_we.value = 0
        await FallingEdge(dut.clk)
        ram_1p_idle(dut)
        await FallingEdge(dut.clk)
        assert int(dut.o_rvalid.value) == 1
        assert int(dut.o_rdata.value) == full & ~mask, f"mask {mask:#x}: read {int(dut.o_rdata.value):#x}"


def test_kal_ram_1p():
    kal_sim.run("kal_ram_1p", "kal_ram_1p", "test_ram_wrappers", filelists=["kal_ram_1p"], test_filter="ram_1p_")


# KAL_RAM_2P


def ram_2p_idle(dut):
    dut.i_wr_en.value = 0
    dut.i_wr_addr.value = 0
    dut.i_wr_data.value = 0
    dut.i_wr_mask.value = 0
    dut.i_rd_en.value = 0
    dut.i_rd_addr.value = 0


@cocotb.test()
async def ram_2p_latency_and_mask(dut):
    ram_2p_idle(dut)
    await start(dut)
    mirror = Mirror(32)
    addresses = random.sample(range(256), 16)
    for address in addresses:
        await FallingEdge(dut.clk)
        data = random.getrandbits(32)
        dut.i_wr_en.value = 1
        dut.i_wr_addr.value = address
        dut.i_wr_data.value = data
        dut.i_wr_mask.value = mirror.full
        mirror.write(address, data, mirror.full)

    pending = None
    held = None
    reads = 0
    for _ in range(600):
        await FallingEdge(dut.clk)

        assert int(dut.o_rd_valid.value) == (pending is not None), "o_rd_valid must follow a read by one cycle"
        if pending is not None:
            got = int(dut.o_rd_data.value)
            address, expected_value, expected_known = pending
            assert (got ^ expected_value) & expected_known == 0, (
                f"read of {address:#x} returned {got:#x}, expected {expected_value:#x}")
            held = got
            reads += 1
        elif held is not None:
            assert int(dut.o_rd_data.value) == held, "o_rd_data must hold between reads"

        read = random.random() < 0.7
        write = random.random() < 0.5
        read_address = random.choice(addresses)
        write_address = random.choice([a for a in addresses if a != read_address])
        pending = (read_address, mirror.value[read_address], mirror.known[read_address]) if read else None
        dut.i_rd_en.value = int(read)
        dut.i_rd_addr.value = read_address
        dut.i_wr_en.value = int(write)
        dut.i_wr_addr.value = write_address
        data = random.getrandbits(32)
        mask = random.getrandbits(32)
        dut.i_wr_data.value = data
        dut.i_wr_mask.value = mask
        if write:
            mirror.write(write_address, data, mask)
    assert reads > 300


def test_kal_ram_2p():
    kal_sim.run("kal_ram_2p", "kal_ram_2p", "test_ram_wrappers", filelists=["kal_ram_2p"], test_filter="ram_2p_")


# KAL_REGARRAY

REGARRAY_PARAMETERS = {"WIDTH": 13, "DEPTH": 5, "READ_PORTS": 3}


@cocotb.test()
async def regarray_write_and_read(dut):
    width = REGARRAY_PARAMETERS["WIDTH"]
    depth = REGARRAY_PARAMETERS["DEPTH"]
    ports = REGARRAY_PARAMETERS["READ_PORTS"]
    address_w = len(dut.i_rd_addr) // ports
    dut.i_wr_en.value = 0
    dut.i_wr_data.value = 0
    dut.i_rd_addr.value = 0
    await start(dut)

    words = [random.getrandbits(width) for _ in range(depth)]
    await FallingEdge(dut.clk)
    dut.i_wr_en.value = (1 << depth) - 1
    dut.i_wr_data.value = sum(w << (i * width) for i, w in enumerate(words))

    for _ in range(400):
        await FallingEdge(dut.clk)
        stored = int(dut.o_words.value)
        for i in range(depth):
            assert (stored >> (i * width)) & ((1 << width) - 1) == words[i], f"word {i}"

        # Reads are combinational, so a new address shows its word before the next edge.
        read_addresses = [random.randrange(1 << address_w) for _ in range(ports)]
        dut.i_rd_addr.value = sum(a << (p * address_w) for p, a in enumerate(read_addresses))
        await Timer(1, unit="ns")
        data = int(dut.o_rd_data.value)
        for p, address in enumerate(read_addresses):
            expected = words[address] if address < depth else 0
            assert (data >> (p * width)) & ((1 << width) - 1) == expected, f"port {p} address {address}"

        enables = random.getrandbits(depth)
        new_words = [random.getrandbits(width) for _ in range(depth)]
        dut.i_wr_en.value = enables
        dut.i_wr_data.value = sum(w << (i * width) for i, w in enumerate(new_words))
        for i in range(depth):
            if enables >> i & 1:
                words[i] = new_words[i]


def test_kal_regarray():
    kal_sim.run("kal_regarray_w13_d5_r3", "kal_regarray", "test_ram_wrappers", filelists=["kal_regarray"],
                parameters=REGARRAY_PARAMETERS, test_filter="regarray_")
