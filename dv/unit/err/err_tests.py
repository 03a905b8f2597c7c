"""onx_err: error records, merged counts and messages, and containment triggers across the link to
host crossing. Expected register state comes from a model of the per-port error registers written
from the register tables of the specification (first-error log, saturating counters, root error
status with its multiple-message bits and source IDs), fed once with the stimulus and once with the
events the unit delivers."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

ACLK_PS, LINK_PS = 1876, 2000
SEED = int(os.environ.get("ONX_SEED", "1"))

# error codes and containment reasons
MALFORMED, UNSUPPORTED, POISONED, CPL_TIMEOUT, UNEXPECTED = 1, 2, 3, 4, 5
RX_OVERFLOW, FC_PROTOCOL, SURPRISE_DOWN, DLL_PROTOCOL, UR_CPL = 6, 7, 12, 16, 18
MSG_COR, MSG_NONFATAL, MSG_FATAL, MSG_LTR, MSG_PME = 0x30, 0x31, 0x33, 0x10, 0x18
# ERR_SEVERITY at reset: malformed, receiver overflow, flow control protocol, surprise down and
# data link protocol are fatal
SEVERITY_RESET = 0x0001_10C2
SOFTWARE, FATAL, NONFATAL, LINK_DOWN, HOST_RESET, LINK_RESET, STALL, FATAL_MSG = range(8)
COUNTERS = ("bad_tlp", "bad_dllp", "replay_timeout", "replay_rollover")
COUNT_MAX = 255
# host cycles from a link-side cause to the containment status: two synchronizers and a register
TRIGGER_BOUND = 12


def make_rng(name):
    return random.Random(f"{SEED}:{name}")


def header(*dwords):
    return sum((dw & 0xFFFFFFFF) << (32 * i) for i, dw in enumerate(dwords))


def message_header(code, requester, value=0):
    dw0 = (0b001 << 29) | (0b10000 << 24)
    dw1 = (requester << 16) | code
    return header(dw0, dw1, 0, value)


class RegisterModel:
    """Error status, first-error log, counters and root error registers of one port."""

    def __init__(self):
        self.status = set()
        self.log = None
        self.count = dict.fromkeys(COUNTERS, 0)
        self.root = set()
        self.source_cor = 0
        self.source_uncor = 0
        self.ltr = 0

    def record(self, code, hdr):
        if not self.status:
            self.log = (code, hdr)
        self.status.add(code)

    def counter(self, name):
        self.count[name] = min(COUNT_MAX, self.count[name] + 1)

    def message(self, kind, requester):
        if kind == "cor":
            if "cor" in self.root:
                self.root.add("multi_cor")
            self.root.add("cor")
            self.source_cor = requester
            self.status.add(13)
        else:
            if self.root & {"nonfatal", "fatal"}:
                self.root.add("multi_uncor")
            self.root.add(kind)
            self.source_uncor = requester
            self.status.add(14 if kind == "nonfatal" else 15)

    def state(self):
        return (sorted(self.status), self.log, self.count, sorted(self.root), self.source_cor,
                self.source_uncor, self.ltr)


class ErrEnv:

    def __init__(self, dut):
        self.dut = dut
        self.records = []
        self.counts = dict.fromkeys(COUNTERS, 0)
        self.messages = []
        self.ltr = []
        self.lost = []
        self.pme = []
        self.to_ack = 0
        self.retrains = 0
        self.link_pm = 0
        self.observed = RegisterModel()
        self.link_queue = []
        self.host_queue = []

    async def start(self):
        d = self.dut
        await Timer(1, unit="ps")
        for sig in (d.aclk, d.link_clk):
            sig.value = 0
        for name in ("aresetn", "link_rst_n", "link_rst_seen_host_n", "aon_rst_seen_host_n",
                     "host_rst_seen_link_n"):
            getattr(d, name).value = 0
        self.idle_link()
        self.idle_host()
        d.contain_clear.value = 0
        d.link_enabled.value = 1
        d.nonfatal_enable.value = 0
        d.fatal_msg_enable.value = 1
        d.err_fatal.value = SEVERITY_RESET
        d.link_err_fatal.value = SEVERITY_RESET
        await Timer(1, unit="ns")
        d.clocks_on.value = 1
        cocotb.start_soon(Clock(d.aclk, ACLK_PS, unit="ps").start(start_high=False))
        cocotb.start_soon(Clock(d.link_clk, LINK_PS, unit="ps").start(start_high=False))
        for _ in range(5):
            await RisingEdge(d.link_clk)
        for name in ("aresetn", "link_rst_n", "link_rst_seen_host_n", "aon_rst_seen_host_n",
                     "host_rst_seen_link_n"):
            getattr(d, name).value = 1
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.link_driver())
        cocotb.start_soon(self.host_driver())
        await self.host_cycles(40)
        assert int(d.contain_status.value) == 1 << HOST_RESET, "port must leave reset contained"
        await self.release()

    def idle_link(self):
        d = self.dut
        for name in ("filter_err_valid", "fc_err_valid", "dll_protocol", "stall", "bad_tlp",
                     "bad_dllp", "replay_timeout", "replay_rollover", "msg_valid", "retrain_ack",
                     "turn_off_sent"):
            getattr(d, name).value = 0
        for name in ("filter_err_code", "filter_err_hdr", "fc_err_code", "fc_err_hdr", "msg_hdr"):
            getattr(d, name).value = 0

    def idle_host(self):
        d = self.dut
        d.sw_trigger.value = 0
        d.tag_err_valid.value = 0
        d.tag_err_code.value = 0
        d.tag_err_hdr.value = 0
        for name in ("note_err_valid", "note_err_code", "note_err_hdr", "pm_pme",
                     "pme_requester_id", "pme_to_ack", "link_pm_event"):
            getattr(d, name).value = 0

    async def host_cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.aclk)

    async def link_cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.link_clk)

    async def release(self):
        d = self.dut
        await RisingEdge(d.aclk)
        d.contain_clear.value = 0xFF
        await RisingEdge(d.aclk)
        d.contain_clear.value = 0
        await self.host_cycles(2)
        assert not int(d.contained.value), "containment not released"
        await self.link_cycles(6)
        assert not int(d.contain_link.value), "link side still contained after release"

    async def link_driver(self):
        """Applies one dictionary of link inputs a link cycle from link_queue."""
        d = self.dut
        while True:
            await RisingEdge(d.link_clk)
            self.idle_link()
            if self.link_queue:
                for name, value in self.link_queue.pop(0).items():
                    getattr(d, name).value = value

    async def host_driver(self):
        d = self.dut
        while True:
            await RisingEdge(d.aclk)
            self.idle_host()
            if self.host_queue:
                for name, value in self.host_queue.pop(0).items():
                    getattr(d, name).value = value

    async def monitor(self):
        d = self.dut
        while True:
            await RisingEdge(d.aclk)
            await ReadOnly()
            if not int(d.aresetn.value):
                continue
            if int(d.ev_err_valid.value):
                rec = (int(d.ev_err_code.value), int(d.ev_err_hdr.value))
                self.records.append(rec)
                self.observed.record(*rec)
                if int(d.ev_err_hdr_lost.value):
                    assert rec[1] == 0, "a record without its header carries one"
                    self.lost.append(rec[0])
            for name in COUNTERS:
                if int(getattr(d, "ev_" + name).value):
                    self.counts[name] += 1
                    self.observed.counter(name)
            kinds = [k for k in ("cor", "nonfatal", "fatal")
                     if int(getattr(d, "ev_msg_err_" + k).value)]
            assert len(kinds) <= 1, "two messages in one event"
            if kinds:
                rid = int(d.ev_msg_requester_id.value)
                self.messages.append((kinds[0], rid))
                self.observed.message(kinds[0], rid)
            if int(d.ev_pm_pme.value):
                assert not kinds, "a PME and an error message share the requester id"
                self.pme.append(int(d.ev_msg_requester_id.value))
            self.to_ack += int(d.ev_pme_to_ack.value)
            self.retrains += int(d.ev_retrain_done.value)
            self.link_pm += int(d.ev_link_pm_event.value)
            if int(d.ev_ltr_valid.value):
                self.ltr.append(int(d.ev_ltr_value.value))
                self.observed.ltr = self.ltr[-1]

    async def drain(self, quiet=60, limit=20000):
        """Waits until both queues are empty and no event has appeared for quiet host cycles."""
        idle = 0
        for _ in range(limit):
            await RisingEdge(self.dut.aclk)
            busy = self.link_queue or self.host_queue
            seen = len(self.records) + len(self.messages) + sum(self.counts.values())
            if busy or seen != getattr(self, "_seen", -1):
                idle = 0
            else:
                idle += 1
            self._seen = seen
            if idle >= quiet:
                return
        raise AssertionError("events kept coming")


def check_records(sent, got):
    """Every sent record arrives once with its header, in order, or its code arrives without a
    header. Nothing else arrives."""
    full = [r for r in got if r[1] != 0 or r in sent]
    code_only = {c for c, h in got if h == 0}
    position = 0
    for rec in sent:
        if position < len(full) and full[position] == rec:
            position += 1
        else:
            assert rec[0] in code_only, f"record {rec[0]}:{rec[1]:#x} lost without its code"
    assert position == len(full), f"records arrived that were not sent or out of order: {full[position:]}"


@cocotb.test()
async def test_burst_keeps_every_event(dut):
    """A long burst of bad TLPs behind a flood of tracker records loses no link-down, stall or
    fatal cause, no count and no record code, and every record that keeps its header is exact."""
    env = ErrEnv(dut)
    await env.start()
    rng = make_rng("burst")
    d = dut
    d.dl_active.value = 1
    d.phy_link_up.value = 1
    await env.link_cycles(4)

    expected = RegisterModel()
    sent_link = []
    sent_tag = []
    burst = 600
    for i in range(burst):
        step = {"bad_tlp": 1}
        if i % 3 != 2:
            code = rng.choice([UNSUPPORTED, POISONED, UNEXPECTED])
            hdr = header(0x4000_0001, 0x0100_00FF, i, rng.getrandbits(32))
            step.update(filter_err_valid=1, filter_err_code=code, filter_err_hdr=hdr)
            sent_link.append((code, hdr))
        if i % 7 == 0:
            step["bad_dllp"] = 1
        env.link_queue.append(step)
    for i in range(500):
        hdr = header(0x4A00_0001, 0x0200_0000, i, 0)
        env.host_queue.append({"tag_err_valid": 1, "tag_err_code": UNEXPECTED,
                               "tag_err_hdr": hdr})
        sent_tag.append((UNEXPECTED, hdr))
    # a stall, a fatal record and a link-down when the crossing is backed up, all before the
    # containment they cause reaches the link side
    await env.link_cycles(burst - 40)
    fatal = (MALFORMED, header(0xDEAD, 1, 2, 3))
    env.link_queue.insert(0, {"stall": 1, "bad_tlp": 1})
    env.link_queue.insert(1, {"filter_err_valid": 1, "filter_err_code": fatal[0],
                              "filter_err_hdr": fatal[1], "bad_tlp": 1})
    insert_at = len(sent_link) - sum(1 for step in env.link_queue[2:] if "filter_err_valid" in step)
    sent_link.insert(insert_at, fatal)
    await env.link_cycles(2)
    assert not int(d.contain_link.value), "contained too early for the test"
    d.phy_link_up.value = 0
    await env.link_cycles(2)
    d.dl_active.value = 0
    await env.drain()

    status = int(d.contain_status.value)
    assert status & (1 << STALL), f"stall cause lost, status {status:#x}"
    assert status & (1 << FATAL), f"fatal cause lost, status {status:#x}"
    assert status & (1 << LINK_DOWN), f"link-down cause lost, status {status:#x}"
    assert int(d.contain_link.value)
    assert env.counts["bad_tlp"] == burst + 2, env.counts
    assert env.counts["bad_dllp"] == (burst + 6) // 7, env.counts
    tag_got = [r for r in env.records if r in sent_tag]
    assert tag_got == sent_tag, "tracker records lost or reordered"
    link_got = [r for r in env.records if r not in sent_tag and r[0] != SURPRISE_DOWN]
    check_records(sent_link, link_got)
    assert (SURPRISE_DOWN, 0) in env.records, "surprise down not logged"
    assert sorted(env.lost) == sorted(c for c, h in link_got if h == 0), \
        "a record without its header is not flagged"
    for code, hdr in sent_tag[:1] + sent_link:
        expected.record(code, hdr)
    for _ in range(burst + 2):
        expected.counter("bad_tlp")
    assert sorted(env.observed.status) == sorted(expected.status | {SURPRISE_DOWN})
    assert env.observed.count["bad_tlp"] == COUNT_MAX
    dut._log.info("burst: %d records with headers, %d code only",
                  sum(1 for r in link_got if r[1]), sum(1 for r in link_got if not r[1]))
    await env.release()


@cocotb.test()
async def test_same_cycle_records(dut):
    """Records from the receive filter, onx_fc and the data link layer in one link cycle are all
    logged with their headers."""
    env = ErrEnv(dut)
    await env.start()
    rng = make_rng("same_cycle")
    sent = []
    for i in range(40):
        f = (rng.choice([UNSUPPORTED, POISONED]), header(0x4000_0000 | i, rng.getrandbits(32), 1, 2))
        c = (FC_PROTOCOL, header(0x5000_0000 | i, rng.getrandbits(32), 3, 4))
        step = {"filter_err_valid": 1, "filter_err_code": f[0], "filter_err_hdr": f[1],
                "fc_err_valid": 1, "fc_err_code": c[0], "fc_err_hdr": c[1]}
        sent += [f, c]
        if i % 4 == 0:
            step["dll_protocol"] = 1
            sent.append((DLL_PROTOCOL, 0))
        env.link_queue.append(step)
        env.link_queue += [{}] * rng.randrange(2, 5)
    await env.drain()
    got = list(env.records)
    assert sorted(got) == sorted(sent), "a record of a shared cycle was dropped"
    # each source keeps its own order
    for pick in (lambda r: r[0] != FC_PROTOCOL and r[0] != DLL_PROTOCOL,
                 lambda r: r[0] == FC_PROTOCOL):
        assert [r for r in got if pick(r)] == [r for r in sent if pick(r)]
    assert int(dut.contain_status.value) == 1 << FATAL
    await env.release()


async def expect_trigger(env, bit, also=0):
    d = env.dut
    for cycle in range(TRIGGER_BOUND + 20):
        await RisingEdge(d.aclk)
        await ReadOnly()
        if int(d.contain_status.value):
            break
    # causes of one event cross on separate handshakes and may land a cycle apart
    for _ in range(4):
        await RisingEdge(d.aclk)
    await ReadOnly()
    status = int(d.contain_status.value)
    assert status == (1 << bit) | also, f"expected reason {bit}, status {status:#x}"
    assert int(d.contained.value)
    await RisingEdge(d.aclk)
    return cycle


async def expect_none(env, cycles=60):
    for _ in range(cycles):
        await RisingEdge(env.dut.aclk)
        assert int(env.dut.contain_status.value) == 0, "containment without an enabled trigger"


@cocotb.test()
async def test_each_trigger(dut):
    """Each trigger sets its own status bit, holds the port until software clears it, and the
    link side follows. Received error messages contain only when enabled."""
    env = ErrEnv(dut)
    await env.start()
    d = dut
    d.dl_active.value = 1
    d.phy_link_up.value = 1

    env.host_queue.append({"sw_trigger": 1})
    await expect_trigger(env, SOFTWARE)
    await env.link_cycles(6)
    assert int(d.contain_link.value), "link side not contained"
    await env.host_cycles(100)
    assert int(d.contained.value), "containment must hold until software clears it"
    await env.release()

    for code, source in ((MALFORMED, "filter"), (RX_OVERFLOW, "filter"), (FC_PROTOCOL, "fc")):
        env.link_queue.append({f"{source}_err_valid": 1, f"{source}_err_code": code,
                               f"{source}_err_hdr": header(code)})
        cycles = await expect_trigger(env, FATAL)
        assert cycles <= TRIGGER_BOUND, f"fatal cause took {cycles} host cycles"
        await env.release()
    env.link_queue.append({"dll_protocol": 1})
    await expect_trigger(env, FATAL)
    await env.release()

    # non-fatal records never contain
    env.link_queue.append({"filter_err_valid": 1, "filter_err_code": UNSUPPORTED,
                           "filter_err_hdr": 1})
    await expect_none(env)

    env.link_queue.append({"stall": 1})
    await expect_trigger(env, STALL)
    await env.release()

    for enable in (0, 1):
        d.nonfatal_enable.value = enable
        d.fatal_msg_enable.value = enable
        env.link_queue.append({"msg_valid": 1, "msg_hdr": message_header(MSG_NONFATAL, 0x0300)})
        if enable:
            await expect_trigger(env, NONFATAL)
            await env.release()
        else:
            await expect_none(env)
        env.link_queue.append({"msg_valid": 1, "msg_hdr": message_header(MSG_FATAL, 0x0308)})
        if enable:
            await expect_trigger(env, FATAL_MSG)
            await env.release()
        else:
            await expect_none(env)
    env.link_queue.append({"msg_valid": 1, "msg_hdr": message_header(MSG_COR, 0x0310)})
    await expect_none(env)

    # surprise down, fatal by default, but not a link that drops while contained
    await env.link_cycles(4)
    d.phy_link_up.value = 0
    await expect_trigger(env, LINK_DOWN, also=1 << FATAL)
    d.phy_link_up.value = 1
    await env.release()
    await env.link_cycles(4)
    env.host_queue.append({"sw_trigger": 1})
    await env.host_cycles(10)
    d.phy_link_up.value = 0
    await env.link_cycles(20)
    assert int(d.contain_status.value) == 1 << SOFTWARE, "a link disabled by containment is no surprise"
    d.phy_link_up.value = 1
    await env.release()
    await env.link_cycles(4)

    # nor a link that software disables
    d.link_enabled.value = 0
    await env.link_cycles(2)
    d.phy_link_up.value = 0
    await expect_none(env)
    d.phy_link_up.value = 1
    d.link_enabled.value = 1
    await env.link_cycles(4)

    # a reset of one domain alone
    d.link_rst_n.value = 0
    d.link_rst_seen_host_n.value = 0
    await expect_trigger(env, LINK_RESET)
    await env.host_cycles(20)
    d.contain_clear.value = 0xFF
    await env.host_cycles(3)
    d.contain_clear.value = 0
    assert int(d.contain_status.value) == 1 << LINK_RESET, "clear must not win over a held reset"
    d.link_rst_n.value = 1
    d.link_rst_seen_host_n.value = 1
    await env.link_cycles(4)
    await env.release()

    d.aon_rst_seen_host_n.value = 0
    await expect_trigger(env, LINK_DOWN)
    d.aon_rst_seen_host_n.value = 1
    await env.release()

    d.host_rst_seen_link_n.value = 0
    await env.link_cycles(1)
    await ReadOnly()
    assert int(d.contain_link.value), "link side must hold while the host is in reset"
    await RisingEdge(d.link_clk)
    d.host_rst_seen_link_n.value = 1
    d.aresetn.value = 0
    await env.host_cycles(3)
    d.aresetn.value = 1
    await env.host_cycles(3)
    assert int(d.contain_status.value) == 1 << HOST_RESET
    await env.release()


@cocotb.test()
async def test_link_down_after_turn_off(dut):
    """The first data link down after a PME_Turn_Off was sent through the port is the power-down
    it announced: the port is contained for the link down but no error is logged. The next link
    down of a link that came up again is a surprise down once more."""
    env = ErrEnv(dut)
    await env.start()
    d = dut
    d.dl_active.value = 1
    d.phy_link_up.value = 1
    await env.link_cycles(4)

    # PME_Turn_Off, PME_TO_Ack and L2/L3 Ready take their time before PERST# drops the link
    env.link_queue.append({"turn_off_sent": 1})
    await env.link_cycles(200)
    d.phy_link_up.value = 0
    await env.link_cycles(1)
    d.dl_active.value = 0
    await expect_trigger(env, LINK_DOWN)
    await env.drain()
    assert SURPRISE_DOWN not in [code for code, _ in env.records], "power-down logged as a surprise down"
    assert SURPRISE_DOWN not in env.observed.status

    # the link comes up again and drops without a PME_Turn_Off
    d.phy_link_up.value = 1
    d.dl_active.value = 1
    await env.release()
    await env.link_cycles(20)
    d.phy_link_up.value = 0
    await expect_trigger(env, LINK_DOWN, also=1 << FATAL)
    await env.drain()
    assert (SURPRISE_DOWN, 0) in env.records, "surprise down not logged"


@cocotb.test()
async def test_severity(dut):
    """A code made fatal in ERR_SEVERITY contains the port, from the tracker or the link side,
    and a code made non-fatal does not."""
    env = ErrEnv(dut)
    await env.start()
    d = dut
    d.err_fatal.value = SEVERITY_RESET | (1 << CPL_TIMEOUT)
    d.link_err_fatal.value = (SEVERITY_RESET | (1 << UNSUPPORTED)) & ~(1 << MALFORMED)
    await env.host_cycles(4)
    env.host_queue.append({"tag_err_valid": 1, "tag_err_code": CPL_TIMEOUT, "tag_err_hdr": 5})
    cycles = await expect_trigger(env, FATAL)
    assert cycles <= 2, "a fatal tracker record contains at once"
    await env.release()
    env.host_queue.append({"tag_err_valid": 1, "tag_err_code": UNEXPECTED, "tag_err_hdr": 6})
    env.link_queue.append({"filter_err_valid": 1, "filter_err_code": MALFORMED,
                           "filter_err_hdr": 7})
    await expect_none(env)
    env.link_queue.append({"filter_err_valid": 1, "filter_err_code": UNSUPPORTED,
                           "filter_err_hdr": 8})
    await expect_trigger(env, FATAL)
    await env.release()
    await env.drain()
    assert [code for code, _ in env.records] == [CPL_TIMEOUT, UNEXPECTED, MALFORMED, UNSUPPORTED]


@cocotb.test()
async def test_random_events(dut):
    """Random error messages, LTR, counters and records on fixed seeds. The register state built
    from the delivered events matches the state built from the stimulus."""
    env = ErrEnv(dut)
    await env.start()
    d = dut
    d.nonfatal_enable.value = 0
    d.fatal_msg_enable.value = 0
    rng = make_rng("random")
    expected = RegisterModel()
    sent = []
    for i in range(3000):
        step = {}
        if rng.random() < 0.3:
            code = rng.choice([MSG_COR, MSG_COR, MSG_NONFATAL, MSG_FATAL, MSG_LTR, MSG_PME])
            requester = rng.getrandbits(16)
            value = rng.getrandbits(32)
            step.update(msg_valid=1, msg_hdr=message_header(code, requester, value))
            if code == MSG_LTR:
                expected.ltr = value
            elif code != MSG_PME:
                expected.message({MSG_COR: "cor", MSG_NONFATAL: "nonfatal",
                                  MSG_FATAL: "fatal"}[code], requester)
        for name in COUNTERS:
            if rng.random() < 0.05:
                step[name] = 1
                expected.counter(name)
        if rng.random() < 0.05:
            rec = (rng.choice([UNSUPPORTED, POISONED]), rng.getrandbits(128) | 1)
            step.update(filter_err_valid=1, filter_err_code=rec[0], filter_err_hdr=rec[1])
            sent.append(rec)
            expected.record(*rec)
        env.link_queue.append(step)
        if rng.random() < 0.05:
            env.link_queue += [{}] * rng.randrange(1, 40)
    await env.drain()
    assert env.records == sent
    assert env.observed.state() == expected.state()
    assert int(d.contain_status.value) == 0


@cocotb.test()
async def test_link_reset_under_traffic(dut):
    """A link reset in the middle of a burst contains the port with reason link reset, loses
    nothing delivered after the restart, and leaves no unknown value behind."""
    env = ErrEnv(dut)
    await env.start()
    d = dut
    rng = make_rng("reset")
    for i in range(300):
        env.link_queue.append({"bad_tlp": 1, "filter_err_valid": 1, "filter_err_code": POISONED,
                               "filter_err_hdr": header(i, 7), "msg_valid": int(i % 5 == 0),
                               "msg_hdr": message_header(MSG_COR, i)})
    await env.link_cycles(rng.randrange(50, 150))
    d.link_rst_n.value = 0
    d.link_rst_seen_host_n.value = 0
    env.link_queue = []
    await env.link_cycles(10)
    d.link_rst_n.value = 1
    d.link_rst_seen_host_n.value = 1
    await env.drain()
    assert int(d.contain_status.value) & (1 << LINK_RESET)
    await env.release()

    env.records.clear()
    env.messages.clear()
    env.counts = dict.fromkeys(COUNTERS, 0)
    sent = []
    for i in range(100):
        rec = (UNSUPPORTED, header(0x100 + i, 9))
        sent.append(rec)
        env.link_queue.append({"bad_dllp": 1, "filter_err_valid": 1, "filter_err_code": rec[0],
                               "filter_err_hdr": rec[1], "msg_valid": int(i % 10 == 0),
                               "msg_hdr": message_header(MSG_COR, 0x4000 + i)})
    await env.drain()
    assert env.records == sent
    assert env.counts["bad_dllp"] == 100
    assert [m for m in env.messages] == [("cor", 0x4000 + i) for i in range(0, 100, 10)]


@cocotb.test()
async def test_host_records_and_pme(dut):
    """Dispatcher records and PME messages arrive on the host side with no backpressure while
    tracker records and link messages compete for the same event word. Every record keeps its
    place or its code, every PME keeps its requester ID, and no error message is lost."""
    env = ErrEnv(dut)
    await env.start()
    d = dut
    d.err_fatal.value = 0
    d.link_err_fatal.value = 0
    rng = make_rng("host")
    sent_note = []
    sent_tag = []
    pme_ids = []
    to_acks = 0
    expected = RegisterModel()
    for i in range(400):
        step = {}
        if i < 200 or rng.random() < 0.3:
            hdr = header(0x4A00_0000 | i, 1)
            step.update(tag_err_valid=1, tag_err_code=UNEXPECTED, tag_err_hdr=hdr)
            sent_tag.append((UNEXPECTED, hdr))
        if rng.random() < 0.4:
            rec = (rng.choice([UNSUPPORTED, POISONED, UR_CPL]), header(0x5B00_0000 | i, 2))
            step.update(note_err_valid=1, note_err_code=rec[0], note_err_hdr=rec[1])
            sent_note.append(rec)
        if rng.random() < 0.2:
            pme_ids.append(rng.getrandbits(16))
            step.update(pm_pme=1, pme_requester_id=pme_ids[-1])
        if rng.random() < 0.1:
            step["pme_to_ack"] = 1
            to_acks += 1
        env.host_queue.append(step)
    retrains = 0
    link_pm = 0
    for i in range(300):
        step = {}
        if rng.random() < 0.3:
            requester = rng.getrandbits(16)
            step.update(msg_valid=1, msg_hdr=message_header(MSG_COR, requester))
            expected.message("cor", requester)
        if i % 40 == 0:
            step["retrain_ack"] = 1
            retrains += 1
        env.link_queue.append(step)
    for i in range(50):
        env.host_queue[i]["link_pm_event"] = int(i % 3 == 0)
        link_pm += int(i % 3 == 0)
    await env.drain()
    assert [r for r in env.records if r in sent_tag] == sent_tag
    check_records(sent_note, [r for r in env.records if r not in sent_tag])
    assert sorted(env.lost) == sorted(c for c, h in env.records if h == 0)
    assert env.pme == pme_ids
    assert env.to_ack == to_acks
    assert env.retrains == retrains
    assert env.link_pm == link_pm
    assert sorted(env.observed.root) == sorted(expected.root)
    assert env.observed.source_cor == expected.source_cor
    assert int(d.contain_status.value) == 0
    dut._log.info("%d dispatcher records, %d kept their header", len(sent_note),
                  sum(1 for r in env.records if r in sent_note))


@cocotb.test()
async def test_host_reset_under_traffic(dut):
    """A host reset in the middle of a burst leaves the port contained with reason host reset and
    the link side held, and the crossings deliver exactly the events raised after the restart."""
    env = ErrEnv(dut)
    await env.start()
    d = dut
    rng = make_rng("host_reset")
    for i in range(300):
        env.link_queue.append({"bad_tlp": 1, "filter_err_valid": 1, "filter_err_code": POISONED,
                               "filter_err_hdr": header(i, 5), "msg_valid": int(i % 7 == 0),
                               "msg_hdr": message_header(MSG_COR, i)})
    await env.link_cycles(rng.randrange(50, 150))
    d.aresetn.value = 0
    d.host_rst_seen_link_n.value = 0
    env.link_queue = []
    await env.link_cycles(3)
    await ReadOnly()
    assert int(d.contain_link.value), "link side not held during the host reset"
    await env.link_cycles(10)
    d.aresetn.value = 1
    d.host_rst_seen_link_n.value = 1
    await env.drain()
    assert int(d.contain_status.value) == 1 << HOST_RESET
    await env.release()

    env.records.clear()
    env.messages.clear()
    env.counts = dict.fromkeys(COUNTERS, 0)
    sent = []
    for i in range(100):
        rec = (UNSUPPORTED, header(0x200 + i, 3))
        sent.append(rec)
        env.link_queue.append({"replay_timeout": 1, "filter_err_valid": 1,
                               "filter_err_code": rec[0], "filter_err_hdr": rec[1],
                               "msg_valid": int(i % 10 == 0),
                               "msg_hdr": message_header(MSG_NONFATAL, 0x5000 + i)})
    await env.drain()
    assert env.records == sent
    assert env.counts["replay_timeout"] == 100
    assert env.messages == [("nonfatal", 0x5000 + i) for i in range(0, 100, 10)]


@cocotb.test()
async def test_short_containment_reaches_link(dut):
    """A containment that software clears in the host cycle after it sets still contains the link
    side, whatever the phase of the two clocks. Each trial starts one link cycle later than the
    last, so the host edge moves 124 ps against the link edges and two trials in sixteen cover a
    whole host period. Fatal records from the link side alternate with software triggers."""
    env = ErrEnv(dut)
    await env.start()
    d = dut
    d.dl_active.value = 1
    d.phy_link_up.value = 1
    seen = []

    async def watch_link():
        while True:
            await RisingEdge(d.link_clk)
            if int(d.contain_link.value):
                seen.append(1)

    cocotb.start_soon(watch_link())
    missed = []
    trials = 32
    for trial in range(trials):
        await env.link_cycles(30 + trial)
        assert not int(d.contain_link.value), "link side still contained from the last trial"
        seen.clear()
        if trial % 2:
            env.host_queue.append({"sw_trigger": 1})
        else:
            env.link_queue.append({"filter_err_valid": 1, "filter_err_code": MALFORMED,
                                   "filter_err_hdr": header(0x4000_0010, trial)})
        for _ in range(TRIGGER_BOUND + 20):
            await RisingEdge(d.aclk)
            await ReadOnly()
            if int(d.contain_status.value):
                break
        assert int(d.contain_status.value), "trigger did not contain"
        await FallingEdge(d.aclk)
        d.contain_clear.value = 0xFF
        await RisingEdge(d.aclk)
        await FallingEdge(d.aclk)
        d.contain_clear.value = 0
        assert not int(d.contained.value), "containment not cleared after one host cycle"
        await env.link_cycles(40)
        if not seen:
            missed.append(trial)
    assert not missed, f"a one-cycle containment never reached the link side in trials {missed}"
    await env.drain()
