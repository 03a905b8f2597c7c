import cocotb
from cocotb.triggers import Event, RisingEdge, Timer
from cocotbext.axi.axi_master import AxiReadRespCmd
from cocotbext.axi.constants import AxiProt

import ref_contain as rc
import ref_model as rm
from env import CLOCKS
from scoreboard import now_ns
from tb_contain_common import (CONTAIN_STATUS, DECERR, OKAY, PORT_STATUS, SLVERR, UNMAPPED, ContainHarness,
                               Traffic, places)

QUIET = {
    "host": {"s_axi_awready_o": 0, "s_axi_wready_o": 0, "s_axi_arready_o": 0, "apb_pready_o": 0,
             "m_axi_awvalid_o": 0, "m_axi_wvalid_o": 0, "m_axi_arvalid_o": 0, "msi_awvalid_o": 0,
             "msi_wvalid_o": 0},
    "link": {"phy_tx_valid_o": 0},
    "aon": {"perst_n_o": 0, "clkreq_n_oe_o": 0},
}


async def guard(dut, domain, errors):
    """No port of the domain accepts or offers a transfer while the domain is in reset."""
    clock, reset, _ = CLOCKS[domain]
    edge = RisingEdge(getattr(dut, clock))
    reset = getattr(dut, reset)
    await edge
    while int(reset.value) == 0:
        for name, quiet in QUIET[domain].items():
            value = int(getattr(dut, name).value)
            if value != quiet:
                errors.append(f"{name} is {value:#x} at {now_ns():.1f} ns during {domain} reset")
        await edge


def raw_read(harness, address, arid):
    """Drives one AR straight onto s_axi from now on and registers it with the AXI master, so the
    request is valid in the first cycle after a reset ends."""
    dut = harness.dut
    master = harness.axi.read_if
    event = Event()
    master.in_flight_operations += 1
    master._idle.clear()
    master.active_id[arid] += 1
    master.tag_context_manager.start_cmd(arid, AxiReadRespCmd(address, 32, 5, 1, AxiProt.NONSECURE, [1], event))
    dut.s_axi_arid_i.value = arid
    dut.s_axi_araddr_i.value = address
    dut.s_axi_arlen_i.value = 0
    dut.s_axi_arsize_i.value = 5
    dut.s_axi_arburst_i.value = 1
    dut.s_axi_arlock_i.value = 0
    dut.s_axi_arcache_i.value = 0b0011
    dut.s_axi_arprot_i.value = 0b010
    dut.s_axi_arqos_i.value = 0
    dut.s_axi_arvalid_i.value = 1
    cocotb.start_soon(_drop_valid(dut))
    return event


async def _drop_valid(dut):
    while True:
        await RisingEdge(dut.aclk_i)
        if int(dut.s_axi_arready_o.value) and int(dut.s_axi_arvalid_i.value):
            dut.s_axi_arvalid_i.value = 0
            return


async def ordered_traffic(harness, port):
    """Same-ID writes then same-ID reads of the same places, so the model checks the order of each."""
    address, size, bar = await harness.target(port)
    rng = harness.rng
    contents = {address + 0x4000 + 0x140 * index: rng.randbytes(rng.choice([8, 64, 256])) for index in range(12)}
    writes = [cocotb.start_soon(harness.write(place, data, awid=6)) for place, data in contents.items()]
    for task in writes:
        assert (await task).resp == OKAY
    reads = {place: cocotb.start_soon(harness.read(place, len(data), arid=6)) for place, data in contents.items()}
    for place, task in reads.items():
        result = await task
        assert result.resp == OKAY and result.data == contents[place], f"read back at {place:#x} after reset"
    await harness.sync()


async def domain_reset(dut, domain):
    harness = ContainHarness(dut)
    await harness.start()
    targets = await places(harness)
    victim = harness.ports[0]
    # a few round trips, so requests are in flight at every stage when the reset comes
    traffic = Traffic(harness, targets)
    await Timer(1500, "ns")

    clock, reset, _ = CLOCKS[domain]
    clock = getattr(dut, clock)
    reset = getattr(dut, reset)
    traffic.running = False
    await RisingEdge(clock)
    await Timer(0.3, "ns")
    reset.value = 0
    asserted = now_ns()
    triggers = harness.sb.domain_reset(domain, asserted)
    errors = []
    watching = cocotb.start_soon(guard(dut, domain, errors))
    apb = None
    master = harness.axi.read_if
    held = 0
    while held < 8 or not (master.read_command_queue.empty() and master.current_read_command is None
                           and master.ar_channel.idle()):
        await RisingEdge(clock)
        held += 1
        if domain == "host" and apb is None:
            apb = cocotb.start_soon(harness.apb_read(0x000))
    reset.value = 1
    released = now_ns()
    address = UNMAPPED if domain == "host" else targets[0][1]
    first = raw_read(harness, address, 0x33)
    await watching

    await first.wait()
    result = first.data
    ar = next(event for event in harness.sb.axi.events
              if event.channel == "ar" and event.ident == 0x33 and event.time >= released)
    assert ar.address == address
    answer = next(event for event in harness.sb.axi.events
                  if event.channel == "r" and event.ident == 0x33 and event.time >= released)
    harness.record(rc.bound_line(f"{domain} reset, first access after release", rc.cycles(answer.time - released)),
                   "AR valid in the first host cycle after the release")
    if domain == "host":
        assert result.resp == DECERR and result.data == b"\xff" * 32, f"first read after host reset: {result.resp}"
        assert await apb == 0x4f4e5801, "APB read across the host reset"
        for port in harness.ports:
            assert harness.disabled(port), f"port {port} link not disabled after the host reset"
    else:
        assert result.resp == SLVERR and result.data == b"\xff" * 32, \
            f"first read after {domain} reset to a contained port: {result.resp}"
        status = await harness.apb_read(rm.port_reg(victim, PORT_STATUS))
        assert status & 0x4, f"PORT_STATUS {status:#x} does not report containment"

    await traffic.stop()
    await Timer(1, "us")
    if domain == "host":
        harness.check_bounds([])
        for port in harness.ports:
            await harness.expect_status(port, rc.contain_bit("host_reset"))
        harness.targets.clear()
        for port in harness.ports:
            await harness.env.bringup(port, global_setup=port == harness.ports[0])
    else:
        harness.check_bounds(triggers)
        reason = "link_reset" if domain == "link" else "link_down"
        for port in harness.ports:
            await harness.expect_status(port, rc.contain_bit(reason))
            await harness.release(port, enumerate_endpoint=domain == "aon")
    await harness.sync()
    for port in harness.ports:
        status = await harness.apb_read(rm.port_reg(port, CONTAIN_STATUS))
        assert status == 0, f"port {port} CONTAIN_STATUS {status:#x} after release"
        await harness.mmio_check(port)
        await ordered_traffic(harness, port)
    await harness.finish(allow_strays=True)
    assert not errors, "\n".join(errors[:10])


@cocotb.test()
async def test_host_reset(dut):
    await domain_reset(dut, "host")


@cocotb.test()
async def test_link_reset(dut):
    await domain_reset(dut, "link")


@cocotb.test()
async def test_aon_reset(dut):
    await domain_reset(dut, "aon")
