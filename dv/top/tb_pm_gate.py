import random

import cocotb
from cocotb.triggers import Combine, RisingEdge, Timer
from cocotbext.axi import AxiResp

import ref_contain as rc
import ref_model as rm
from phy import L0, L1, MSG_PM_PME
from ref_inbound import tlp_kind
from ref_pm import ASPM_L11, ASPM_L12, PmModel, ltr_field
from scoreboard import now_ns
from tb_common import completion_for
from tb_contain_common import ContainHarness, split_completions
from tb_dma_lib import MPS_CODES, DmaHarness, wait_reads
from tb_pm_common import configure_pm, credits_settle, ltr, poll_reg, request_aspm_l1, wait_in_l1, wait_l0, wait_until

OKAY = AxiResp.OKAY
SLVERR = AxiResp.SLVERR
DECERR = AxiResp.DECERR

HOST_NS = 1.876
T_POWER_ON_US = 2
THRESHOLD = 100 | 2 << 10
SUBSTATES = {"l1": 0, "l12": ASPM_L11 | ASPM_L12}
PORT_STATUS = 0x004
CONTAIN_STATUS = 0x008
CPL_TIMEOUT = 0x010
ERR_STATUS = 0x030
PME_STATUS = 0x070
INTX_STATUS = 0x078
TIMEOUT_BIT = 1 << rm.ERR_CODES["completion_timeout"]
UNEXPECTED_BIT = 1 << rm.ERR_CODES["unexpected_completion"]
OUTBOUND_IDLE = 1 << 20
MSI_BASE = 0xFEE0_0000
UNMAPPED = 0x7ff0_0000_0000
SLOT = 0x400
STREAM_BASE = 0x8000
# host cycles of silence on a port before new traffic, all well past a 16-cycle gate delay
GAPS = (40, 200, 1000, 4000)
# LTR values that meet THRESHOLD, so ASPM L1 always reaches L1.2 when it is enabled
MEETING_LTRS = ((ltr_field(200, 2), ltr_field(3, 4)),
                (ltr_field(0, 0, required=False), ltr_field(0, 0, required=False)))


class GateHarness(DmaHarness):
    """Inbound model and endpoint requesters, with the link epoch of each port for the credit check."""

    def __init__(self, dut, **options):
        super().__init__(dut, **options)
        self.pm = None
        self.epoch = {}
        self.l1ss = {}
        self.errors_expected = {}
        self.gate_starts = {}

    async def start(self, **options):
        await super().start(**options)
        self.pm = PmModel(self.model)
        self.epoch = {port: 0.0 for port in self.ports}
        for port in self.ports:
            self.phy(port).ep_l1ss = True
            await configure_pm(self, port, aspm=2, l1ss=0, t_power_on_us=T_POWER_ON_US, threshold=THRESHOLD,
                               l1_idle=32, pme_ctrl=0x2)
            self.l1ss[port] = 0
            self.errors_expected[port] = 0
        for port in self.ports:
            assert host_gate(self.dut, port) is not None, \
                f"port {port}: no host-clock gate enable at g_port[{port}].u_port.u_gate_host_port.en_i"

    def host_address(self, port, offset):
        return self.low(port, offset)

    def gate_sample(self, port):
        """Notes whether the port's host-clock gate is closed as traffic starts."""
        handle = host_gate(self.dut, port)
        starts = self.gate_starts.setdefault(port, [0, 0])
        starts[1] += 1
        if not int(handle.value):
            starts[0] += 1


def host_gate(dut, port):
    try:
        return dut[f"g_port[{port}]"].u_port.u_gate_host_port.en_i
    except (AttributeError, IndexError, KeyError):
        return None


class GateContainHarness(GateHarness, ContainHarness):
    """The same with the containment rules in the scoreboard."""

    async def _watchdog(self):
        await Timer(2_000_000, "ns")
        raise AssertionError("watchdog: test still running after 2 ms")


async def gap(harness, cycles):
    """Host cycles with no request from the testbench."""
    if cycles > 0:
        await Timer(round(cycles * HOST_NS, 3), "ns")
    await RisingEdge(harness.dut.aclk_i)
    for port in harness.ports:
        harness.gate_sample(port)


# link states

async def port_quiet(harness, port, quiet_ns=500, timeout_us=100):
    """The endpoint of one port has nothing queued or unanswered and m_axi and msi are idle, for a while."""
    dma = harness.dma[port]
    since = None
    deadline = now_ns() + 1000 * timeout_us
    while now_ns() < deadline:
        if dma.idle() and harness.monitor.outstanding() == (0, 0, 0):
            since = since or now_ns()
            if now_ns() - since >= quiet_ns:
                return
        else:
            since = None
        await Timer(50, "ns")
    raise AssertionError(f"port {port}: endpoint traffic did not settle in {timeout_us} us, "
                         f"m_axi and msi outstanding {harness.monitor.outstanding()}")


async def enter_state(harness, port, state, residency_us):
    """Takes an idle port into 'l0' (stays as it is), 'l1' (ASPM L1.0) or 'l12' (ASPM L1.2) and holds it
    there for the residency. The endpoint asks for L1 once its own traffic has retired."""
    pm = harness.pm
    phy = harness.phy(port)
    if state == "l0":
        await Timer(residency_us, "us")
        return None
    if harness.l1ss[port] != SUBSTATES[state]:
        await configure_pm(harness, port, l1ss=SUBSTATES[state])
        harness.l1ss[port] = SUBSTATES[state]
    await port_quiet(harness, port)
    phy.credits_settled = True
    answer = await request_aspm_l1(harness, port)
    assert answer == pm.aspm_l1_response(port) == "accept", f"port {port} ASPM L1 answered {answer}"
    entry = pm.l1_entry(port, "aspm")
    assert entry.substate == (2 if state == "l12" else 0), \
        f"port {port}: the model chose L1.{entry.substate} for {state}"
    await wait_in_l1(harness, port, entry.substate)
    phy.credits_settled = False
    await Timer(residency_us, "us")
    assert phy.state == L1, f"port {port} left L1 during an idle residency of {residency_us} us"
    harness.gate_sample(port)
    return phy.l1_stays[-1]


async def back_in_l0(harness, port):
    if harness.phy(port).state != L0:
        await wait_l0(harness, port)


# outbound traffic

class Stream:
    """MMIO writes and reads on one port until stopped, each read checked against the write before it."""

    def __init__(self, harness, port):
        self.harness = harness
        self.port = port
        self.rng = random.Random(harness.rng.random())
        self.running = True
        self.count = 0
        self.task = None

    async def start(self):
        self.address, _, bar = await self.harness.target(self.port)
        self.region = self.harness.region(self.port, bar)
        self.task = cocotb.start_soon(self._run())
        return self

    async def _run(self):
        while self.running:
            slots = self.rng.sample(range(8), self.rng.randint(1, 4))
            await Combine(*[cocotb.start_soon(self._pair(slot)) for slot in slots])
            self.count += len(slots)
            await Timer(self.rng.randrange(2, 40), "ns")

    async def _pair(self, slot):
        offset = STREAM_BASE + slot * SLOT + self.rng.randrange(0, 0x100)
        payload = self.rng.randbytes(self.rng.choice([4, 64, 256, 512]))
        ident = 0x10 + slot
        written = await self.harness.write(self.address + offset, payload, awid=ident)
        assert written.resp == OKAY, f"stream on port {self.port}: write answered {written.resp}"
        result = await self.harness.read(self.address + offset, len(payload), arid=ident)
        assert (result.resp, bytes(result.data)) == (OKAY, payload), \
            f"stream on port {self.port}: read back at {offset:#x} differs"

    async def stop(self):
        self.running = False
        await self.task
        assert self.count, f"stream on port {self.port} made no request"
        return self.count


def slot_offsets(rng, count):
    return [slot * SLOT + rng.randrange(0, 0x40) * 4 for slot in rng.sample(range(16), count)]


async def written_through(harness, region, offset, payload, what):
    await wait_until(lambda: bytes(region[offset:offset + len(payload)]) == payload, harness.dut.aclk_i, 40000,
                     f"{what}: {len(payload)} bytes at {offset:#x} in the endpoint")


async def mmio_write(harness, port, offset, payload, ident, what):
    axi, _, bar = await harness.target(port)
    result = await harness.write(axi + offset, payload, awid=ident)
    if result.resp != OKAY:
        raise AssertionError(f"{what}: write at {offset:#x} answered {result.resp}\n  {await diagnosis(harness, port)}")
    await written_through(harness, harness.region(port, bar), offset, payload, what)


async def mmio_read(harness, port, offset, length, ident, what):
    axi, _, bar = await harness.target(port)
    region = harness.region(port, bar)
    expected = bytes(region[offset:offset + length])
    result = await harness.read(axi + offset, length, arid=ident)
    if (result.resp, bytes(result.data)) != (OKAY, expected):
        raise AssertionError(f"{what}: read of {length} bytes at {offset:#x} answered {result.resp} with other "
                             f"data\n  {await diagnosis(harness, port)}")


async def endpoint_cfg_read(harness, port, what):
    ep = harness.env.ep[port]
    address = harness.ecam(harness.model.cfg[port].secondary_bus, 0, 0, 0)
    value, resp = await harness.cfg_read(address)
    assert (resp, value) == (OKAY, ep.device_id << 16 | ep.vendor_id), \
        f"{what}: endpoint ID read {value:#010x} with {resp}"


async def root_cfg_read(harness, port, what):
    value, resp = await harness.cfg_read(harness.root_cfg(port, 0))
    assert resp == OKAY, f"{what}: root port ID read answered {resp}"


OUTBOUND_KINDS = ("write", "read", "cfg read", "root cfg read", "write burst", "read burst", "mixed burst")


async def outbound(harness, port, kind, what):
    """One kind of host request to an idle port, single or as a burst of requests at once."""
    rng = harness.rng
    offsets = slot_offsets(rng, 6)
    if kind == "write":
        await mmio_write(harness, port, offsets[0], rng.randbytes(rng.choice([1, 4, 33, 256, 700])), 0x20, what)
    elif kind == "read":
        await mmio_read(harness, port, offsets[0], rng.choice([1, 4, 64, 300, 1024]), 0x21, what)
    elif kind == "cfg read":
        await endpoint_cfg_read(harness, port, what)
    elif kind == "root cfg read":
        await root_cfg_read(harness, port, what)
    else:
        jobs = []
        for index, offset in enumerate(offsets):
            write = kind == "write burst" or (kind == "mixed burst" and index % 2)
            if write:
                payload = rng.randbytes(rng.choice([4, 128, 512, 900]))
                jobs.append(mmio_write(harness, port, offset, payload, 0x20 + index, what))
            else:
                jobs.append(mmio_read(harness, port, offset, rng.choice([4, 200, 512, 1000]), 0x28 + index, what))
        if kind == "mixed burst":
            jobs.append(endpoint_cfg_read(harness, port, what))
        await Combine(*[cocotb.start_soon(job) for job in jobs])


# inbound traffic

INBOUND_KINDS = ("dma write", "dma read", "msi", "intx", "pme", "ltr", "intx")


class Inbound:
    """Requests and messages of the endpoint behind each port, each checked where it takes effect."""

    def __init__(self, harness):
        self.harness = harness
        self.wires = {port: 0 for port in harness.ports}

    async def run(self, port, kind, what):
        harness = self.harness
        rng = harness.rng
        dma = harness.dma[port]
        clock = harness.dut.aclk_i
        if kind == "dma write":
            writes = []
            for _ in range(rng.randint(1, 3)):
                address = harness.host_address(port, rng.randrange(0, 0x4000) * 4)
                data = rng.randbytes(rng.choice([4, 64, 300, 512, 1500]))
                dma.write(address, data)
                writes.append((address, data))
            # later writes of the round win where the random places overlap
            mem = harness.env.mem
            image = harness.image
            for address, data in writes:
                await wait_until(lambda a=address, n=len(data): mem.read(a, n) == image.expect(a, n), clock, 40000,
                                 f"{what}: DMA write of {len(data)} bytes at {address:#x} in host memory")
        elif kind == "dma read":
            # every place is filled before the first read, so overlapping places have one right answer
            places = [(harness.host_address(port, 0x10000 + rng.randrange(0, 0x4000) * 4),
                       rng.choice([4, 64, 256, 700, 2048])) for _ in range(rng.randint(1, 3))]
            for address, length in places:
                harness.image.fill(address, length)
            reads = []
            for address, length in places:
                reads += await dma.read(address, length)
            await wait_reads(reads, timeout_us=60)
            harness.check_reads(reads)
        elif kind == "msi":
            queue = harness.env.msi.queue
            before = len(queue)
            sent = []
            for _ in range(rng.randint(1, 2)):
                address = MSI_BASE + 4 * rng.randrange(0, 0x100)
                value = rng.getrandbits(32)
                dma.msi(address, value)
                sent.append((address, value))
            await wait_until(lambda: len(queue) >= before + len(sent), clock, 40000, f"{what}: MSI writes")
            got = [(address, value) for address, value, _, _ in list(queue)[before:]]
            assert got == sent, f"{what}: MSI writes {got}, sent {sent}"
        elif kind == "intx":
            pin = 0
            asserted = not self.wires[port] & 1
            dma.intx(pin, asserted)
            self.wires[port] = int(asserted)
            bit = (pin + port) % 4
            await wait_until(lambda: (int(harness.dut.irq_intx_o.value) >> bit & 1) == asserted, clock, 40000,
                             f"{what}: irq_intx_o[{bit}] {int(asserted)}")
            await poll_reg(harness, rm.port_reg(port, INTX_STATUS), lambda v: v == self.wires[port], 400,
                           f"{what}: INTX_STATUS")
        elif kind == "pme":
            pm = harness.pm
            harness.phy(port).send_message(MSG_PM_PME)
            pm.pm_pme(port, harness.ep_id(port))
            await wait_until(lambda: int(harness.dut.irq_pme_o.value) >> port & 1, clock, 40000,
                             f"{what}: irq_pme_o")
            status = await harness.apb_read(rm.port_reg(port, PME_STATUS))
            assert status == pm.pme_status_value(port), \
                f"{what}: PME_STATUS {status:#010x}, expected {pm.pme_status_value(port):#010x}"
            await harness.apb_write(rm.port_reg(port, PME_STATUS), 0x7)
            pm.clear_pme(port, 0x7)
            await wait_until(lambda: not int(harness.dut.irq_pme_o.value) >> port & 1, clock, 200,
                             f"{what}: irq_pme_o low after the clear")
        elif kind == "ltr":
            await ltr(harness, port, harness.pm, *rng.choice(MEETING_LTRS), cycles=40000)
        else:
            raise ValueError(kind)


# end of a test

async def diagnosis(harness, port):
    """The port's status and first logged error, for failure messages."""
    names = {PORT_STATUS: "PORT_STATUS", CONTAIN_STATUS: "CONTAIN_STATUS", ERR_STATUS: "ERR_STATUS",
             0x038: "ERR_LOG_CODE", 0x040: "ERR_LOG_HDR0", 0x044: "ERR_LOG_HDR1", 0x048: "ERR_LOG_HDR2",
             0x04c: "ERR_LOG_HDR3"}
    values = [f"{name} {await harness.apb_read(rm.port_reg(port, offset)):#010x}" for offset, name in names.items()]
    return f"port {port}: " + ", ".join(values)


async def quiet_finish(harness, allow_strays=False):
    """Everything sent has arrived exactly once and nothing is outstanding anywhere."""
    await harness.drain()
    await harness.idle()
    await Timer(500, "ns")

    # every credit the endpoints used comes back, at the latest with the periodic UpdateFC
    for port in harness.ports:
        await credits_settle(harness, port, cycles=20000)
    errors = [e for e in harness.sb.check(allow_strays=allow_strays) if not e.startswith("inbound:")]
    harness.run_checker()
    checker = harness.checker
    checker.check_mmio_order(harness.sb.requests)
    for port in harness.ports:
        checker.check_credits(port, harness.phy(port), since=harness.epoch[port], expect_all_returned=False)
    errors += checker.errors
    errors += harness.image.differences()
    for port in harness.ports:
        phy = harness.phy(port)
        errors += [text for _, text in phy.errors[:4]]
        seen = [entry for entry in harness.sb.link.tx if entry.port == port]
        if len(seen) != len(phy.tx_log):
            errors.append(f"port {port}: link monitor saw {len(seen)} TLPs sent, the endpoint {len(phy.tx_log)}")

        # each posted write the model expects left exactly once
        expected = sum(len(request.expected.tlps) for request in harness.sb.requests
                       if request.expected is not None and request.expected.kind == "mem_write"
                       and request.expected.target.port == port)
        sent = sum(1 for record in phy.tx_log if record.tlp.fmt_type in rm.MEM_WRITE_TYPES)
        if sent != expected or harness.sb.posted[port]:
            errors.append(f"port {port}: {sent} MWr TLPs reached the endpoint, the model expects {expected}")
        if phy.dll.tx_queue or phy.dll.replay_buffer:
            errors.append(f"port {port}: the endpoint still holds {len(phy.dll.tx_queue)} queued and "
                          f"{len(phy.dll.replay_buffer)} unacknowledged TLPs")
    msi = sum(1 for entry in harness.sb.link.rx
              if checker.action(entry.tlp, entry.port, entry.t_last) == "msi")
    if len(harness.env.msi.queue) != msi:
        errors.append(f"{len(harness.env.msi.queue)} writes on the MSI port for {msi} MSI TLPs received")
    if harness.monitor.outstanding() != (0, 0, 0):
        errors.append(f"m_axi and msi bursts outstanding {harness.monitor.outstanding()}")
    assert not errors, f"{len(errors)} errors:\n  " + "\n  ".join(errors[:40])

    for port in harness.ports:
        # the bit can drop for a moment while the port sends a DLLP, so it is given a short while
        await poll_reg(harness, rm.port_reg(port, PORT_STATUS), lambda v: v & OUTBOUND_IDLE, 2000,
                       f"port {port} outbound idle at the end")
        value = await harness.apb_read(rm.port_reg(port, ERR_STATUS))
        assert value == harness.errors_expected[port], \
            f"port {port} ERR_STATUS {value:#x}, expected {harness.errors_expected[port]:#x}"
    harness.log.info("inbound model: %s", dict(sorted(checker.stats.items())))
    for port in harness.ports:
        closed, starts = harness.gate_starts.get(port, (0, 0))
        harness.log.info("port %d host gate closed at %d of %d idle gap and L1 residency ends", port, closed, starts)
        assert closed, f"port {port}: the host-clock gate was open at the end of all {starts} idle gaps and L1 stays"
    return checker


# tests

@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_outbound_after_idle(dut):
    """MMIO and configuration requests to a port that has been idle in L0, L1 or L1.2, alone or as a burst,
    while the other port streams MMIO traffic."""
    harness = GateHarness(dut)
    await harness.start()
    rng = harness.rng
    for port in harness.ports:
        await harness.target(port)
    # each kind once from L0 and once from L1 or L1.2, on one port or the other
    plan = {port: [] for port in harness.ports}
    for kind in OUTBOUND_KINDS:
        states = ["l0", rng.choice(["l1", "l12"])]
        rng.shuffle(states)
        for port, state in zip(harness.ports, states):
            plan[port].append((kind, state))
    for idle, busy in ((0, 1), (1, 0)):
        stream = await Stream(harness, busy).start()
        rounds = plan[idle]
        rng.shuffle(rounds)
        for index, (kind, state) in enumerate(rounds):
            what = f"port {idle} round {index} ({kind} after {state})"
            cycles = rng.choice(GAPS)
            stay = await enter_state(harness, idle, state, rng.choice([2, 4]))
            await gap(harness, cycles)
            await outbound(harness, idle, kind, what)
            if stay is not None and kind == "root cfg read":
                # the root port's own configuration space needs no link, so the endpoint ends the stay
                harness.phy(idle).ep_clkreq_wake()
            await back_in_l0(harness, idle)
            if stay is not None and kind != "root cfg read":
                assert stay["exit"] is not None and stay["cause"] != "endpoint", \
                    f"{what}: L1 left by {stay['cause']}"
            harness.log.info("%s: done after %d idle host cycles", what, cycles)
        count = await stream.stop()
        harness.log.info("port %d streamed %d write and read pairs", busy, count)
    await harness.sync()
    await quiet_finish(harness)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_inbound_after_idle(dut):
    """DMA writes and reads, MSI, INTx, PM_PME and LTR from an endpoint that has been idle in L0, or in ASPM
    L1 or L1.2 that the endpoint leaves to send them."""
    harness = GateHarness(dut)
    await harness.start()
    rng = harness.rng
    inbound = Inbound(harness)
    rounds = [(kind, state) for state in ("l0", "l1", "l12") for kind in INBOUND_KINDS]
    rng.shuffle(rounds)
    for index, (kind, state) in enumerate(rounds):
        port = harness.ports[index % len(harness.ports)]
        what = f"port {port} round {index} ({kind} from {state})"
        stay = await enter_state(harness, port, state, rng.choice([1, 3, 5]))
        await gap(harness, rng.choice(GAPS))
        await inbound.run(port, kind, what)
        await back_in_l0(harness, port)
        if stay is not None:
            woken = stay["cause"] == "endpoint" or stay["woken_by"][-1:] == ["endpoint"]
            assert stay["exit"] is not None and woken, \
                f"{what}: L1 left by {stay['cause']}, CLKREQ# asserted by {stay['woken_by']}"
    for port in harness.ports:
        if inbound.wires[port]:
            await inbound.run(port, "intx", f"port {port} final deassert")
    await quiet_finish(harness)


def shared_gate(dut):
    try:
        return dut.u_gate_host_shared.en_i
    except AttributeError:
        return None


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_all_ports_idle(dut):
    """Traffic from either side on one port while every port has been idle in L1 or L1.2, so the host units
    shared by the ports are behind a closed gate too."""
    harness = GateHarness(dut)
    await harness.start()
    rng = harness.rng
    inbound = Inbound(harness)
    handle = shared_gate(dut)
    assert handle is not None, "no shared host-clock gate enable at u_gate_host_shared.en_i"
    kinds = list(INBOUND_KINDS) + ["write", "read", "cfg read", "mixed burst"]
    rng.shuffle(kinds)
    closed = 0
    for index, kind in enumerate(kinds):
        port = harness.ports[index % len(harness.ports)]
        for each in harness.ports:
            if harness.phy(each).state != L1:
                await enter_state(harness, each, rng.choice(["l1", "l12"]), 0.2)
        await gap(harness, rng.choice([1000, 4000]))
        if all(harness.phy(each).state == L1 for each in harness.ports) and not int(handle.value):
            closed += 1
        what = f"port {port} round {index} ({kind} with every port idle in L1)"
        if kind in OUTBOUND_KINDS:
            await outbound(harness, port, kind, what)
        else:
            await inbound.run(port, kind, what)
        await back_in_l0(harness, port)
    for port in harness.ports:
        if harness.phy(port).state == L1:
            harness.phy(port).ep_clkreq_wake()
        await back_in_l0(harness, port)
        if inbound.wires[port]:
            await inbound.run(port, "intx", f"port {port} final deassert")
    harness.log.info("shared host gate closed at %d of %d round starts", closed, len(kinds))
    assert closed, f"the shared host-clock gate was open at the start of all {len(kinds)} rounds"
    await quiet_finish(harness)


async def held_read(harness, port, offset, length, ident):
    """An MMIO read whose MRd TLPs the endpoint never sees, so the test answers them itself."""
    axi, _, bar = await harness.target(port)
    pcie = harness.bars(port)[0][1]
    start = pcie + offset
    held = harness.intercept(port, lambda tlp: tlp_kind(tlp) in rm.MEM_READ_TYPES
                             and start <= tlp.address < start + length)
    answered = []

    async def read():
        result = await harness.read(axi + offset, length, arid=ident)
        answered.append(now_ns())
        return result

    task = cocotb.start_soon(read())
    mrrs = harness.model.cfg[port].mrrs_bytes
    tlps = (start + length - 1) // mrrs - start // mrrs + 1
    await wait_until(lambda: len(held) == tlps, harness.dut.aclk_i, 20000, f"port {port}: {tlps} MRd TLPs sent")
    held.stop()
    task.answered = answered
    return task, list(held), harness.region(port, bar), pcie


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_late_completion(dut):
    """An MMIO read answered thousands of link cycles late, with the host side idle and the link in L0, L1
    or L1.2 meanwhile, and completions split and spread out. Then completion timeouts with the port idle."""
    harness = GateHarness(dut)
    await harness.start()
    rng = harness.rng
    cases = [(port, state) for port in harness.ports for state in ("l0", "l1", "l12")]
    rng.shuffle(cases)
    for index, (port, state) in enumerate(cases):
        what = f"port {port} case {index} (completion late in {state})"
        offset = rng.randrange(0, 0x20) * SLOT
        length = rng.choice([4, 64, 512, 1024])
        task, held, region, pcie = await held_read(harness, port, offset, length, 0x30 + index)
        delay = rng.choice([2000, 5000, 10000])
        await enter_state(harness, port, state, delay * 2.0 / 1000)
        for tlp in held:
            pieces = split_completions(tlp, harness.ep_id(port), region, pcie) if rng.random() < 0.5 \
                else [completion_for(tlp, harness.ep_id(port), region, pcie)]
            for piece in pieces:
                harness.send_tlp(port, piece)
                await gap(harness, rng.choice(GAPS))
        result = await task
        assert (result.resp, bytes(result.data)) == (OKAY, bytes(region[offset:offset + length])), \
            f"{what}: read answered {result.resp}"
        await back_in_l0(harness, port)
        harness.log.info("%s: %d bytes completed after %d link cycles", what, length, delay)

    # completion timeouts on an otherwise idle port, long enough for the link to reach L1.2 first
    timeout_us = 12
    window_ns = timeout_us * 1000 + 1000 + harness.params.num_tags * HOST_NS + 200
    for port in harness.ports:
        await harness.set_port_reg(port, CPL_TIMEOUT, timeout_us)
        for state in ("l0", "l12"):
            what = f"port {port} completion timeout in {state}"
            await harness.apb_write(rm.port_reg(port, ERR_STATUS), 0xffffffff)
            start = now_ns()
            task, held, region, pcie = await held_read(harness, port, 0x100, 64, 0x38)
            await enter_state(harness, port, state, 0.5)
            result = await task
            elapsed = task.answered[0] - start
            assert (result.resp, bytes(result.data)) == (SLVERR, b"\xff" * 64), f"{what}: answered {result.resp}"
            assert timeout_us * 1000 <= elapsed <= window_ns, f"{what}: answered after {elapsed:.0f} ns"
            await poll_reg(harness, rm.port_reg(port, ERR_STATUS), lambda v: v == TIMEOUT_BIT, 400,
                           f"{what}: ERR_STATUS")

            # the completion turns up after the timeout and is dropped
            harness.send_tlp(port, completion_for(held[0], harness.ep_id(port), region, pcie))
            await poll_reg(harness, rm.port_reg(port, ERR_STATUS), lambda v: v == TIMEOUT_BIT | UNEXPECTED_BIT,
                           20000, f"{what}: ERR_STATUS after the late completion")
            await back_in_l0(harness, port)
            await mmio_read(harness, port, 0x200, 64, 0x39, f"{what}: read after")
        await harness.set_port_reg(port, CPL_TIMEOUT, 10000)
        harness.errors_expected[port] = TIMEOUT_BIT | UNEXPECTED_BIT
    await quiet_finish(harness, allow_strays=True)


RACE_INBOUND = ("dma write", "dma read", "msi", "clkreq")
RACE_OUTBOUND = ("write", "read", "cfg read", "read burst")


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_wake_race(dut):
    """Host requests that reach a port around the cycle its link side wakes for the endpoint, with the
    skew random on both sides, from L0 idle, L1 and L1.2."""
    harness = GateHarness(dut)
    await harness.start()
    rng = harness.rng
    inbound = Inbound(harness)
    clock = harness.dut.aclk_i
    skews = []
    plan = [(port, state) for port in harness.ports for state in ("l0", "l1", "l12")] * 2
    rng.shuffle(plan)
    for index, (port, state) in enumerate(plan):
        source = rng.choice(RACE_INBOUND)
        kind = rng.choice(RACE_OUTBOUND)
        # the link side of L1.2 wakes T_POWER_ON after CLKREQ#, so its window is wider
        late = T_POWER_ON_US * 1000 + 800 if state == "l12" else 200
        skew = 0 if rng.random() < 0.2 else round(rng.uniform(-150, late) / HOST_NS)
        what = f"port {port} round {index} ({source} and {kind} from {state}, skew {skew} host cycles)"
        stay = await enter_state(harness, port, state, rng.choice([1, 3]))
        await gap(harness, rng.choice(GAPS))

        async def endpoint():
            if source == "clkreq":
                if harness.phy(port).state == L1:
                    harness.phy(port).ep_clkreq_wake()
            else:
                await inbound.run(port, source, what)

        await RisingEdge(clock)
        if skew < 0:
            host = cocotb.start_soon(outbound(harness, port, kind, what))
            await gap(harness, -skew)
            device = cocotb.start_soon(endpoint())
        else:
            device = cocotb.start_soon(endpoint())
            await gap(harness, skew)
            host = cocotb.start_soon(outbound(harness, port, kind, what))
        await Combine(host, device)
        await back_in_l0(harness, port)
        if stay is not None:
            assert stay["exit"] is not None, f"{what}: still in L1"
        skews.append(skew)
        harness.log.info("%s: done", what)
    for port in harness.ports:
        if inbound.wires[port]:
            await inbound.run(port, "intx", f"port {port} final deassert")
    harness.log.info("skews in host cycles: %s", sorted(skews))
    await quiet_finish(harness)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_gate_close_race(dut):
    """Requests from either side that reach a port 0 to 60 host cycles after its link entered L1, a sweep
    across the cycles in which its gates close."""
    harness = GateHarness(dut)
    await harness.start()
    rng = harness.rng
    inbound = Inbound(harness)
    kinds = ("write", "read", "dma write", "msi")
    for index, delay in enumerate(range(0, 64, 4)):
        port = harness.ports[index % len(harness.ports)]
        state = "l12" if index // 2 % 2 else "l1"
        kind = kinds[index % len(kinds)]
        what = f"port {port} round {index} ({kind} {delay} host cycles after L1 entry, {state} enabled)"
        if harness.l1ss[port] != SUBSTATES[state]:
            await configure_pm(harness, port, l1ss=SUBSTATES[state])
            harness.l1ss[port] = SUBSTATES[state]
        await port_quiet(harness, port)
        await Timer(rng.randrange(100, 1000), "ns")
        assert await request_aspm_l1(harness, port) == harness.pm.aspm_l1_response(port) == "accept", what
        await gap(harness, delay)
        if kind in ("write", "read"):
            await outbound(harness, port, kind, what)
        else:
            await inbound.run(port, kind, what)
        await back_in_l0(harness, port)
        stay = harness.phy(port).l1_stays[-1]
        assert stay["exit"] is not None, f"{what}: still in L1"
        harness.log.info("%s: L1 from %.0f to %.0f ns", what, stay["enter"], stay["exit"])
    await quiet_finish(harness)


def check_bound(harness, trigger):
    """Every request the trigger caught was answered within the containment bound."""
    errors = [e for e in harness.sb.check(allow_pending=True, allow_strays=True) if not e.startswith("inbound:")]
    assert not errors, "scoreboard errors:\n  " + "\n  ".join(errors[:40])
    bound = harness.sb.bound(trigger)
    harness.record(rc.bound_line(trigger.label, bound.cycles), f"port {trigger.port}, {bound.requests} requests")
    assert not bound.late, "responses later than the bound:\n  " + "\n  ".join(bound.late[:20])


async def recovered_traffic(harness, inbound, port, what):
    rng = harness.rng
    await outbound(harness, port, rng.choice(["write burst", "mixed burst"]), what)
    await outbound(harness, port, "read", what)
    for kind in ("dma write", "dma read", "msi"):
        await inbound.run(port, kind, what)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_contain_idle(dut):
    """Software and surprise link down containment of a port idle in L0 or L1.2 while the other port
    streams, then release and new traffic both ways."""
    harness = GateContainHarness(dut)
    await harness.start()
    rng = harness.rng
    inbound = Inbound(harness)
    # each trigger from each state, and each port contained once from L0 and once from L1.2
    states = ["l0", "l12"]
    rng.shuffle(states)
    cases = [("software", states[0]), ("software", states[1]), ("link down", states[1]),
             ("link down", states[0])]
    for index, (trigger_kind, state) in enumerate(cases):
        port = harness.ports[index % len(harness.ports)]
        other = next(p for p in harness.ports if p != port)
        what = f"port {port} case {index} ({trigger_kind} from {state})"
        stream = await Stream(harness, other).start()
        await outbound(harness, port, "write", what)
        await inbound.run(port, "dma write", what)
        await enter_state(harness, port, state, rng.choice([2, 5]))
        await gap(harness, rng.choice(GAPS))

        # every inbound TLP so far must be checked before the trigger may cut the link
        await port_quiet(harness, port)
        errors = harness.run_checker()
        assert not errors, f"{what}: before the trigger:\n  " + "\n  ".join(errors[:20])
        if trigger_kind == "software":
            trigger = await harness.software_trigger(port, what)
            bits = rc.contain_bit("software")
        else:
            time = now_ns()
            harness.phy(port).surprise_down(300)
            trigger = harness.trigger(port, "link_down", what, time)
            bits = rc.contain_bit("link_down") | rc.contain_bit("fatal")
            harness.errors_expected[port] |= 1 << rm.ERR_CODES["surprise_down"]
        harness.cuts.append(trigger.time)
        harness.pm.link_down(port)
        await harness.wait_disabled(port, trigger.time - 100)
        # the model applies a link-side trigger this much later
        await Timer(rc.TRIGGER_SLACK_NS, "ns")

        # requests to the contained port are answered at once
        axi, _, _ = await harness.target(port)
        read = await harness.read(axi + 0x100, 64, arid=0x31)
        write = await harness.write(axi + 0x140, rng.randbytes(64), awid=0x31)
        assert read.resp == SLVERR and bytes(read.data) == b"\xff" * 64, f"{what}: read answered {read.resp}"
        assert write.resp == SLVERR, f"{what}: write answered {write.resp}"
        check_bound(harness, trigger)
        await harness.expect_status(port, bits)

        await gap(harness, rng.choice(GAPS))
        await harness.release(port)
        harness.epoch[port] = trigger.time
        status = await harness.apb_read(rm.port_reg(port, PORT_STATUS))
        assert not status & 0x4, f"{what}: PORT_STATUS {status:#x} still contained"
        await gap(harness, rng.choice(GAPS))
        await recovered_traffic(harness, inbound, port, what)
        await stream.stop()
        harness.log.info("%s: released and carrying traffic", what)
        await harness.apb_write(rm.port_reg(port, ERR_STATUS), 0xffffffff)
        harness.errors_expected[port] = 0
    await quiet_finish(harness, allow_strays=True)


async def host_reset_guard(harness, errors):
    quiet = ("s_axi_awready_o", "s_axi_wready_o", "s_axi_arready_o", "apb_pready_o", "m_axi_awvalid_o",
             "m_axi_wvalid_o", "m_axi_arvalid_o", "msi_awvalid_o", "msi_wvalid_o")
    dut = harness.dut
    edge = RisingEdge(dut.aclk_i)
    await edge
    while not int(dut.aresetn_i.value):
        for name in quiet:
            if int(getattr(dut, name).value):
                errors.append(f"{name} high at {now_ns():.1f} ns during host reset")
        await edge


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_host_reset_in_l1(dut):
    """A host reset alone with one port idle in L1.2 and the other in L1, then bring-up and traffic."""
    harness = GateContainHarness(dut)
    await harness.start()
    rng = harness.rng
    inbound = Inbound(harness)
    env = harness.env
    for port in harness.ports:
        await outbound(harness, port, "mixed burst", f"port {port} before")
        await inbound.run(port, "dma write", f"port {port} before")
    states = {port: "l12" if port == harness.ports[0] else "l1" for port in harness.ports}
    for port, state in states.items():
        await enter_state(harness, port, state, 0.2)
    await gap(harness, rng.choice([2000, 3000]))
    for port, state in states.items():
        assert harness.phy(port).state == L1, f"port {port} left {state} before the reset"
    await harness.drain()
    errors = harness.run_checker()
    assert not errors, "before the reset:\n  " + "\n  ".join(errors[:20])

    await RisingEdge(dut.aclk_i)
    await Timer(0.3, "ns")
    dut.aresetn_i.value = 0
    asserted = now_ns()
    harness.sb.domain_reset("host", asserted)
    harness.cuts.append(asserted)
    guard_errors = []
    guard = cocotb.start_soon(host_reset_guard(harness, guard_errors))
    await gap(harness, 16)
    dut.aresetn_i.value = 1
    await guard
    assert not guard_errors, "\n".join(guard_errors[:10])
    for port in harness.ports:
        harness.pm.link_down(port)
        await wait_until(lambda p=port: not harness.phy(p).link_up, harness.dut.link_clk_i, 4000,
                         f"port {port} link down after the host reset")

    result = await harness.read(UNMAPPED, 32, arid=0x33)
    assert result.resp == DECERR and bytes(result.data) == b"\xff" * 32, f"first read answered {result.resp}"
    for port in harness.ports:
        await harness.expect_status(port, rc.contain_bit("host_reset"))

    # software brings both ports up again, and both carry traffic and enter L1 again
    harness.targets.clear()
    for port in harness.ports:
        await env.bringup(port, mps=MPS_CODES[512], mrrs=MPS_CODES[512], global_setup=port == harness.ports[0])
        harness._endpoint_sizes(port, 512, 512)
        harness.epoch[port] = asserted
        harness.l1ss[port] = 0
    await harness.sync()
    harness.snapshot()
    for port in harness.ports:
        await configure_pm(harness, port, aspm=2, l1ss=0, t_power_on_us=T_POWER_ON_US, threshold=THRESHOLD,
                           l1_idle=32, pme_ctrl=0x2)
        await recovered_traffic(harness, inbound, port, f"port {port} after the reset")
    for port in harness.ports:
        await enter_state(harness, port, "l12", rng.choice([2, 4]))
        await gap(harness, rng.choice(GAPS))
        await outbound(harness, port, "read", f"port {port} from L1.2 after the reset")
        await back_in_l0(harness, port)
    await quiet_finish(harness, allow_strays=True)
