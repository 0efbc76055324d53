import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, SimTimeoutError, with_timeout
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

import kal_sim

CLOCK_NS = 10
HANDSHAKE_CYCLES = 1000  # longest wait for one AXI4-Lite handshake or response

# REGISTER MAP OF THE SPECIFICATION
RO, RW, W1C, WC, CTRL = "RO", "RW", "W1C", "WC", "CTRL"

# name: (offset, access, reset, writable mask, inclusive range of the field or None)
REGISTERS = {
    "ID": (0x000, RO, 0x4B414C4D, 0, None),
    "VERSION": (0x004, RO, 0x00010001, 0, None),
    "CTRL": (0x008, CTRL, 0, 0x1, None),
    "STATUS": (0x00C, RO, 0, 0, None),
    "IRQ_STATUS": (0x010, W1C, 0, 0xBFF, None),
    "IRQ_ENABLE": (0x014, RW, 0, 0xBFF, None),
    "SLOT_TICK_COUNT": (0x018, RO, 0, 0, None),
    "DEADLINE_TICKS": (0x020, RW, 1, 0xF, (1, 15)),
    "WAIT_TICKS": (0x024, RW, 2, 0xF, (1, 15)),
    "METRIC_THR": (0x028, RW, 512, 0xFFFF, None),
    "ERASE_THR": (0x02C, RW, 1, 0x3FFF, None),
    "NORM_TARGET": (0x030, RW, 8, 0x1F, (1, 31)),
    "SHADOW_MARGIN": (0x034, RW, 16, 0xFFF, None),
    "HIGH_BASE_LO": (0x040, RW, 0, 0xFFFFFFC0, None),
    "HIGH_BASE_HI": (0x044, RW, 0, 0xFF, None),
    "HIGH_SIZE": (0x048, RW, 4, 0xF, (1, 12)),
    "HIGH_PRODUCER": (0x04C, RW, 0, 0xFFF, None),
    "HIGH_CONSUMER": (0x050, RO, 0, 0, None),
    "LOW_BASE_LO": (0x060, RW, 0, 0xFFFFFFC0, None),
    "LOW_BASE_HI": (0x064, RW, 0, 0xFF, None),
    "LOW_SIZE": (0x068, RW, 4, 0xF, (1, 12)),
    "LOW_PRODUCER": (0x06C, RW, 0, 0xFFF, None),
    "LOW_CONSUMER": (0x070, RO, 0, 0, None),
    "BANK0_STATUS": (0x080, RO, 0, 0, None),
    "BANK1_STATUS": (0x084, RO, 0, 0, None),
    "FETCH_ERR_INFO": (0x090, RO, 0, 0, None),
    "FETCH_ERR_ADDR_LO": (0x094, RO, 0, 0, None),
    "FETCH_ERR_ADDR_HI": (0x098, RO, 0, 0, None),
    "RESULT_ERR_ADDR_LO": (0x09C, RO, 0, 0, None),
    "RESULT_ERR_ADDR_HI": (0x0A0, RO, 0, 0, None),
    "ATTEMPT_CYCLES_LAST": (0x0B0, RO, 0, 0, None),
    "ATTEMPT_CYCLES_MAX": (0x0B4, WC, 0, 0, None),
    "JOB_CYCLES_LAST": (0x0B8, RO, 0, 0, None),
    "DROPPED_BEATS": (0x0BC, WC, 0, 0, None),
}
ERR_CAUSES = ["FETCH_ERROR", "AXI_ERROR", "RESULT_ERROR", "OVERFLOW", "WATCHDOG", "MALFORMED", "STALE_SLOT",
              "DEADLINE"]
for cause_index, cause in enumerate(ERR_CAUSES):
    REGISTERS[f"ERR_COUNT_{cause}"] = (0x0C0 + 4 * cause_index, WC, 0, 0, None)

IRQ_BITS = {"DONE_HIGH": 0, "DONE_LOW": 1, "FETCH_ERROR": 2, "AXI_ERROR": 3, "RESULT_ERROR": 4, "OVERFLOW": 5,
            "WATCHDOG": 6, "MALFORMED": 7, "STALE_SLOT": 8, "DEADLINE": 9, "ABORT_DONE": 11}
IRQ_ALL = 0xBFF
RESERVED_BIT = 10  # cause bit and counter of the former job status UNSUPPORTED
RESERVED_COUNTER = 0x0E0
JOB_OK, JOB_MALFORMED, JOB_STALE_SLOT, JOB_AXI_ERROR, JOB_ABORTED, JOB_RESERVED = range(6)
BANK_READY = 2
ERR_COUNT_MAX = 0xFFFF

# Every side input of kal_regs and its idle value
SIDE_INPUTS = ["i_slot_tick", "i_abort_done", "i_consumer_step", "i_busy", "i_running", "i_waiting", "i_uci_active",
               "i_llr_active", "i_job_retire", "i_job_ring", "i_job_status", "i_job_deadline", "i_job_cycles",
               "i_job_result_error", "i_job_result_error_addr", "i_fetch_error", "i_fetch_error_ring",
               "i_fetch_error_index", "i_fetch_error_addr", "i_attempt_end", "i_attempt_cycles", "i_attempt_watchdog",
               "i_llr_drop", "i_llr_overflow", "i_bank_fill", "i_bank_done", "i_bank_state", "i_bank_slot",
               "i_bank_in_use", "i_bank_cces", "i_wait_start", "i_wait_stop"]
AXIL_INPUTS = ["s_axil_awaddr", "s_axil_awprot", "s_axil_awvalid", "s_axil_wdata", "s_axil_wstrb", "s_axil_wvalid",
               "s_axil_bready", "s_axil_araddr", "s_axil_arprot", "s_axil_arvalid", "s_axil_rready"]
READY_VALID_OUTPUTS = ["s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid", "o_irq"]


def merge_bytes(old, new, strb):
    mask = sum(0xFF << (8 * i) for i in range(4) if strb >> i & 1)
    return (old & ~mask) | (new & mask)


class RegModel:
    """Expected values of the RW registers, from the register map of the specification."""

    def __init__(self):
        self.values = {name: spec[2] for name, spec in REGISTERS.items() if spec[1] == RW}
        self.enable = 0
        self.busy = 0

    def write(self, name, data, strb):
        offset, access, _, mask, value_range = REGISTERS[name]
        if access != RW:
            return
        ring = name.split("_")[0] if name.startswith(("HIGH_", "LOW_")) else None
        if ring and name.endswith(("BASE_LO", "BASE_HI", "SIZE")) and (self.enable or self.busy):
            return
        value = merge_bytes(self.values[name], data, strb) & mask
        if value_range and not value_range[0] <= value <= value_range[1]:
            return
        if name.endswith("PRODUCER") and value >> self.values[f"{ring}_SIZE"]:
            return
        self.values[name] = value
        if name.endswith("SIZE"):
            self.values[f"{ring}_PRODUCER"] = 0


# DRIVERS


def idle_inputs(dut):
    for name in SIDE_INPUTS + AXIL_INPUTS:
        getattr(dut, name).value = 0


async def start(dut):
    idle_inputs(dut)
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def make_master(dut):
    return AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False)


async def bounded(access, label):
    """Awaits one register access, failing when its handshakes take more than HANDSHAKE_CYCLES."""
    try:
        return await with_timeout(access, HANDSHAKE_CYCLES * CLOCK_NS, "ns")
    except SimTimeoutError:
        raise AssertionError(f"{label}: no AXI4-Lite response within {HANDSHAKE_CYCLES} cycles") from None


async def read(master, offset):
    return await bounded(master.read_dword(offset), f"read of 0x{offset:03x}")


async def write(master, offset, value):
    await bounded(master.write_dword(offset, value), f"write of 0x{offset:03x}")


async def write_bytes(master, offset, data, strb):
    """Write the strobed bytes of data; the strobes must be contiguous for the master."""
    lanes = [i for i in range(4) if strb >> i & 1]
    first, last = lanes[0], lanes[-1]
    assert lanes == list(range(first, last + 1))
    await bounded(master.write(offset + first, data.to_bytes(4, "little")[first:last + 1]), f"write of 0x{offset:03x}")


async def raw_write(dut, offset, data, strb=0xF, in_write_cycle=None):
    """Write with a hand-driven channel and run in_write_cycle in the cycle the write takes effect."""
    await FallingEdge(dut.clk)
    dut.s_axil_awaddr.value = offset
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = data
    dut.s_axil_wstrb.value = strb
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 0
    aw_pending = w_pending = True
    waited = 0
    while aw_pending or w_pending:
        waited += 1
        assert waited <= HANDSHAKE_CYCLES, f"write of 0x{offset:03x}: awready or wready low for {waited} cycles"
        aw_fire = aw_pending and int(dut.s_axil_awready.value) == 1
        w_fire = w_pending and int(dut.s_axil_wready.value) == 1
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if aw_fire:
            dut.s_axil_awvalid.value = 0
            aw_pending = False
        if w_fire:
            dut.s_axil_wvalid.value = 0
            w_pending = False
    undo = in_write_cycle() if in_write_cycle else None
    await FallingEdge(dut.clk)
    if undo:
        undo()
    assert int(dut.s_axil_bvalid.value) == 1, "write response one cycle after the write"
    assert int(dut.s_axil_bresp.value) == 0
    dut.s_axil_bready.value = 1
    await FallingEdge(dut.clk)
    dut.s_axil_bready.value = 0
    assert int(dut.s_axil_bvalid.value) == 0


async def raw_read(dut, offset):
    await FallingEdge(dut.clk)
    dut.s_axil_araddr.value = offset
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    for waited in range(HANDSHAKE_CYCLES + 1):
        if int(dut.s_axil_arready.value):
            break
        assert waited < HANDSHAKE_CYCLES, f"read of 0x{offset:03x}: arready low for {waited} cycles"
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    for waited in range(HANDSHAKE_CYCLES + 1):
        if int(dut.s_axil_rvalid.value):
            break
        assert waited < HANDSHAKE_CYCLES, f"read of 0x{offset:03x}: no rvalid {waited} cycles after the address"
        await FallingEdge(dut.clk)
    assert int(dut.s_axil_rresp.value) == 0
    value = int(dut.s_axil_rdata.value)
    await FallingEdge(dut.clk)
    dut.s_axil_rready.value = 0
    return value


class RawMaster:
    """Hand-driven AXI4-Lite manager for tests that need exact cycles; never mixed with AxiLiteMaster in a test."""

    def __init__(self, dut):
        self.dut = dut

    async def read_dword(self, offset):
        return await raw_read(self.dut, offset)

    async def write_dword(self, offset, value, strb=0xF, in_write_cycle=None):
        await raw_write(self.dut, offset, value, strb, in_write_cycle)


def drive(dut, **values):
    """Set side inputs now and return a function that puts them back to idle."""
    for name, value in values.items():
        getattr(dut, name).value = value

    def undo():
        for name in values:
            getattr(dut, name).value = 0

    return undo


async def pulse(dut, **values):
    await FallingEdge(dut.clk)
    undo = drive(dut, **values)
    await FallingEdge(dut.clk)
    undo()


async def check_registers(master, expected, label):
    for name, value in expected.items():
        got = await read(master, REGISTERS[name][0])
        assert got == value, f"{label}: {name} reads {got:#x}, expected {value:#x}"


def reset_values():
    return {name: spec[2] for name, spec in REGISTERS.items()}


# RESET


@cocotb.test()
async def regs_reset_alone(dut):
    """Ready and valid outputs stay low through reset, and every register reads its reset value after it."""
    idle_inputs(dut)
    dut.rst_n.value = 0
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    dut.s_axil_arvalid.value = 1
    dut.s_axil_wstrb.value = 0xF
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    await ReadOnly()
    for _ in range(6):
        for name in READY_VALID_OUTPUTS:
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        await FallingEdge(dut.clk)
        await ReadOnly()
    await FallingEdge(dut.clk)
    idle_inputs(dut)
    dut.rst_n.value = 1

    master = make_master(dut)
    await check_registers(master, reset_values(), "after reset")


@cocotb.test()
async def regs_first_cycle_after_reset(dut):
    """A write and a read presented during reset complete at the first clock edge after reset."""
    await start(dut)
    await raw_write(dut, REGISTERS["METRIC_THR"][0], 0x1234)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.s_axil_awaddr.value = REGISTERS["ERASE_THR"][0]
    dut.s_axil_wdata.value = 0x2A5
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    dut.s_axil_araddr.value = REGISTERS["METRIC_THR"][0]
    dut.s_axil_arvalid.value = 1
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    for name in ["s_axil_awready", "s_axil_wready", "s_axil_arready"]:
        assert int(getattr(dut, name).value) == 1, f"{name} low in the first cycle after reset"
    await FallingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.s_axil_arvalid.value = 0
    await ReadOnly()
    assert int(dut.s_axil_rvalid.value) == 1
    assert int(dut.s_axil_rdata.value) == 512, "read in the first cycle returns the reset value"
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.s_axil_bvalid.value) == 1
    await FallingEdge(dut.clk)
    dut.s_axil_bready.value = 0
    dut.s_axil_rready.value = 0
    assert await raw_read(dut, REGISTERS["ERASE_THR"][0]) == 0x2A5


@cocotb.test()
async def regs_reset_mid_traffic(dut):
    """Reset between the address and data handshakes of a write drops the address and restores every register."""
    await start(dut)
    master = RawMaster(dut)
    for name in ["IRQ_ENABLE", "METRIC_THR", "HIGH_BASE_LO", "LOW_SIZE", "DEADLINE_TICKS"]:
        await write(master, REGISTERS[name][0], 0x5)
    await pulse(dut, i_fetch_error=1, i_fetch_error_index=7, i_fetch_error_addr=0x12_3456_7880, i_slot_tick=1)

    await FallingEdge(dut.clk)
    dut.s_axil_awaddr.value = REGISTERS["NORM_TARGET"][0]
    dut.s_axil_awvalid.value = 1
    await FallingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.s_axil_wdata.value = 0x3
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    await ReadOnly()
    assert int(dut.s_axil_wready.value) == 1
    await FallingEdge(dut.clk)
    dut.s_axil_wvalid.value = 0
    await ClockCycles(dut.clk, 4, rising=False)
    await ReadOnly()
    assert int(dut.s_axil_bvalid.value) == 0, "a write completed with an address taken before reset"

    # The held data pairs with the next address
    await FallingEdge(dut.clk)
    dut.s_axil_awaddr.value = REGISTERS["WAIT_TICKS"][0]
    dut.s_axil_awvalid.value = 1
    await FallingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.s_axil_bready.value = 0

    expected = reset_values()
    expected["WAIT_TICKS"] = 3
    await check_registers(master, expected, "after reset in mid-traffic")


# ACCESS TYPES


@cocotb.test()
async def regs_access_types(dut):
    """Every register keeps to its access type under writes of all ones and all zeros."""
    await start(dut)
    master = make_master(dut)
    model = RegModel()
    for pattern in (0xFFFFFFFF, 0x00000000, 0xA5A5A5A5):
        for name, (offset, access, _, _, _) in REGISTERS.items():
            if access == CTRL:
                continue
            await write(master, offset, pattern)
            model.write(name, pattern, 0xF)
        expected = reset_values()
        expected.update(model.values)
        await check_registers(master, expected, f"pattern {pattern:#x}")

    for offset in (0x01C, 0x038, 0x074, RESERVED_COUNTER, 0x0E4, 0x100, 0x7FC, 0xFFC):
        await write(master, offset, 0xFFFFFFFF)
        assert await read(master, offset) == 0, f"unmapped {offset:#x} reads nonzero"


@cocotb.test()
async def regs_random_writes(dut):
    """Random writes with byte strobes against the register model, with ring configuration locked while busy."""
    await start(dut)
    master = make_master(dut)
    model = RegModel()
    rng = random.Random(7)
    rw_names = [name for name, spec in REGISTERS.items() if spec[1] == RW]
    for step in range(300):
        if step % 50 == 25:
            model.busy = rng.randint(0, 1)
            dut.i_busy.value = model.busy
            await FallingEdge(dut.clk)
        name = rng.choice(rw_names)
        first = rng.randint(0, 3)
        last = rng.randint(first, 3)
        strb = sum(1 << i for i in range(first, last + 1))
        data = rng.getrandbits(32)
        if rng.random() < 0.3:
            data &= 0xF
        await write_bytes(master, REGISTERS[name][0], data, strb)
        model.write(name, data, strb)
        if step % 20 == 19:
            await check_registers(master, model.values, f"step {step}")
    await check_registers(master, model.values, "end")

    dut.i_busy.value = 0
    model.busy = 0
    await write(master, REGISTERS["CTRL"][0], 1)
    model.enable = 1
    for name in ["HIGH_BASE_LO", "LOW_BASE_HI", "HIGH_SIZE", "LOW_SIZE"]:
        await write(master, REGISTERS[name][0], 0x5C0 | 3)
        model.write(name, 0x5C0 | 3, 0xF)
    await write(master, REGISTERS["HIGH_PRODUCER"][0], 1)
    model.write("HIGH_PRODUCER", 1, 0xF)
    await check_registers(master, model.values, "enabled")
    assert await read(master, REGISTERS["CTRL"][0]) == 1


@cocotb.test()
async def regs_side_outputs(dut):
    """Configuration outputs follow their registers and STATUS and BANKn_STATUS show their inputs."""
    await start(dut)
    master = make_master(dut)
    await write(master, REGISTERS["METRIC_THR"][0], 0xBEEF)
    await write(master, REGISTERS["ERASE_THR"][0], 0x2345)
    await write(master, REGISTERS["NORM_TARGET"][0], 17)
    await write(master, REGISTERS["SHADOW_MARGIN"][0], 0xFFFF_F0A5)
    await write(master, REGISTERS["HIGH_BASE_LO"][0], 0x8765_4321)
    await write(master, REGISTERS["HIGH_BASE_HI"][0], 0xAB)
    await write(master, REGISTERS["LOW_BASE_LO"][0], 0x0000_1040)
    await write(master, REGISTERS["LOW_SIZE"][0], 9)
    await write(master, REGISTERS["LOW_PRODUCER"][0], 0x1FF)
    await write(master, REGISTERS["HIGH_PRODUCER"][0], 0x1F)
    await FallingEdge(dut.clk)
    assert int(dut.o_metric_thr.value) == 0xBEEF
    assert int(dut.o_erase_thr.value) == 0x2345
    assert int(dut.o_norm_target.value) == 17
    assert int(dut.o_shadow_margin.value) == 0x0A5, "SHADOW_MARGIN keeps bits 11:0"
    ring_base = int(dut.o_ring_base.value)
    assert ring_base & (2**40 - 1) == 0xAB_8765_4300
    assert ring_base >> 40 == 0x1040
    assert int(dut.o_ring_size.value) == 9 << 4 | 4
    assert int(dut.o_ring_producer.value) == 0x1FF << 12, "out-of-range producer 0x1F at size 4 is ignored"

    for step in range(12):
        await pulse(dut, i_consumer_step=0b10)
    assert int(dut.o_ring_consumer.value) >> 12 == 12
    assert await read(master, REGISTERS["LOW_CONSUMER"][0]) == 12
    for step in range(20):
        await pulse(dut, i_consumer_step=0b01)
    assert await read(master, REGISTERS["HIGH_CONSUMER"][0]) == 20 % 16, "consumer index wraps at 2^SIZE"

    for bit, name in enumerate(["i_busy", "i_running", "i_waiting", "i_uci_active", "i_llr_active"]):
        getattr(dut, name).value = 1
        expected = 1 << (bit + 1 if bit else 0)
        assert await read(master, REGISTERS["STATUS"][0]) == expected, name
        getattr(dut, name).value = 0

    dut.i_bank_state.value = (1 << 2) | 3
    dut.i_bank_slot.value = (0xCAFE << 16) | 0x1234
    dut.i_bank_in_use.value = 0b10
    dut.i_bank_cces.value = (128 << 8) | 77
    assert await read(master, REGISTERS["BANK0_STATUS"][0]) == (77 << 24) | (3 << 16) | 0x1234
    assert await read(master, REGISTERS["BANK1_STATUS"][0]) == (128 << 24) | (1 << 18) | (1 << 16) | 0xCAFE


# INTERRUPTS AND COUNTERS


CAUSE_EVENTS = {
    "DONE_HIGH": (dict(i_job_retire=1, i_job_ring=0, i_job_status=JOB_OK), ["DONE_HIGH"]),
    "DONE_LOW": (dict(i_job_retire=1, i_job_ring=1, i_job_status=JOB_ABORTED), ["DONE_LOW"]),
    "FETCH_ERROR": (dict(i_fetch_error=1, i_fetch_error_ring=1, i_fetch_error_index=0x5A5,
                         i_fetch_error_addr=0xAB_CDEF_0040), ["FETCH_ERROR"]),
    "AXI_ERROR": (dict(i_job_retire=1, i_job_status=JOB_AXI_ERROR), ["DONE_HIGH", "AXI_ERROR"]),
    "RESULT_ERROR": (dict(i_job_retire=1, i_job_ring=1, i_job_result_error=1, i_job_result_error_addr=0x7E_0000_1238),
                     ["DONE_LOW", "RESULT_ERROR"]),
    "OVERFLOW": (dict(i_llr_overflow=1, i_llr_drop=1), ["OVERFLOW"]),
    "WATCHDOG": (dict(i_attempt_end=1, i_attempt_watchdog=1, i_attempt_cycles=1200), ["WATCHDOG"]),
    "MALFORMED": (dict(i_job_retire=1, i_job_status=JOB_MALFORMED), ["DONE_HIGH", "MALFORMED"]),
    "STALE_SLOT": (dict(i_job_retire=1, i_job_status=JOB_STALE_SLOT), ["DONE_HIGH", "STALE_SLOT"]),
    "DEADLINE": (dict(i_job_retire=1, i_job_deadline=1, i_job_cycles=70000), ["DONE_HIGH", "DEADLINE"]),
    "RESERVED_STATUS": (dict(i_job_retire=1, i_job_ring=1, i_job_status=JOB_RESERVED), ["DONE_LOW"]),
}


def counter_values(counts):
    return {f"ERR_COUNT_{cause}": counts.get(cause, 0) for cause in ERR_CAUSES}


@cocotb.test()
async def regs_irq_causes(dut):
    """Each event sets its cause bits and counters, W1C clears them, and o_irq follows the enabled bits."""
    await start(dut)
    master = make_master(dut)
    counts = {}
    for cause, (inputs, bits) in CAUSE_EVENTS.items():
        await pulse(dut, **inputs)
        expected = sum(1 << IRQ_BITS[bit] for bit in bits)
        status = await read(master, REGISTERS["IRQ_STATUS"][0])
        assert status == expected, f"{cause}: IRQ_STATUS {status:#x}, expected {expected:#x}"
        assert int(dut.o_irq.value) == 0, f"{cause}: interrupt raised while disabled"
        for bit in bits:
            if bit in ERR_CAUSES:
                counts[bit] = counts.get(bit, 0) + 1
        await check_registers(master, counter_values(counts), cause)

        await write(master, REGISTERS["IRQ_ENABLE"][0], 1 << IRQ_BITS[bits[-1]])
        await FallingEdge(dut.clk)
        assert int(dut.o_irq.value) == 1, f"{cause}: no interrupt while enabled"
        await write(master, REGISTERS["IRQ_STATUS"][0], 0)
        assert await read(master, REGISTERS["IRQ_STATUS"][0]) == expected, "writing 0 clears nothing"
        await write_bytes(master, REGISTERS["IRQ_STATUS"][0], 0xFFFFFFFF, 0b1100)
        assert await read(master, REGISTERS["IRQ_STATUS"][0]) == expected, "unstrobed bytes clear nothing"
        await write(master, REGISTERS["IRQ_STATUS"][0], expected)
        assert await read(master, REGISTERS["IRQ_STATUS"][0]) == 0
        await FallingEdge(dut.clk)
        assert int(dut.o_irq.value) == 0
        await write(master, REGISTERS["IRQ_ENABLE"][0], 0)

    await check_registers(master, {
        "FETCH_ERR_INFO": (1 << 16) | 0x5A5,
        "FETCH_ERR_ADDR_LO": 0xCDEF_0040,
        "FETCH_ERR_ADDR_HI": 0xAB,
        "RESULT_ERR_ADDR_LO": 0x0000_1238,
        "RESULT_ERR_ADDR_HI": 0x7E,
        "JOB_CYCLES_LAST": 0,
        "ATTEMPT_CYCLES_LAST": 1200,
        "ATTEMPT_CYCLES_MAX": 1200,
        "DROPPED_BEATS": 1,
    }, "logs")

    for cause in ERR_CAUSES:
        await write(master, REGISTERS[f"ERR_COUNT_{cause}"][0], 0)
    await write(master, REGISTERS["DROPPED_BEATS"][0], 0x12345678)
    await check_registers(master, {**counter_values({}), "DROPPED_BEATS": 0}, "cleared")


@cocotb.test()
async def regs_abort(dut):
    """ABORT pulses once, locks CTRL until the abort completes, then clears ENABLE and raises ABORT_DONE."""
    await start(dut)
    master = RawMaster(dut)
    await write(master, REGISTERS["CTRL"][0], 1)
    assert await read(master, REGISTERS["CTRL"][0]) == 1

    abort_cycles = []

    async def watch_abort():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.o_abort.value):
                abort_cycles.append(len(abort_cycles))

    watcher = cocotb.start_soon(watch_abort())
    await write(master, REGISTERS["CTRL"][0], 0b11)
    assert await read(master, REGISTERS["STATUS"][0]) == 1 << 1, "ABORTING"
    assert await read(master, REGISTERS["CTRL"][0]) == 1, "ENABLE holds during the abort"
    await write(master, REGISTERS["CTRL"][0], 0)
    await write(master, REGISTERS["CTRL"][0], 0b10)
    assert await read(master, REGISTERS["CTRL"][0]) == 1, "CTRL writes are ignored during the abort"
    assert len(abort_cycles) == 1, f"o_abort pulsed {len(abort_cycles)} times"

    await raw_write(dut, REGISTERS["CTRL"][0], 1, in_write_cycle=lambda: drive(dut, i_abort_done=1))
    assert await read(master, REGISTERS["CTRL"][0]) == 0, "abort done clears ENABLE over a same-cycle write"
    assert await read(master, REGISTERS["STATUS"][0]) == 0
    assert await read(master, REGISTERS["IRQ_STATUS"][0]) == 1 << IRQ_BITS["ABORT_DONE"]

    await pulse(dut, i_abort_done=1)
    await write(master, REGISTERS["IRQ_STATUS"][0], 0xFFF)
    await pulse(dut, i_abort_done=1)
    assert await read(master, REGISTERS["IRQ_STATUS"][0]) == 0, "abort done without an abort is ignored"

    await write(master, REGISTERS["CTRL"][0], 0b10)
    await pulse(dut, i_abort_done=1)
    assert await read(master, REGISTERS["CTRL"][0]) == 0, "abort with ENABLE clear completes"
    assert len(abort_cycles) == 2
    watcher.cancel()


@cocotb.test()
async def regs_saturating_counters(dut):
    """Error counters stop at 65,535 and the cycle counters keep the last and largest values."""
    await start(dut)
    master = make_master(dut)
    await FallingEdge(dut.clk)
    dut.i_fetch_error.value = 1
    dut.i_llr_drop.value = 1
    await ClockCycles(dut.clk, ERR_COUNT_MAX + 5, rising=False)
    dut.i_fetch_error.value = 0
    dut.i_llr_drop.value = 0
    assert await read(master, REGISTERS["ERR_COUNT_FETCH_ERROR"][0]) == ERR_COUNT_MAX
    assert await read(master, REGISTERS["DROPPED_BEATS"][0]) == ERR_COUNT_MAX + 5
    await pulse(dut, i_fetch_error=1)
    assert await read(master, REGISTERS["ERR_COUNT_FETCH_ERROR"][0]) == ERR_COUNT_MAX
    assert await read(master, REGISTERS["IRQ_STATUS"][0]) == 1 << IRQ_BITS["FETCH_ERROR"]

    for cycles in (500, 900, 300, 0xFFFF, 20):
        await pulse(dut, i_attempt_end=1, i_attempt_cycles=cycles)
    assert await read(master, REGISTERS["ATTEMPT_CYCLES_LAST"][0]) == 20
    assert await read(master, REGISTERS["ATTEMPT_CYCLES_MAX"][0]) == 0xFFFF
    await write(master, REGISTERS["ATTEMPT_CYCLES_MAX"][0], 0)
    await pulse(dut, i_attempt_end=1, i_attempt_cycles=44)
    assert await read(master, REGISTERS["ATTEMPT_CYCLES_MAX"][0]) == 44
    await pulse(dut, i_job_retire=1, i_job_cycles=0xDEAD_BEEF)
    assert await read(master, REGISTERS["JOB_CYCLES_LAST"][0]) == 0xDEAD_BEEF


@cocotb.test()
async def regs_same_cycle_updates(dut):
    """A register write and a hardware update in the same cycle resolve as the specification states."""
    await start(dut)
    master = RawMaster(dut)

    for _ in range(3):
        await pulse(dut, i_job_retire=1, i_job_status=JOB_STALE_SLOT)
    await raw_write(dut, REGISTERS["ERR_COUNT_STALE_SLOT"][0], 0,
                    in_write_cycle=lambda: drive(dut, i_job_retire=1, i_job_status=JOB_STALE_SLOT))
    assert await read(master, REGISTERS["ERR_COUNT_STALE_SLOT"][0]) == 1, "clear then count"

    await raw_write(dut, REGISTERS["IRQ_STATUS"][0], 0xFFF,
                    in_write_cycle=lambda: drive(dut, i_llr_overflow=1, i_llr_drop=1))
    assert await read(master, REGISTERS["IRQ_STATUS"][0]) == 1 << IRQ_BITS["OVERFLOW"], "set wins over W1C"

    await pulse(dut, i_attempt_end=1, i_attempt_cycles=900)
    await raw_write(dut, REGISTERS["ATTEMPT_CYCLES_MAX"][0], 0,
                    in_write_cycle=lambda: drive(dut, i_attempt_end=1, i_attempt_cycles=7))
    assert await read(master, REGISTERS["ATTEMPT_CYCLES_MAX"][0]) == 7

    await raw_write(dut, REGISTERS["DROPPED_BEATS"][0], 0, strb=0,
                    in_write_cycle=lambda: drive(dut, i_llr_drop=1))
    assert await read(master, REGISTERS["DROPPED_BEATS"][0]) == 2, "a write without strobes clears nothing"

    await raw_write(dut, REGISTERS["DEADLINE_TICKS"][0], 9, in_write_cycle=lambda: drive(dut, i_bank_done=0b01))
    dut.i_bank_state.value = BANK_READY
    await FallingEdge(dut.clk)
    bank0 = await read(master, REGISTERS["BANK0_STATUS"][0])
    assert (bank0 >> 20) & 0xF == 1, "a bank completing with a DEADLINE_TICKS write takes the old value"
    dut.i_bank_state.value = 0

    await raw_write(dut, REGISTERS["METRIC_THR"][0] + 2, 0xAB77, strb=0b0001)
    assert await raw_read(dut, REGISTERS["METRIC_THR"][0] + 3) == 0x277, "address bits 1:0 are ignored"


@cocotb.test()
async def regs_reserved_cause(dut):
    """Bit 10 of IRQ_STATUS and IRQ_ENABLE and the counter at 0x0E0 read 0, ignore writes and never set."""
    await start(dut)
    master = make_master(dut)
    reserved = 1 << RESERVED_BIT
    done_low = 1 << IRQ_BITS["DONE_LOW"]

    for value in (0xFFFFFFFF, reserved, reserved | done_low):
        await write(master, REGISTERS["IRQ_ENABLE"][0], value)
        enable = await read(master, REGISTERS["IRQ_ENABLE"][0])
        assert enable == value & IRQ_ALL, f"IRQ_ENABLE <- {value:#x} reads {enable:#x}"
    await write_bytes(master, REGISTERS["IRQ_ENABLE"][0], 0xFFFFFFFF, 0b0010)
    enable = await read(master, REGISTERS["IRQ_ENABLE"][0])
    assert enable == 0xB00 | done_low, f"IRQ_ENABLE byte 1 write reads {enable:#x}"
    await write(master, REGISTERS["IRQ_ENABLE"][0], reserved)

    irq_rises = []

    async def watch_irq():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.o_irq.value):
                irq_rises.append(1)

    watcher = cocotb.start_soon(watch_irq())

    # Jobs with the reserved status on both rings, held for many cycles
    for ring in (0, 1):
        await FallingEdge(dut.clk)
        undo = drive(dut, i_job_retire=1, i_job_ring=ring, i_job_status=JOB_RESERVED)
        await ClockCycles(dut.clk, 40, rising=False)
        undo()
    status = await read(master, REGISTERS["IRQ_STATUS"][0])
    assert status == (1 << IRQ_BITS["DONE_HIGH"]) | done_low, f"reserved status sets IRQ_STATUS {status:#x}"
    await check_registers(master, counter_values({}), "after reserved-status jobs")
    assert await read(master, RESERVED_COUNTER) == 0

    # Every other cause, each error cause once, and an abort that completes
    counts = {}
    for inputs, bits in CAUSE_EVENTS.values():
        await pulse(dut, **inputs)
        for bit in bits:
            if bit in ERR_CAUSES:
                counts[bit] = counts.get(bit, 0) + 1
    await write(master, REGISTERS["CTRL"][0], 0b10)
    await pulse(dut, i_abort_done=1)
    assert await read(master, REGISTERS["IRQ_STATUS"][0]) == IRQ_ALL
    assert await read(master, REGISTERS["IRQ_ENABLE"][0]) == 0
    assert await read(master, RESERVED_COUNTER) == 0
    await check_registers(master, counter_values(counts), "every cause")

    # Writes to the reserved places change nothing else
    await write(master, REGISTERS["IRQ_STATUS"][0], reserved)
    assert await read(master, REGISTERS["IRQ_STATUS"][0]) == IRQ_ALL, "W1C of bit 10 cleared another bit"
    for data in (0xFFFFFFFF, 0):
        await write(master, RESERVED_COUNTER, data)
        assert await read(master, RESERVED_COUNTER) == 0
        await check_registers(master, counter_values(counts), f"0x0E0 <- {data:#x}")
    await ClockCycles(dut.clk, 2)
    assert not irq_rises, "o_irq rose with only bit 10 written to IRQ_ENABLE"
    watcher.cancel()


# WRITES WITHOUT STROBES


# A value for every register that would change it and set off every side effect its access type has
STROBELESS_WRITES = [
    ("CTRL", 0b01), ("CTRL", 0b11), ("IRQ_STATUS", 0xFFFFFFFF), ("IRQ_ENABLE", 0xA5A), ("DEADLINE_TICKS", 15),
    ("WAIT_TICKS", 1), ("METRIC_THR", 0xFFFF), ("ERASE_THR", 0), ("NORM_TARGET", 31), ("SHADOW_MARGIN", 0),
    ("HIGH_BASE_LO", 0xFFFFFFC0), ("HIGH_BASE_HI", 0), ("HIGH_SIZE", 9), ("HIGH_SIZE", 5), ("HIGH_PRODUCER", 0),
    ("LOW_BASE_LO", 0), ("LOW_BASE_HI", 0xFF), ("LOW_SIZE", 12), ("LOW_SIZE", 7), ("LOW_PRODUCER", 0),
] + [(name, 0) for name, spec in REGISTERS.items() if spec[1] == WC] + [
    (name, 0xFFFFFFFF) for name, spec in REGISTERS.items() if spec[1] == RO]


@cocotb.test()
async def regs_writes_without_strobes(dut):
    """A write without strobes changes nothing with every register off its reset value, and single-byte strobes change
    only what they name."""
    await start(dut)
    master = RawMaster(dut)
    expected = reset_values()

    async def put(name, data, strb=0xF):
        await raw_write(dut, REGISTERS[name][0], data, strb)

    config = {"DEADLINE_TICKS": 5, "WAIT_TICKS": 7, "METRIC_THR": 0x1234, "ERASE_THR": 0x0321, "NORM_TARGET": 19,
              "SHADOW_MARGIN": 0x0AB, "HIGH_BASE_LO": 0x12345640, "HIGH_BASE_HI": 0x9A, "HIGH_SIZE": 5,
              "HIGH_PRODUCER": 0x13, "LOW_BASE_LO": 0xFEDCBA80, "LOW_BASE_HI": 0x3C, "LOW_SIZE": 7,
              "LOW_PRODUCER": 0x5A, "IRQ_ENABLE": 0x5A5}
    for name, value in config.items():
        await put(name, value)
    expected.update(config, IRQ_ENABLE=config["IRQ_ENABLE"] & IRQ_ALL)
    for _ in range(9):
        await pulse(dut, i_consumer_step=0b01)
    for _ in range(21):
        await pulse(dut, i_consumer_step=0b10)
    expected.update(HIGH_CONSUMER=9, LOW_CONSUMER=21)

    # Every cause, each error cause a different number of times, and an abort that completes
    counts = {}
    for cause, (inputs, bits) in CAUSE_EVENTS.items():
        repeats = ERR_CAUSES.index(cause) + 1 if cause in ERR_CAUSES else 1
        for _ in range(repeats):
            await pulse(dut, **inputs)
            for bit in bits:
                if bit in ERR_CAUSES:
                    counts[bit] = counts.get(bit, 0) + 1
    await put("CTRL", 0b10)
    await pulse(dut, i_abort_done=1)
    await pulse(dut, i_job_retire=1, i_job_ring=0, i_job_status=JOB_OK, i_job_cycles=0x12345)
    await pulse(dut, i_attempt_end=1, i_attempt_cycles=300)
    await FallingEdge(dut.clk)
    dut.i_llr_drop.value = 1
    await ClockCycles(dut.clk, 300, rising=False)
    dut.i_llr_drop.value = 0
    for _ in range(3):
        await pulse(dut, i_slot_tick=1)
    dut.i_bank_state.value = BANK_READY
    dut.i_bank_slot.value = 0x42
    dut.i_bank_cces.value = 128
    await pulse(dut, i_bank_done=0b01)
    expected.update(counter_values(counts))
    expected.update({
        "IRQ_STATUS": IRQ_ALL,
        "FETCH_ERR_INFO": (1 << 16) | 0x5A5,
        "FETCH_ERR_ADDR_LO": 0xCDEF_0040,
        "FETCH_ERR_ADDR_HI": 0xAB,
        "RESULT_ERR_ADDR_LO": 0x0000_1238,
        "RESULT_ERR_ADDR_HI": 0x7E,
        "JOB_CYCLES_LAST": 0x12345,
        "ATTEMPT_CYCLES_LAST": 300,
        "ATTEMPT_CYCLES_MAX": 1200,
        "DROPPED_BEATS": ERR_CAUSES.index("OVERFLOW") + 1 + 300,
        "SLOT_TICK_COUNT": 3,
        "BANK0_STATUS": (128 << 24) | (5 << 20) | (BANK_READY << 16) | 0x42,
    })
    assert all(counts.get(cause) for cause in ERR_CAUSES)
    await check_registers(master, expected, "in traffic")

    abort_pulses = []

    async def watch_abort():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.o_abort.value):
                abort_pulses.append(1)

    watcher = cocotb.start_soon(watch_abort())

    async def check_all(label):
        await check_registers(master, expected, label)
        assert int(dut.o_irq.value) == int(expected["IRQ_STATUS"] & expected["IRQ_ENABLE"] != 0), f"{label}: o_irq"
        assert not abort_pulses, f"{label}: o_abort pulsed"

    for name, value in STROBELESS_WRITES:
        await put(name, value, strb=0)
        await check_all(f"{name} <- {value:#x} without strobes")

    # A SIZE write without strobes in the cycle of a consumer step leaves the step alone
    await raw_write(dut, REGISTERS["HIGH_SIZE"][0], 9, strb=0, in_write_cycle=lambda: drive(dut, i_consumer_step=0b01))
    expected["HIGH_CONSUMER"] += 1
    await check_all("HIGH_SIZE without strobes with a consumer step")

    # A partial W1C clears the 1 bits of its strobed byte only
    await put("IRQ_STATUS", 0xFFFFFFFF, strb=0b0010)
    expected["IRQ_STATUS"] = 0x0FF
    await check_all("IRQ_STATUS W1C of byte 1")

    # One strobe bit on any byte clears a WC register, whatever the data.
    for name, data, strb in [("ERR_COUNT_DEADLINE", 0, 0b1000), ("ERR_COUNT_FETCH_ERROR", 0xFF, 0b0001),
                             ("DROPPED_BEATS", 0xFFFFFFFF, 0b0010), ("ATTEMPT_CYCLES_MAX", 0x12345678, 0b0100)]:
        await put(name, data, strb)
        expected[name] = 0
        await check_all(f"{name} cleared with strobes {strb:#06b}")

    # A strobed SIZE write that is in range after the byte merge clears both indices of its ring, even when it
    # leaves SIZE as it was. An out-of-range one changes nothing.
    await put("HIGH_SIZE", 0xFFFFFFFF, strb=0b0010)
    expected.update(HIGH_PRODUCER=0, HIGH_CONSUMER=0)
    await check_all("HIGH_SIZE strobed on byte 1 only")
    await put("HIGH_PRODUCER", 0x11)
    for _ in range(3):
        await pulse(dut, i_consumer_step=0b01)
    expected.update(HIGH_PRODUCER=0x11, HIGH_CONSUMER=3)
    await check_all("high ring refilled")
    await put("HIGH_SIZE", 0xFFFFFF0A, strb=0b0001)
    expected.update(HIGH_SIZE=10, HIGH_PRODUCER=0, HIGH_CONSUMER=0)
    await check_all("HIGH_SIZE strobed on byte 0 only")
    await put("HIGH_PRODUCER", 0x155)
    for _ in range(2):
        await pulse(dut, i_consumer_step=0b01)
    expected.update(HIGH_PRODUCER=0x155, HIGH_CONSUMER=2)
    await put("HIGH_SIZE", 13, strb=0b0001)
    await check_all("HIGH_SIZE out of range on byte 0")
    await put("HIGH_PRODUCER", 0x0300, strb=0b0010)
    expected["HIGH_PRODUCER"] = 0x355
    await check_all("HIGH_PRODUCER strobed on byte 1 only")

    # With ENABLE set, a CTRL write that leaves byte 0 unstrobed keeps ENABLE and starts no abort.
    await put("CTRL", 0b01)
    expected["CTRL"] = 1
    await check_all("enabled")
    for data, strb in [(0, 0), (0b10, 0), (0xFFFFFF02, 0b1110)]:
        await put("CTRL", data, strb)
        await check_all(f"CTRL <- {data:#x} with strobes {strb:#06b}")
    watcher.cancel()


@cocotb.test()
async def regs_slot_timers(dut):
    """Slot ticks count, expire banks after DEADLINE_TICKS and end waits after WAIT_TICKS."""
    await start(dut)
    master = make_master(dut)
    expires = {"bank0": [], "bank1": [], "wait": []}
    cycle = [0]

    async def monitor():
        while True:
            await RisingEdge(dut.clk)
            cycle[0] += 1
            await ReadOnly()
            bank_expire = int(dut.o_bank_expire.value)
            if bank_expire & 1:
                expires["bank0"].append(cycle[0])
            if bank_expire & 2:
                expires["bank1"].append(cycle[0])
            if int(dut.o_wait_expire.value):
                expires["wait"].append(cycle[0])

    watcher = cocotb.start_soon(monitor())
    await write(master, REGISTERS["DEADLINE_TICKS"][0], 3)
    await write(master, REGISTERS["WAIT_TICKS"][0], 2)
    dut.i_bank_state.value = (BANK_READY << 2) | BANK_READY

    await pulse(dut, i_bank_done=0b11, i_wait_start=1, i_slot_tick=1)
    bank0 = await read(master, REGISTERS["BANK0_STATUS"][0])
    assert (bank0 >> 20) & 0xF == 3, "a tick with the completion does not count"
    await pulse(dut, i_slot_tick=1)
    assert expires == {"bank0": [], "bank1": [], "wait": []}
    await pulse(dut, i_bank_fill=0b10)
    await pulse(dut, i_slot_tick=1)
    tick_cycle = cycle[0]
    await ClockCycles(dut.clk, 2)
    assert expires["wait"] == [tick_cycle], f"wait expiry in the cycle after its last tick: {expires}"
    assert expires["bank0"] == [] and expires["bank1"] == []
    bank0 = await read(master, REGISTERS["BANK0_STATUS"][0])
    assert (bank0 >> 20) & 0xF == 1
    await pulse(dut, i_slot_tick=1)
    await ClockCycles(dut.clk, 2)
    assert len(expires["bank0"]) == 1 and expires["bank1"] == [], f"bank 1 was refilled: {expires}"
    bank0 = await read(master, REGISTERS["BANK0_STATUS"][0])
    assert (bank0 >> 20) & 0xF == 0

    await pulse(dut, i_wait_start=1)
    await pulse(dut, i_slot_tick=1)
    await pulse(dut, i_wait_stop=1)
    await pulse(dut, i_slot_tick=1)
    await pulse(dut, i_wait_start=1)
    await pulse(dut, i_slot_tick=1)
    await pulse(dut, i_slot_tick=1, i_wait_stop=1)
    await ClockCycles(dut.clk, 3)
    assert len(expires["wait"]) == 1, f"a stopped wait expired: {expires}"

    assert await read(master, REGISTERS["SLOT_TICK_COUNT"][0]) == 8
    await write(master, REGISTERS["SLOT_TICK_COUNT"][0], 0)
    assert await read(master, REGISTERS["SLOT_TICK_COUNT"][0]) == 8, "SLOT_TICK_COUNT is read only"
    watcher.cancel()


def test_kal_regs():
    kal_sim.run("kal_regs", "kal_regs", "test_regs", filelists=["kal_regs"])
