import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from dv.model import regs as regmap

PERIOD_NS = 2
RESET_CYCLES = 4
# long enough for table and counter initialization at the reduced size, and a register read after it
RUN_CYCLES = 4000

CONTROL_OUTPUTS = (
    "s0_key_tready", "s1_key_tready", "m0_res_tvalid", "m1_res_tvalid",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
    "irq",
)

# burst fields count only while their channel is valid
QUALIFIED_OUTPUTS = {
    "m_axi_awvalid": ("m_axi_awid", "m_axi_awlen", "m_axi_awsize", "m_axi_awburst", "m_axi_awlock",
                      "m_axi_awcache", "m_axi_awprot"),
    "m_axi_wvalid": ("m_axi_wlast",),
    "m_axi_arvalid": ("m_axi_arid", "m_axi_arlen", "m_axi_arsize", "m_axi_arburst", "m_axi_arlock",
                      "m_axi_arcache", "m_axi_arprot"),
    "s_axil_bvalid": ("s_axil_bresp",),
    "s_axil_rvalid": ("s_axil_rresp",),
}

IDLE_INPUTS = (
    "s0_key_tvalid", "s0_key_tdata", "s0_key_tuser", "s1_key_tvalid", "s1_key_tdata", "s1_key_tuser",
    "m_axi_awready", "m_axi_wready", "m_axi_bid", "m_axi_bresp", "m_axi_bvalid",
    "m_axi_arready", "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_rvalid",
    "s_axil_awaddr", "s_axil_awprot", "s_axil_awvalid", "s_axil_wdata", "s_axil_wstrb", "s_axil_wvalid",
    "s_axil_araddr", "s_axil_arprot", "s_axil_arvalid",
)


def bits(dut, name):
    return getattr(dut, name)._handle.get_signal_val_binstr()


def unknown(value):
    return any(bit not in "01" for bit in value)


@cocotb.test()
async def reset_leaves_controls_known(dut):
    """From unknown registers, every control output is known in every cycle after reset."""
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 0
    dut.m0_res_tready.value = 1
    dut.m1_res_tready.value = 1
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1
    dut.rst_n.value = 0
    Clock(dut.clk, PERIOD_NS, unit="ns").start(start_high=False)
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    faults = []
    checked = 0
    read_sent = False
    read_seen = False
    for cycle in range(RUN_CYCLES):
        await ReadOnly()
        levels = {name: bits(dut, name) for name in CONTROL_OUTPUTS}
        for name, value in levels.items():
            if unknown(value):
                faults.append(f"cycle {cycle}: {name} is {value}")
        for valid, fields in QUALIFIED_OUTPUTS.items():
            if levels[valid] == "1":
                for name in fields:
                    value = bits(dut, name)
                    if unknown(value):
                        faults.append(f"cycle {cycle}: {name} is {value} while {valid} is high")
        checked += 1
        if len(faults) > 20:
            break
        if cycle % 500 == 0:
            dut._log.info("cycle %d after reset, %d faults", cycle, len(faults))
        arready = levels["s_axil_arready"] == "1"
        read_seen = read_seen or levels["s_axil_rvalid"] == "1"
        await FallingEdge(dut.clk)

        # one status read in the second half, so that the read channel leaves its idle state
        if read_sent and arready:
            dut.s_axil_arvalid.value = 0
        if cycle == RUN_CYCLES // 2:
            dut.s_axil_araddr.value = regmap.STATUS
            dut.s_axil_arvalid.value = 1
            read_sent = True

    assert not faults, "unknown control outputs after reset:\n" + "\n".join(faults)
    assert checked == RUN_CYCLES, f"checked {checked} of {RUN_CYCLES} cycles"
    assert read_seen, "the status read got no response"
    await Timer(1, unit="ns")
