import cocotb
from cocotb.triggers import RisingEdge, Timer

import ref_contain as rc
import ref_model as rm
from env import PORT_CTRL_ENABLE
from phy import L2
from scoreboard import now_ns
from tb_contain_common import CONTAIN_STATUS, ERR_STATUS, OKAY, PORT_STATUS, ContainHarness, start
from tb_nullify import mwr_on_wire
from tb_pm_common import wait_until

PORT_CTRL = 0x000
PME_CTRL = 0x074
IRQ_CTRL = 0x07c
DEVICE_CONTROL = 0x50
WRITE_BYTES = 512
SLOW_PORT = 1


async def bring_up_all(harness):
    """Both ports enabled again after a host reset, with Max_Payload_Size at its largest on the slow port."""
    harness.targets.clear()
    for port in harness.ports:
        await harness.env.bringup(port, global_setup=port == harness.ports[0])
    await harness.set_mps_mrrs(SLOW_PORT, mps_code=harness.params.mps_code_supported)
    await harness.sync()


async def host_reset(harness, cycles):
    dut = harness.dut
    dut.aresetn_i.value = 0
    asserted = now_ns()
    harness.sb.domain_reset("host", asserted)
    for _ in range(cycles):
        await RisingEdge(dut.aclk_i)
    dut.aresetn_i.value = 1
    return asserted


def link_summary(phy, nullified_before):
    stats = phy.dll.stats
    return stats["bad_tlp"], stats["nak_sent"], len(phy.tx_nullified) - nullified_before


async def after_reset(harness, phy, asserted, tasks, nullified_before, what):
    for task in tasks:
        await task
    await Timer(2, "us")
    cut = [packet for packet in phy.tx_nullified[nullified_before:] if packet.t_last >= asserted]
    harness.log.info("%s: %d TLPs nullified after the reset, partner took %d", what, len(cut),
                     phy.dll.stats["nullified"])
    assert len(cut) <= 1, f"{what}: {len(cut)} TLPs nullified by one host reset"
    assert phy.dll.stats["bad_tlp"] == 0 and phy.dll.stats["nak_sent"] == 0, \
        f"{what}: partner counted {phy.dll.stats['bad_tlp']} bad TLPs and sent {phy.dll.stats['nak_sent']} Naks"
    await bring_up_all(harness)
    for port in harness.ports:
        status = await harness.apb_read(rm.port_reg(port, CONTAIN_STATUS))
        assert status == 0, f"{what}: port {port} CONTAIN_STATUS {status:#x} after bring-up"


@cocotb.test()
async def test_host_reset_during_slow_tlp(dut):
    """Host resets of 2 to 40 and 60 to 200 cycles while a 512-byte MWr crawls onto a PHY that takes a
    beat in about one cycle in seven. The cut TLP is nullified or lost with the link, never bad."""
    harness = ContainHarness(dut)
    await harness.start()
    phy = harness.phy(SLOW_PORT)
    await harness.set_mps_mrrs(SLOW_PORT, mps_code=harness.params.mps_code_supported)
    await harness.sync()
    lengths = [harness.rng.randint(2, 40), harness.rng.randint(2, 40), harness.rng.randint(60, 200)]
    for attempt, cycles in enumerate(lengths):
        address, _, _ = await harness.target(SLOW_PORT)
        phy.tx_stall_probability = 0.85
        tasks = [cocotb.start_soon(harness.write(address + WRITE_BYTES * index, harness.rng.randbytes(WRITE_BYTES),
                                                 awid=index)) for index in range(6)]
        nullified_before = len(phy.tx_nullified)
        deadline = now_ns() + 20_000
        while not mwr_on_wire(phy):
            assert now_ns() < deadline, "no memory write reached the wire"
            await RisingEdge(dut.link_clk_i)
        for _ in range(harness.rng.randint(0, 8)):
            await RisingEdge(dut.link_clk_i)
        asserted = await host_reset(harness, cycles)
        phy.tx_stall_probability = 0.0
        await after_reset(harness, phy, asserted, tasks, nullified_before,
                          f"attempt {attempt}, reset of {cycles} host cycles")
    phy.tx_stall_probability = 0.85
    await harness.mmio_check(SLOW_PORT)
    phy.tx_stall_probability = 0.0
    await harness.finish(allow_strays=True)


@cocotb.test()
async def test_host_reset_mid_traffic(dut):
    """Host resets of random length at random moments of MMIO writes and reads to both ports, one port
    behind a slow PHY. Every check on the restart path must hold and both ports must recover."""
    harness = ContainHarness(dut)
    await harness.start()
    phy = harness.phy(SLOW_PORT)
    await harness.set_mps_mrrs(SLOW_PORT, mps_code=harness.params.mps_code_supported)
    await harness.sync()
    for attempt in range(4):
        phy.tx_stall_probability = 0.85
        tasks = []
        for port in harness.ports:
            address, _, _ = await harness.target(port)
            for index in range(4):
                place = address + 0x400 * index
                tasks.append(cocotb.start_soon(harness.write(place, harness.rng.randbytes(WRITE_BYTES),
                                                             awid=2 * index)))
                tasks.append(cocotb.start_soon(harness.read(place + 0x2000, 256, arid=2 * index + 1)))
        await Timer(harness.rng.randint(100, 3000), "ns")
        cycles = harness.rng.randint(2, 200)
        nullified_before = len(phy.tx_nullified)
        asserted = await host_reset(harness, cycles)
        phy.tx_stall_probability = 0.0
        await after_reset(harness, phy, asserted, tasks, nullified_before,
                          f"attempt {attempt}, reset of {cycles} host cycles")
    for port in harness.ports:
        await harness.mmio_check(port)
    await harness.finish(allow_strays=True)


async def error_view(harness, port):
    errors = await harness.apb_read(rm.port_reg(port, ERR_STATUS))
    status, resp = await harness.cfg_read(harness.root_cfg(port, DEVICE_CONTROL))
    assert resp == OKAY
    contain = await harness.apb_read(rm.port_reg(port, CONTAIN_STATUS))
    irq = harness.env.irq.err[port]
    return errors, status >> 16 & 0xf, contain, irq


@cocotb.test()
async def test_turn_off_link_down(dut):
    """PME_Turn_Off, PME_TO_Ack and L2/L3 Ready, then PERST# and the link down. No error is logged for
    that link down, and the port may be contained for it."""
    harness = await start(dut)
    port = 0
    phy = harness.phy(port)
    await harness.apb_write(rm.port_reg(port, IRQ_CTRL), 1)
    for attempt in range(2):
        await harness.sync()
        entries = phy.l1_entries
        phy.auto_l23 = True
        await harness.apb_write(rm.port_reg(port, PME_CTRL), 0x5)
        await wait_until(lambda: phy.l1_entries > entries and phy.state == L2, dut.link_clk_i, 40_000,
                         "L2/L3 Ready")
        request = int(dut.phy_pm_req_o.value) >> (2 * port) & 3
        assert request == 3, f"phy_pm_req_o {request} in L2/L3 Ready"
        errors, device, contain, irq = await error_view(harness, port)
        assert (errors, device, contain, irq) == (0, 0, 0, 0), \
            f"attempt {attempt}: before the power-down ERR_STATUS {errors:#x}, Device Status {device:#x}, " \
            f"CONTAIN_STATUS {contain:#x}, irq_err_o {irq}"
        await Timer(harness.rng.randint(0, 2000), "ns")

        # power removed: PERST# with the port still enabled
        await harness.apb_write(rm.port_reg(port, PORT_CTRL), PORT_CTRL_ENABLE)
        harness.trigger(port, None, "link down after L2/L3 Ready", now_ns(), reasons=[], optional=["link_down"])
        await wait_until(lambda: not phy.link_up, dut.link_clk_i, 2000, "link down after PERST#")
        await Timer(2, "us")
        errors, device, contain, irq = await error_view(harness, port)
        assert errors & rc.err_bit("surprise_down") == 0, f"attempt {attempt}: ERR_STATUS {errors:#x} logs a " \
            "surprise down after L2/L3 Ready"
        assert errors == 0, f"attempt {attempt}: ERR_STATUS {errors:#x} after the power-down"
        assert device == 0, f"attempt {attempt}: Device Status error bits {device:#x} after the power-down"
        assert contain & ~rc.contain_bit("link_down") == 0, f"attempt {attempt}: CONTAIN_STATUS {contain:#x}"
        assert irq == 0, f"attempt {attempt}: irq_err_o set after the power-down"
        status = await harness.apb_read(rm.port_reg(port, PORT_STATUS))
        harness.log.info("attempt %d: after the power-down CONTAIN_STATUS %#x, PORT_STATUS %#x", attempt, contain,
                         status)

        # power restored
        phy.auto_l23 = False
        harness.targets.clear()
        await harness.env.bringup(port, global_setup=False)
        await harness.sync()
        await harness.mmio_check(port)
    await harness.finish(allow_strays=True)
