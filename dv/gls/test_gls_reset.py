import os
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.types import LogicArray

# kal_gls puts the test and model folders on the path, so it is imported first.
from kal_gls import REPO, run_netlist
from icarus_models import convert_models
import kal_sim

CLOCK_NS = 10
RESET_CYCLES = 8
IDLE_CYCLES = 64
READ_TIMEOUT = 32
REG_WORDS = 64  # 0x000 to 0x0FC, the whole register map
STATUS_OFFSET = 0x00C

# UNIT CHECKS
# In reset every input is X except the valids that AXI requires low. With the reset release the external ready
# inputs and every input from a neighbour unit take their idle value (0 unless listed), and the external data
# inputs stay X while their valid is low. Block control outputs must be low from the first edge in reset and known
# on every cycle after it. The unit's outputs to its neighbours must be known on every cycle after reset, because
# the neighbours' own checks drive them known.
UNITS = {
    "kal_regs": {
        "low_in_reset": ["s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid"],
        "idle": {"s_axil_bready": 1, "s_axil_rready": 1},
        "x_after_reset": ["s_axil_awaddr", "s_axil_awprot", "s_axil_wdata", "s_axil_wstrb", "s_axil_araddr",
                          "s_axil_arprot"],
        "controls": ["s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid", "o_irq"],
        "neighbour_outputs": ["o_enable", "o_abort", "o_metric_thr", "o_erase_thr", "o_norm_target",
                              "o_shadow_margin", "o_ring_base", "o_ring_size", "o_ring_producer", "o_ring_consumer",
                              "o_bank_expire", "o_wait_expire"],
        "reads": True,
    },
    "kal_jobq": {
        "low_in_reset": ["m_axi_bvalid", "m_axi_rvalid"],
        "idle": {"i_srch_idle": 1, "i_uci_idle": 1},
        "x_after_reset": ["m_axi_bid", "m_axi_bresp", "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast"],
        "controls": ["m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready"],
        "neighbour_outputs": ["o_abort_done", "o_consumer_step", "o_busy", "o_running", "o_waiting", "o_job_retire",
                              "o_job_result_error", "o_fetch_error", "o_wait_start", "o_wait_stop", "o_lock_req",
                              "o_srch_start", "o_srch_abort", "o_uci_start", "o_uci_abort"],
    },
    "kal_enc": {
        "low_in_reset": [],
        "idle": {},
        "x_after_reset": [],
        "controls": ["m_axis_uci_tvalid"],
        "neighbour_outputs": ["o_uci_done", "o_uci_idle", "o_uci_active", "o_cons_build", "o_cons_swap"],
    },
    "kal_llr_in": {
        "low_in_reset": ["s_axis_llr_tvalid"],
        "idle": {},
        "x_after_reset": ["s_axis_llr_tdata", "s_axis_llr_tkeep", "s_axis_llr_tlast", "s_axis_llr_tuser"],
        "controls": ["s_axis_llr_tready"],
        "neighbour_outputs": ["o_lock_valid", "o_rd_idle", "o_rd_verdict_valid", "o_llr_valid", "o_bank_state",
                              "o_bank_slot", "o_bank_cces", "o_bank_in_use", "o_bank_fill", "o_bank_done",
                              "o_llr_active", "o_beat_dropped", "o_overflow"],
    },
    # Units inside the block. Their inputs all come from neighbours, and data inputs stay X while the valid or start
    # that qualifies them is low. Flags and results read only with a valid or done are not checked.
    "kal_srch": {
        "low_in_reset": [],
        "idle": {"i_rd_idle": 1, "i_rrec_idle": 1, "i_core_idle": 1},
        "x_after_reset": ["i_job", "i_bank", "i_cand_entry", "i_rd_all_zero", "i_rd_erased", "i_rrec_erased",
                          "i_core_result"],
        "controls": [],
        "neighbour_outputs": ["o_job_idle", "o_job_done", "o_rd_start", "o_rd_abort", "o_rrec_start", "o_rrec_abort",
                              "o_rrec_swap", "o_cons_build", "o_cons_swap", "o_core_start", "o_core_abort",
                              "o_attempt_end"],
    },
    "kal_cons": {
        "low_in_reset": [],
        "idle": {},
        "x_after_reset": ["i_srch_k", "i_srch_e", "i_srch_log2_n", "i_srch_n_pc", "i_srch_n_pc_wm", "i_srch_crc_il",
                          "i_enc_k", "i_enc_e", "i_enc_log2_n", "i_enc_n_pc", "i_enc_n_pc_wm", "i_enc_crc_il"],
        "controls": [],
        "neighbour_outputs": ["o_busy", "o_built"],
    },
    "kal_rrec": {
        "low_in_reset": [],
        "idle": {},
        "x_after_reset": ["i_c_init", "i_gold_offset", "i_e", "i_k", "i_log2_n", "i_rm_mode", "i_llr",
                          "i_chan_blk_lo", "i_chan_blk_hi"],
        "controls": [],
        "neighbour_outputs": ["o_idle", "o_done"],
    },
    "kal_sort": {
        "low_in_reset": [],
        "idle": {},
        "x_after_reset": ["i_ext_metric", "i_ext_valid", "i_list_log2"],
        "controls": [],
        "neighbour_outputs": ["o_valid"],
    },
    "kal_list": {
        "low_in_reset": [],
        "idle": {},
        "x_after_reset": ["i_att", "i_crc_idx", "i_op_wr_stage", "i_beta_stage", "i_beta_chunk", "i_leaf_frozen",
                          "i_leaf_idx", "i_leaf_frozen_bits", "i_leaf_store_stage", "i_leaf_last", "i_frozen_metric",
                          "i_surv_valid", "i_surv_parent", "i_surv_pattern", "i_surv_metric"],
        "controls": [],
        "neighbour_outputs": ["o_status_valid", "o_final_valid", "o_trace_valid"],
    },
    "kal_dec": {
        "low_in_reset": [],
        "idle": {},
        "x_after_reset": ["i_att", "i_tables", "i_surv_pattern", "i_list_beta", "i_all_failed", "i_gate_exceeded",
                          "i_stop", "i_final"],
        "controls": [],
        "neighbour_outputs": ["o_idle", "o_done", "o_chan_rd", "o_op_valid", "o_sort_valid", "o_sort_flush",
                              "o_list_init", "o_op_wr", "o_beta_rd", "o_leaf_valid"],
    },
    "kal_leaf": {
        "low_in_reset": [],
        "idle": {},
        "x_after_reset": ["i_llr", "i_pm", "i_active", "i_frozen_bits"],
        "controls": [],
        "neighbour_outputs": ["o_valid"],
    },
    "kal_tree": {
        "low_in_reset": [],
        "idle": {},
        "x_after_reset": ["i_pre_op", "i_ptr", "i_beta", "i_chan_lo", "i_chan_hi"],
        "controls": ["o_leaf_valid"],
        "neighbour_outputs": [],
    },
}

UNIT = os.environ.get("KAL_GLS_UNIT", "kal_regs")

# TEST


def ports(direction):
    """Names of the unit's ports other than clock and reset, from the netlist's port declarations."""
    text = Path(os.environ["KAL_GLS_NETLIST"]).read_text()
    header = text[text.index(f"module {UNIT}("):]
    header = header[:header.index("endmodule")]
    names = []
    for line in header.splitlines():
        words = line.strip().rstrip(";").split()
        if words and words[0] == direction:
            names.append(words[-1])
    return [name for name in names if name not in ("clk", "rst_n")]


def unknown(value):
    return not LogicArray(str(value)).is_resolvable


class ResetCheck:

    def __init__(self, dut, config):
        self.dut = dut
        self.config = config
        self.failures = []
        self.in_reset = True
        self.edges_in_reset = 0
        self.reset_checks = 0
        self.run_checks = 0
        self.reads_done = 0
        self.inputs = ports("input")
        self.outputs = ports("output")
        listed = set(config["low_in_reset"]) | set(config["idle"]) | set(config["x_after_reset"])
        missing = sorted((listed - set(self.inputs)) |
                         (set(config["controls"] + config["neighbour_outputs"]) - set(self.outputs)))
        assert not missing, f"not ports of the {UNIT} netlist: {missing}"

    def fail(self, message):
        self.failures.append(message)
        if len(self.failures) <= 40:
            cocotb.log.error(message)

    def drive(self, name, value):
        handle = getattr(self.dut, name)
        width = len(handle)
        if value is None:
            handle.value = LogicArray("X" * width)
        else:
            handle.value = LogicArray.from_unsigned(value, width)

    # Outputs are sampled at the falling edge, half a cycle from the input changes.
    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self.in_reset:
                if self.edges_in_reset == 0:
                    continue
                self.reset_checks += 1
                for name in self.config["controls"]:
                    value = getattr(dut, name).value
                    if str(value) != "0":
                        self.fail(f"{name} is {value} in reset, edge {self.edges_in_reset}")
            else:
                self.run_checks += 1
                for name in self.config["controls"] + self.config["neighbour_outputs"]:
                    value = getattr(dut, name).value
                    if unknown(value):
                        self.fail(f"{name} is {value} after reset, cycle {self.run_checks}")

    async def count_reset_edges(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.in_reset:
                self.edges_in_reset += 1

    async def read_register(self, offset):
        dut = self.dut
        self.drive("s_axil_araddr", offset)
        self.drive("s_axil_arprot", 0)
        self.drive("s_axil_arvalid", 1)
        waited = 0
        await FallingEdge(dut.clk)
        while str(dut.s_axil_arready.value) != "1" and waited < READ_TIMEOUT:
            waited += 1
            await FallingEdge(dut.clk)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.drive("s_axil_arvalid", 0)
        self.drive("s_axil_araddr", None)
        self.drive("s_axil_arprot", None)
        if waited == READ_TIMEOUT:
            self.fail(f"read of 0x{offset:03x}: no arready in {READ_TIMEOUT} cycles")
            return

        waited = 0
        while str(dut.s_axil_rvalid.value) != "1" and waited < READ_TIMEOUT:
            waited += 1
            await FallingEdge(dut.clk)
        if waited == READ_TIMEOUT:
            self.fail(f"read of 0x{offset:03x}: no rvalid in {READ_TIMEOUT} cycles")
            return
        if unknown(dut.s_axil_rdata.value):
            self.fail(f"read of 0x{offset:03x}: rdata is {dut.s_axil_rdata.value}")
        if unknown(dut.s_axil_rresp.value):
            self.fail(f"read of 0x{offset:03x}: rresp is {dut.s_axil_rresp.value}")
        self.reads_done += 1
        await FallingEdge(dut.clk)


@cocotb.test()
async def reset_from_x(dut):
    """The unit netlist leaves reset from X with known control outputs, and known register data on kal_regs."""
    config = UNITS[UNIT]
    check = ResetCheck(dut, config)

    # Reset and X inputs
    dut.rst_n.value = Immediate(0)
    for name in check.inputs:
        if name in config["low_in_reset"]:
            check.drive(name, 0)
        else:
            check.drive(name, None)
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    cocotb.start_soon(check.count_reset_edges())
    cocotb.start_soon(check.monitor())
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)

    # Release and idle inputs
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for name in check.inputs:
        if name not in config["low_in_reset"] and name not in config["x_after_reset"]:
            check.drive(name, config["idle"].get(name, 0))
    await RisingEdge(dut.clk)
    check.in_reset = False

    # The first read is presented in the first cycle after reset.
    if config.get("reads"):
        await check.read_register(STATUS_OFFSET)
        for word in range(REG_WORDS):
            await check.read_register(4 * word)
    for _ in range(IDLE_CYCLES):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)

    reads_expected = REG_WORDS + 1 if config.get("reads") else 0
    assert check.reset_checks >= RESET_CYCLES - 1, f"{check.reset_checks} reset cycles checked"
    assert check.run_checks >= IDLE_CYCLES, f"{check.run_checks} cycles after reset checked"
    assert check.reads_done == reads_expected, f"{check.reads_done} of {reads_expected} reads completed"
    assert not check.failures, f"{len(check.failures)} failures, the first: {check.failures[0]}"
    cocotb.log.info(f"{UNIT}: {check.reset_checks} reset cycles, {check.run_checks} cycles after reset and "
                    f"{check.reads_done} reads checked on {len(config['controls'])} control and "
                    f"{len(config['neighbour_outputs'])} neighbour outputs")


# RUNNER


def test_gls_reset():
    """The check on Icarus with the PDK cell models, on the unit netlist of make synth-unit."""
    if UNIT not in UNITS:
        pytest.fail(f"no reset check is set up for {UNIT}")
    netlist = Path(os.environ.get("KAL_GLS_NETLIST", REPO / "build" / "synth-unit" / f"{UNIT}.v"))
    cell_models = os.environ.get("KAL_GLS_CELL_MODELS", "").split()
    if not cell_models:
        pytest.fail("KAL_GLS_CELL_MODELS names no cell model file")
    build_dir = Path(os.environ.get("KAL_GLS_BUILD", REPO / "build" / "gls" / f"reset_{UNIT}"))
    macro_models = convert_models(build_dir / "models", *kal_sim.MACRO_MODELS)
    log = run_netlist(UNIT, "test_gls_reset", [netlist, *map(Path, cell_models), *macro_models], build_dir,
                      f"{UNIT} reset netlist", simulator="icarus",
                      extra_env={"KAL_GLS_UNIT": UNIT, "KAL_GLS_NETLIST": str(netlist)})

    # A replay of another seed runs nothing, and conftest.py reports it skipped.
    if log is None:
        return

    # Icarus prints a failed macro model assertion and goes on, so the log decides.
    errors = [line for line in log.read_text().splitlines() if line.startswith("ERROR: ")]
    assert not errors, f"{len(errors)} macro model assertions failed, the first: {errors[0]}"
