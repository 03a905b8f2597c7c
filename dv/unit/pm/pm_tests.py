"""onx_pm against the power management rules of the PCI Express base specification and the
L1 PM substates ECN, with a physical layer and endpoint modelled in pm_env."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.pcie.core.dllp import DllpType

from pm_env import (AON_CYCLES_PER_US, GUARD_CYCLES, L10, L11, L12, LINK_PER_AON, MSG_PM_ACTIVE_NAK,
                    MSG_PME_TO_ACK, MSG_PME_TURN_OFF, PM_REQ_L1, PM_REQ_L23, PM_REQ_NONE, ROOT_PORT_ID,
                    WAKE_HOLD, PmEnv, ltr_field, pin_reader, rng_for)

US = AON_CYCLES_PER_US * LINK_PER_AON
# L1.2 times: the stay is T_POWER_OFF plus T_L1.2, and T_POWER_ON and T_COMMONMODE are never below the
# port's own 10 us of L1 PM Substates Capabilities
STAY_AON = 6 * AON_CYCLES_PER_US
PORT_T_POWER_ON_US = 10
PORT_COMMON_MODE_US = 10


def l12_exit_us(t_power_on, t_common_mode=0):
    return max(t_power_on, PORT_T_POWER_ON_US) + max(t_common_mode, PORT_COMMON_MODE_US)


L12_EXIT_LIMIT = (6 + l12_exit_us(0) + 4) * US


async def enter_l1(env, kind="aspm", limit=3000):
    count = len(env.l1_entries)
    env.ep_request_l1(kind)
    await env.until(lambda: len(env.l1_entries) > count, limit, f"{kind} L1 entry")
    await env.until(lambda: env.out("in_l1"), 20, "in_l1 after the phy acknowledged")
    return env.l1_entries[-1][0]


async def exit_by_host(env, limit=3000):
    count = len(env.l1_exits)
    await env.host_pulse("host_active")
    await env.until(lambda: len(env.l1_exits) > count, limit, "L1 exit")
    await env.until(lambda: env.phy == "L0", 100, "link back in L0")
    return env.l1_exits[-1]


async def substate_settled(env, expected, limit=100 * LINK_PER_AON):
    await env.until(lambda: env.out("l1_substate") == expected, limit, f"substate {expected}")
    await env.cycles(20 * LINK_PER_AON)
    assert env.out("l1_substate") == expected


@cocotb.test()
async def test_l0s(dut):
    """L0s is requested after L0S_IDLE idle cycles when enabled, and left as soon as anything is to
    be sent; an owed Ack or a disabled L0s keeps the transmitter in L0."""
    env = PmEnv(dut)
    await env.start()
    env.config(l0s_idle=40)
    await env.cycles(300)
    assert env.l0s_entries == 0 and env.out("phy_pm_req") == PM_REQ_NONE, "L0s while disabled"

    env.tx_pending = 1
    env.config(aspm_l0s=1)
    await env.cycles(20)
    env.tx_pending = 0
    start = env.cycle
    await env.until(lambda: env.out("phy_pm_req") == 1, 200, "L0s request")
    idle = env.cycle - start
    assert 40 <= idle <= 46, f"L0s requested after {idle} idle cycles, L0S_IDLE is 40"
    await env.until(lambda: env.out("in_l0s"), 20, "in_l0s")

    # a tlp to send ends L0s at once
    env.tx_pending = 1
    mark = env.cycle
    await env.until(lambda: env.out("phy_pm_req") == PM_REQ_NONE, 10, "L0s exit request")
    assert env.cycle - mark <= 3
    await env.cycles(10)
    assert not env.out("in_l0s")
    env.tx_pending = 0

    # an Ack owed is something to send
    env.ack_owed = 1
    await env.until(lambda: env.out("phy_pm_req") == PM_REQ_NONE, 100, "L0s left")
    entries = env.l0s_entries
    await env.cycles(300)
    assert env.l0s_entries == entries and env.out("phy_pm_req") == PM_REQ_NONE
    env.ack_owed = 0
    await env.until(lambda: env.out("in_l0s"), 200, "L0s again")
    env.check()


@cocotb.test()
async def test_aspm_l1_accept(dut):
    """An ASPM L1 request is accepted when enabled and idle: new TLPs are blocked, owed UpdateFCs
    flushed, PM_Request_Ack repeated until the phy reports L1, the link clocks gated, and the
    link leaves L1 when the host has work."""
    env = PmEnv(dut)
    await env.start()
    env.config(aspm_l1=1, l1_idle=64)
    await env.cycles(100)
    entered = await enter_l1(env)
    assert env.requests_acked(), "no PM_Request_Ack"
    assert not env.messages, "no message expected"
    assert env.out("phy_pm_req") == PM_REQ_L1 and env.out("tx_block") and env.out("dll_block")
    assert env.out("l1_substate") == L10 and env.out("clkreq_n_oe") == 1

    # every link-clock region is gated once L1 has held
    await env.until(lambda: env.out("link_gate") == 0, WAKE_HOLD + 8, "link clock gates closed")
    assert env.cycle - entered >= WAKE_HOLD - 4
    acks = len(env.requests_acked())
    await env.cycles(400)
    assert len(env.requests_acked()) == acks, "PM_Request_Ack after L1 entry"
    assert env.out("link_gate") == 0

    # host work opens the gates and takes the link out of L1
    mark = env.cycle
    await env.host_pulse("host_active")
    await env.until(lambda: env.out("link_gate") == 0xFF, 30, "gates open on host work")
    await env.until(lambda: env.out("phy_pm_req") == PM_REQ_NONE, 300, "exit request")
    await env.until(lambda: env.phy == "L0", 100, "L0")
    await env.cycles(4)
    assert not env.out("tx_block") and not env.out("in_l1")
    assert env.cycle - mark < 400
    env.check()


@cocotb.test()
async def test_aspm_l1_reject(dut):
    """A request is answered with PM_Active_State_Nak when ASPM L1 is disabled, a TLP is waiting,
    or the port has not been idle for L1_IDLE cycles; further requests are ignored for the guard
    time, and a later request is accepted."""
    env = PmEnv(dut)
    await env.start()

    async def expect_nak(reason):
        before = len(env.messages_of(MSG_PM_ACTIVE_NAK))
        mark = env.cycle
        env.ep_request_l1("aspm")
        await env.until(lambda: len(env.messages_of(MSG_PM_ACTIVE_NAK)) > before, 200, f"Nak ({reason})")
        cycle, tlp = env.messages_of(MSG_PM_ACTIVE_NAK)[-1]
        assert tlp.fmt == 0b001 and tlp.type == 0b10100, f"Nak is a local message without data: {tlp!r}"
        assert int(tlp.requester_id) == ROOT_PORT_ID and tlp.length == 0 and tlp.tag == 0
        assert not env.requests_acked(mark), f"PM_Request_Ack after a rejected request ({reason})"
        await env.cycles(40)
        assert env.ep_request is None, "the endpoint keeps requesting after the Nak"
        return cycle

    # ASPM L1 disabled
    await env.cycles(100)
    nak = await expect_nak("disabled")
    assert not env.out("tx_block"), "a rejected request blocks nothing"

    # stale requests inside the guard time are ignored
    for _ in range(3):
        env.pending_rx.append(("dllp", DllpType.PM_ACT_ST_REQ_L1))
        await env.cycles(300)
    assert len(env.messages_of(MSG_PM_ACTIVE_NAK)) == 1, "second Nak inside the guard time"
    assert env.cycle - nak < GUARD_CYCLES
    await env.cycles(GUARD_CYCLES)

    # a tlp waiting
    env.config(aspm_l1=1, l1_idle=64)
    env.tx_pending = 1
    await env.cycles(5)
    await expect_nak("tlp waiting")
    env.tx_pending = 0
    await env.cycles(GUARD_CYCLES + 100)

    # not idle long enough
    env.config(l1_idle=1500)
    env.tx_acked = 0
    await env.cycles(20)
    env.tx_acked = 1
    await env.cycles(100)
    await expect_nak("L1_IDLE not reached")
    await env.cycles(GUARD_CYCLES + 100)

    # idle, enabled: accepted
    env.config(l1_idle=64)
    await enter_l1(env)
    assert len(env.messages_of(MSG_PM_ACTIVE_NAK)) == 3
    assert all(int(env.dut.commit_cls.value) == 0 for _ in [0])
    await exit_by_host(env)
    env.check()


@cocotb.test()
async def test_sw_l1(dut):
    """PM_Enter_L1 from a device put in D3hot is accepted with ASPM disabled; the port waits until
    every TLP is acknowledged and no Ack or UpdateFC is owed before PM_Request_Ack."""
    env = PmEnv(dut)
    await env.start()
    await env.cycles(100)
    env.tx_acked = 0
    env.ack_owed = 1
    env.update_owed = 1
    mark = env.cycle
    env.ep_request_l1("l1")
    await env.until(lambda: env.out("tx_block"), 300, "TLPs blocked")
    assert env.out("fc_flush"), "owed UpdateFCs are flushed during the handshake"
    await env.cycles(300)
    assert not env.requests_acked(mark), "PM_Request_Ack with a TLP unacknowledged"
    env.update_owed = 0
    await env.cycles(100)
    env.ack_owed = 0
    await env.cycles(100)
    assert not env.requests_acked(mark)
    env.tx_acked = 1
    await env.until(lambda: env.requests_acked(mark), 60, "PM_Request_Ack once quiet")
    await env.until(lambda: env.l1_entries, 200, "L1")
    assert env.out("phy_pm_req") == PM_REQ_L1

    # a tlp to send takes the link out
    await env.cycles(100)
    env.tx_pending = 1
    await env.until(lambda: env.l1_exits, 300, "exit on a TLP to send")
    env.tx_pending = 0
    await env.until(lambda: not env.out("tx_block"), 100, "unblocked")
    env.check()


@cocotb.test()
async def test_nak_during_l1_request(dut):
    """A Nak that arrives while PM_Request_Ack is being sent: the port stops the acknowledgements,
    withdraws its L1 request while the replay runs, and resumes once everything is acknowledged."""
    env = PmEnv(dut)
    await env.start()
    env.config(aspm_l1=1, l1_idle=64)
    await env.cycles(100)
    env.drop_req_acks = 1
    env.ep_request_l1("aspm")
    await env.until(lambda: env.requests_acked(), 400, "first PM_Request_Ack")
    first = env.cycle

    # the partner's Nak makes the replay buffer unacknowledged and the replay fills the transmit path
    env.tx_acked = 0
    env.dllp_queue += 1
    await env.until(lambda: env.out("phy_pm_req") == PM_REQ_NONE, 10, "request withdrawn")
    await env.cycles(200)
    assert len(env.requests_acked()) == 1, "PM_Request_Ack during the replay"
    assert not env.l1_entries, "L1 during the replay"
    assert env.out("tx_block"), "new TLPs stay blocked"

    env.tx_acked = 1
    await env.until(lambda: env.l1_entries, 400, "L1 after the replay")
    assert len(env.requests_acked()) >= 2 and env.requests_acked()[1] > first + 200
    await exit_by_host(env)
    env.check()


@cocotb.test()
async def test_entry_abandoned(dut):
    """The port withdraws its L1 request for an UpdateFC that became owed after PM_Request_Ack, but
    the phy, already counting down, enters L1 and leaves it again: the port abandons the handshake
    at once instead of waiting out the entry timeout, and sends no further PM_Request_Ack."""
    env = PmEnv(dut)
    await env.start()
    await env.cycles(100)
    mark = env.cycle
    env.ep_request_l1("l1")
    await env.until(lambda: env.requests_acked(mark), 400, "PM_Request_Ack")
    await env.until(lambda: env.phy_count, 20, "phy counting down to L1")
    env.update_owed = 1
    await env.until(lambda: env.out("phy_pm_req") == PM_REQ_NONE, 10, "request withdrawn")
    await env.until(lambda: env.l1_exits, 100, "phy in L1 and out again")
    exit_cycle = env.l1_exits[-1]
    assert env.l1_entries and env.l1_entries[-1][0] < exit_cycle
    await env.cycles(20)
    env.update_owed = 0
    await env.until(lambda: not env.out("tx_block"), 300, "handshake abandoned")
    await env.cycles(500)
    assert not env.requests_acked(exit_cycle), "PM_Request_Ack after the phy left L1"
    assert env.out("phy_pm_req") == PM_REQ_NONE and not env.out("tx_block")
    env.check()


LTR_THRESHOLD = (100, 2)  # 102.4 us


async def substate_case(env, kind, ltr, expected):
    if ltr is not None:
        env.ep_send_ltr(*ltr)
        await env.cycles(30 * LINK_PER_AON)
    await enter_l1(env, kind)
    await substate_settled(env, expected)
    assert env.out("clkreq_n_oe") == 0, "CLKREQ# released in a substate"
    await exit_by_host(env, limit=L12_EXIT_LIMIT)
    await env.until(lambda: env.out("l1_substate") == L10, 40 * LINK_PER_AON, "L1.0 after exit")


@cocotb.test()
async def test_l1_substates(dut):
    """L1.2 or L1.1 by the rules: ASPM L1 takes L1.2 when the last LTR meets the threshold (a
    clear requirement bit meets every threshold, and no LTR counts as clear); software-directed L1
    takes L1.2 whenever PCI-PM L1.2 is enabled. L12_RESIDENCY counts always-on cycles in L1.2."""
    env = PmEnv(dut)
    await env.start(l1ss_enable=1, l11_enable=1, aspm_l11_enable=1, aspm_l12_enable=1,
                    ltr_threshold_value=LTR_THRESHOLD[0], ltr_threshold_scale=LTR_THRESHOLD[1], t_power_on=1)
    env.ep_l1ss = True
    env.config(aspm_l1=1, l1_idle=64)
    await env.cycles(100)

    below = ltr_field(10_000)
    above = ltr_field(1_000_000)
    await substate_case(env, "aspm", None, L12)
    await substate_case(env, "aspm", (below, below), L11)
    await substate_case(env, "aspm", (above, above), L12)
    await substate_case(env, "aspm", (above, below), L11)
    await substate_case(env, "aspm", (0, 0), L12)
    await substate_case(env, "aspm", (below & 0x7FFF, above), L12)
    await substate_case(env, "l1", (below, below), L11)
    env.config(l12_enable=1)
    await substate_case(env, "l1", (below, below), L12)

    # residency counts in L1.2 only, and clears on request
    await env.host_pulse("l12_residency_clear")
    await env.cycles(40 * LINK_PER_AON)
    assert env.out("l12_residency") == 0
    env.ep_send_ltr(below, below)
    await env.cycles(30 * LINK_PER_AON)
    await enter_l1(env, "aspm")
    await substate_settled(env, L11)
    await env.cycles(200 * LINK_PER_AON)
    assert env.out("l12_residency") == 0, "residency counted in L1.1"
    await exit_by_host(env, limit=L12_EXIT_LIMIT)
    env.ep_send_ltr(above, above)
    await env.cycles(30 * LINK_PER_AON)
    await enter_l1(env, "aspm")
    await substate_settled(env, L12)
    start = env.out("l12_residency")
    await env.cycles(300 * LINK_PER_AON)
    counted = env.out("l12_residency") - start
    assert 290 <= counted <= 310, f"{counted} always-on cycles counted over 300"
    await exit_by_host(env, limit=L12_EXIT_LIMIT)
    await env.cycles(40 * LINK_PER_AON)
    total = env.out("l12_residency")
    await env.cycles(100 * LINK_PER_AON)
    assert env.out("l12_residency") == total, "residency counted outside L1.2"
    await env.host_pulse("l12_residency_clear")
    await env.cycles(40 * LINK_PER_AON)
    assert env.out("l12_residency") == 0
    env.check()


async def stays_l10(env, kind):
    # past L1_IDLE since the last exit, so an ASPM request is accepted
    await env.cycles(200)
    await enter_l1(env, kind)
    await env.cycles(60 * LINK_PER_AON)
    assert env.out("l1_substate") == L10 and env.out("clkreq_n_oe") == 1, f"{kind} L1 left L1.0"
    await exit_by_host(env)


async def short_release(dut, l12):
    env = PmEnv(dut)
    t_power_on = 2
    await env.start(l1ss_enable=1, l11_enable=1, aspm_l11_enable=1, aspm_l12_enable=l12,
                    t_power_on=t_power_on)
    env.ep_l1ss = True
    env.config(aspm_l1=1, l1_idle=64)
    await env.cycles(100)
    await enter_l1(env, "aspm")
    await env.until(lambda: int(dut.clkreq_n.value) == 1, 40 * LINK_PER_AON, "line released")
    env.ep_want_exit = True
    mark = env.cycle
    await env.until(lambda: env.ep_clkreq_n == 0, 4, "endpoint CLKREQ#")
    high = env.cycle - mark
    assert high <= 2, f"line high for {high} link cycles, the case needs it inside one always-on cycle"
    await env.until(lambda: env.out("phy_pm_req") == PM_REQ_NONE, (l12_exit_us(t_power_on) + 2) * US,
                    "exit after the short CLKREQ# release")
    await env.until(lambda: env.phy == "L0", 100, "L0")
    env.check()


@cocotb.test()
async def test_clkreq_short_release_l12(dut):
    """The endpoint takes CLKREQ# back a link cycle after the port released it, far inside one
    always-on cycle. Having seen the line high it waits in L1.2 for the port to take the link out of
    L1, so the port must catch the short high and exit after T_POWER_ON."""
    await short_release(dut, 1)


@cocotb.test()
async def test_clkreq_short_release_l11(dut):
    """The same with only L1.1 allowed, which exits without T_POWER_ON."""
    await short_release(dut, 0)


@cocotb.test()
async def test_l11_enables(dut):
    """ASPM L1.1 and PCI-PM L1.1 are enabled separately: each allows L1.1 only after its own kind of
    L1 entry, and with neither the port keeps CLKREQ# asserted in L1."""
    env = PmEnv(dut)
    await env.start(l1ss_enable=1, aspm_l11_enable=1, t_power_on=1)
    env.ep_l1ss = True
    env.config(aspm_l1=1, l1_idle=64)
    await env.cycles(100)

    await substate_case(env, "aspm", None, L11)
    await stays_l10(env, "l1")

    env.config(aspm_l11_enable=0, l11_enable=1)
    await env.cycles(40 * LINK_PER_AON)
    await substate_case(env, "l1", None, L11)
    await stays_l10(env, "aspm")

    env.config(l11_enable=0)
    await env.cycles(40 * LINK_PER_AON)
    await stays_l10(env, "aspm")
    await stays_l10(env, "l1")
    env.check()


@cocotb.test()
async def test_clkreq_exit(dut):
    """Exit from L1.2 by the endpoint asserting CLKREQ# and by the port: CLKREQ# is driven first,
    T_POWER_ON passes, then the link is asked back to L0. L1.1 exits without T_POWER_ON."""
    env = PmEnv(dut)
    t_power_on = 3
    await env.start(l1ss_enable=1, l11_enable=1, aspm_l11_enable=1, aspm_l12_enable=1, t_power_on=t_power_on)
    env.ep_l1ss = True
    env.config(aspm_l1=1, l1_idle=64)
    await env.cycles(100)

    # endpoint asserts CLKREQ# in L1.2
    await enter_l1(env, "aspm")
    await substate_settled(env, L12)
    env.ep_want_exit = True
    await env.until(lambda: env.ep_clkreq_n == 0, 20, "endpoint CLKREQ#")
    asserted = env.cycle
    await env.until(lambda: env.out("clkreq_n_oe"), 6 * LINK_PER_AON, "port drives CLKREQ#")
    exit_time = l12_exit_us(t_power_on) * US
    await env.until(lambda: env.out("phy_pm_req") == PM_REQ_NONE, 2 * exit_time, "exit request")
    waited = env.cycle - asserted
    assert exit_time <= waited <= exit_time + 12 * LINK_PER_AON, \
        f"exit requested {waited} link cycles after CLKREQ#, T_POWER_ON plus T_COMMONMODE is {exit_time}"
    await env.until(lambda: env.phy == "L0", 100, "L0")
    await env.until(lambda: env.out("l1_substate") == L10, 40 * LINK_PER_AON, "substate cleared")

    # port exits L1.2 for host work
    await env.cycles(100)
    await enter_l1(env, "aspm")
    await substate_settled(env, L12)
    mark = env.cycle
    await env.host_pulse("host_active")
    await env.until(lambda: env.out("clkreq_n_oe"), (STAY_AON + 10) * LINK_PER_AON, "port drives CLKREQ#")
    driven = env.cycle
    await env.until(lambda: env.out("phy_pm_req") == PM_REQ_NONE, 2 * exit_time, "exit request")
    assert env.cycle - driven >= exit_time - LINK_PER_AON
    assert env.cycle - mark <= exit_time + (STAY_AON + 15) * LINK_PER_AON
    await env.until(lambda: env.phy == "L0", 100, "L0")

    # L1.1: CLKREQ# from the endpoint ends it without T_POWER_ON
    env.config(aspm_l12_enable=0)
    await env.cycles(40 * LINK_PER_AON)
    await enter_l1(env, "aspm")
    await substate_settled(env, L11)
    env.ep_want_exit = True
    await env.until(lambda: env.ep_clkreq_n == 0, 20, "endpoint CLKREQ#")
    asserted = env.cycle
    await env.until(lambda: env.out("phy_pm_req") == PM_REQ_NONE, t_power_on * US, "exit request")
    assert env.cycle - asserted < 12 * LINK_PER_AON
    await env.until(lambda: env.phy == "L0", 100, "L0")
    env.check()


def last_rise(env):
    return [cycle for cycle, line in env.line_edges if line == 1][-1]


async def l12_port_exit(env, t_power_on, t_common_mode, what):
    """Enter L1.2, ask for an exit at once, and check the stay and the exit time on the pins."""
    env.config(t_power_on=t_power_on, t_common_mode=t_common_mode)
    await env.cycles(40 * LINK_PER_AON)
    await enter_l1(env, "aspm")
    await substate_settled(env, L12)
    rise = last_rise(env)
    await env.host_pulse("host_active")
    await env.until(lambda: env.out("clkreq_n_oe"), (STAY_AON + 20) * LINK_PER_AON, f"CLKREQ# ({what})")
    driven = env.cycle
    stay = driven - rise
    assert STAY_AON * LINK_PER_AON <= stay <= (STAY_AON + 10) * LINK_PER_AON, \
        f"{what}: CLKREQ# asserted {stay} link cycles after the line rose, the stay is {STAY_AON} always-on cycles"
    exit_time = l12_exit_us(t_power_on, t_common_mode) * US
    await env.until(lambda: env.out("phy_pm_req") == PM_REQ_NONE, exit_time + 20 * LINK_PER_AON,
                    f"exit request ({what})")
    waited = env.cycle - driven
    assert exit_time <= waited <= exit_time + 8 * LINK_PER_AON, \
        f"{what}: exit requested {waited} link cycles after CLKREQ#, expected {exit_time}"
    await env.until(lambda: env.phy == "L0", 100, "L0")
    await env.until(lambda: env.out("l1_substate") == L10, 40 * LINK_PER_AON, "substate cleared")


@cocotb.test()
async def test_l12_timing(dut):
    """L1.2 stay, T_POWER_ON and T_COMMONMODE on the pins. The port does not assert CLKREQ# until
    6 us after the line rose, however early its exit cause, and asks the phy back to L0 only after
    T_POWER_ON plus T_COMMONMODE, each at least the port's own 10 us. An endpoint that asserts CLKREQ#
    early is followed at once, and the exit time then runs from the line's fall."""
    env = PmEnv(dut)
    await env.start(l1ss_enable=1, aspm_l11_enable=1, aspm_l12_enable=1)
    env.ep_l1ss = True
    env.config(aspm_l1=1, l1_idle=64)
    await env.cycles(100)

    await l12_port_exit(env, 0, 0, "unprogrammed times")
    await l12_port_exit(env, 3, 14, "T_COMMONMODE above the floor")
    await l12_port_exit(env, 17, 2, "T_POWER_ON above the floor")

    # the endpoint asserts CLKREQ# well inside the stay
    env.config(t_power_on=12, t_common_mode=11)
    await env.cycles(40 * LINK_PER_AON)
    await enter_l1(env, "aspm")
    await substate_settled(env, L12)
    rise = last_rise(env)
    env.ep_want_exit = True
    await env.until(lambda: env.line_edges[-1][1] == 0, 40, "endpoint CLKREQ#")
    fall = env.line_edges[-1][0]
    assert fall - rise < STAY_AON * LINK_PER_AON
    await env.until(lambda: env.out("clkreq_n_oe"), 5 * LINK_PER_AON, "port follows the endpoint")
    exit_time = l12_exit_us(12, 11) * US
    await env.until(lambda: env.out("phy_pm_req") == PM_REQ_NONE, exit_time + 20 * LINK_PER_AON, "exit request")
    waited = env.cycle - fall
    assert exit_time <= waited <= exit_time + 8 * LINK_PER_AON, \
        f"exit requested {waited} link cycles after the endpoint's CLKREQ#, expected {exit_time}"
    await env.until(lambda: env.phy == "L0", 100, "L0")
    env.check()


async def resolve_apart(env, late_bit, resolved):
    """The first flops of the link to always-on synchronizer as metastability can leave them: when
    more than one input changes within an always-on cycle, late_bit keeps its old value for one
    cycle and is taken at the next edge."""
    d = env.dut
    stage = d.u_pm.u_link_aon_sync.stage_q
    first_mask = (1 << len(d.u_pm.u_link_aon_sync.d_i)) - 1
    previous = None
    while True:
        await RisingEdge(d.aon_clk)
        await Timer(1, unit="ns")
        value = int(stage.value)
        first = value & first_mask
        if previous is not None:
            changed = first ^ previous
            if bin(changed).count("1") > 1 and (changed >> late_bit) & 1:
                first ^= 1 << late_bit
                stage.value = (value & ~first_mask) | first
                resolved.append(env.cycle)
        previous = first


async def clkreq_released_in_l1_only(env, seen):
    d = env.dut
    while True:
        await RisingEdge(d.link_clk)
        await ReadOnly()
        if not int(d.clkreq_n_oe.value) and int(d.phy_pm_req.value) == PM_REQ_NONE:
            seen.append(env.cycle)


@cocotb.test()
async def test_aon_crossing_skew(dut):
    """L1 and wake_req of the link shell fall in one link cycle when a port exit from L1.2 ends.
    Synchronized one always-on cycle apart, in either order, they must not make the port release
    CLKREQ# with the link back in L0, and the stay and the exit time on the pins still hold."""
    env = PmEnv(dut)
    await env.start(l1ss_enable=1, aspm_l11_enable=1, aspm_l12_enable=1)
    env.ep_l1ss = True
    env.config(aspm_l1=1, l1_idle=64)
    await env.cycles(100)
    released = []
    cocotb.start_soon(clkreq_released_in_l1_only(env, released))
    # synchronizer inputs: {l1, l1_pcipm, wake_req}
    for late_bit, what in ((2, "L1 resolved late"), (0, "wake_req resolved late")):
        resolved = []
        skew = cocotb.start_soon(resolve_apart(env, late_bit, resolved))
        await l12_port_exit(env, 0, 0, what)
        await env.cycles(40 * LINK_PER_AON)
        skew.cancel()
        assert resolved, f"{what}: no two synchronizer inputs changed in one always-on cycle"
        assert not released, f"{what}: CLKREQ# released with phy_pm_req at L0 in link cycles {released[:4]}"
    env.check()


async def turn_off(env):
    mark = env.cycle
    await env.host_pulse("pme_turn_off")
    await env.until(lambda: env.messages_of(MSG_PME_TURN_OFF, mark), 200, "PME_Turn_Off")


async def link_down_up(env):
    env.link_up = 0
    await env.cycles(20)
    assert env.out("phy_pm_req") == PM_REQ_NONE and not env.out("tx_block")
    env.link_up = 1
    await env.cycles(100)


@cocotb.test()
async def test_pme_turn_off(dut):
    """PME_Turn_Off is sent once on request as a broadcast message, behind a busy arbiter. With
    entry to L2/L3 Ready enabled, PM_Enter_L23 takes the link to L2/L3 Ready once a PME_TO_Ack has
    been received for the PME_Turn_Off sent, and the link stays there. Without that PME_TO_Ack the
    same request is handled as L1."""
    env = PmEnv(dut)
    await env.start(pme_l23_enable=1)
    await env.cycles(100)

    await turn_off(env)
    await env.cycles(200)
    offs = env.messages_of(MSG_PME_TURN_OFF)
    assert len(offs) == 1, offs
    tlp = offs[0][1]
    assert tlp.fmt == 0b001 and tlp.type == 0b10011 and tlp.length == 0, f"broadcast message: {tlp!r}"
    assert int(tlp.requester_id) == ROOT_PORT_ID

    # a turn-off stays behind posted bursts queued before it
    env.retire_allowed = False
    env.publish(3)
    await env.cycles(2)
    mark = env.cycle
    await env.host_pulse("pme_turn_off")
    await env.cycles(1000)
    assert not env.messages_of(MSG_PME_TURN_OFF, mark), "PME_Turn_Off passed queued posted bursts"
    env.retire_allowed = True
    await env.until(lambda: env.messages_of(MSG_PME_TURN_OFF, mark), 60, "PME_Turn_Off once they retired")
    assert len(env.retired) == 3

    # PM_Enter_L23 before PME_TO_Ack is a plain L1, and so it is after a write whose byte enables
    # read as the PME_TO_Ack code
    await enter_l1(env, "l23")
    assert env.out("phy_pm_req") == PM_REQ_L1 and env.l1_entries[-1][1] == "L1"
    await exit_by_host(env)
    env.ep_send_write(first_be=MSG_PME_TO_ACK & 0xF, last_be=MSG_PME_TO_ACK >> 4)
    await env.cycles(100)
    await enter_l1(env, "l23")
    assert env.out("phy_pm_req") == PM_REQ_L1 and env.l1_entries[-1][1] == "L1", "write taken as PME_TO_Ack"
    await exit_by_host(env)

    # PME_TO_Ack received, then L2/L3 Ready, which a TLP does not leave
    env.ep_send_to_ack()
    await env.cycles(100)
    await enter_l1(env, "l23")
    assert env.out("phy_pm_req") == PM_REQ_L23 and env.l1_entries[-1][1] == "L2"
    env.tx_pending = 1
    await env.cycles(500)
    assert env.phy == "L2" and env.out("phy_pm_req") == PM_REQ_L23, "L2/L3 Ready left for a TLP"
    env.tx_pending = 0

    # the link goes down with PERST#, which ends the turn-off: a PME_TO_Ack after it does not count
    await link_down_up(env)
    env.ep_send_to_ack()
    await env.cycles(100)
    await enter_l1(env, "l23")
    assert env.out("phy_pm_req") == PM_REQ_L1 and env.l1_entries[-1][1] == "L1", "PME_TO_Ack without turn-off"
    await exit_by_host(env)

    # the receipt waits for the enable, and a new turn-off request clears it
    await turn_off(env)
    env.config(pme_l23_enable=0)
    env.ep_send_to_ack()
    await env.cycles(100)
    await enter_l1(env, "l23")
    assert env.l1_entries[-1][1] == "L1", "L2/L3 Ready while PME_CTRL[2] is clear"
    await exit_by_host(env)
    env.config(pme_l23_enable=1)
    await env.cycles(100)
    await enter_l1(env, "l23")
    assert env.l1_entries[-1][1] == "L2", "PME_TO_Ack receipt lost across L1"
    await link_down_up(env)
    await turn_off(env)
    env.ep_send_to_ack()
    await env.cycles(100)
    await turn_off(env)
    await enter_l1(env, "l23")
    assert env.l1_entries[-1][1] == "L1", "PME_TO_Ack kept across a new turn-off"
    await exit_by_host(env)

    # a PM_Enter_L23 that overtook the PME_TO_Ack: the repeat after it gives L2/L3 Ready, and the
    # phy is asked for L2/L3 Ready only
    env.tx_acked = 0
    mark = env.cycle
    env.ep_request_l1("l23")
    await env.until(lambda: env.out("tx_block"), 300, "handshake started")
    env.ep_send_to_ack()
    await env.cycles(200)
    assert env.requests_sent(DllpType.PM_ENTER_L23, mark) >= 2, "endpoint did not repeat its request"
    env.tx_acked = 1
    await env.until(lambda: env.l1_entries and env.l1_entries[-1][0] > mark, 400, "entry")
    assert env.l1_entries[-1][1] == "L2" and env.out("phy_pm_req") == PM_REQ_L23
    asked = [req for cycle, req in env.pm_reqs if cycle > mark]
    assert PM_REQ_L1 not in asked, f"phy asked for L1 first: {asked}"
    await link_down_up(env)

    # a turn-off requested while in L1 takes the link out first
    env.config(aspm_l1=1, l1_idle=64)
    await env.cycles(100)
    await enter_l1(env, "aspm")
    mark = env.cycle
    await env.host_pulse("pme_turn_off")
    await env.until(lambda: env.messages_of(MSG_PME_TURN_OFF, mark), 1000, "PME_Turn_Off after exit")
    assert env.l1_exits and env.l1_exits[-1] > mark
    env.check()


# cycles from the last posted burst it waits for, or from the posted header credit, to the first
# beat of PME_Turn_Off: the arbiter hold and the message register
TURN_OFF_HOLD = 8
# posted bursts the outbound queue holds
QUEUE_BURSTS = 32


def retired_before(env, cycle):
    return sum(1 for retired in env.retired if retired < cycle)


async def publish_stream(env, gap):
    while True:
        if len(env.published) - len(env.retired) < QUEUE_BURSTS:
            env.publish()
        await env.cycles(gap)


async def drained(env):
    await env.until(lambda: len(env.retired) == len(env.published), 20 * QUEUE_BURSTS, "queue drained")


@cocotb.test()
async def test_pme_turn_off_posted_position(dut):
    """PME_Turn_Off waits for the posted bursts queued when its request reaches the link side and
    for nothing else. Later bursts keep coming, credits are withheld for longer than any drain
    limit, and a PM_Active_State_Nak still passes the waiting message. Once the position is reached
    later bursts are held, and the message goes within the hold of the last burst retiring or of
    the posted header credit arriving. A second request while one waits is merged into it with the
    later position, and a queue restart leaves nothing to wait for."""
    env = PmEnv(dut)
    await env.start()
    await env.cycles(100)

    # five bursts queued ahead of the request, none retiring yet, then a slow stream of later ones
    env.retire_allowed = False
    env.publish(5)
    await env.cycles(4)
    mark = env.cycle
    await env.host_pulse("pme_turn_off")
    await env.cycles(100)
    stream = cocotb.start_soon(publish_stream(env, 50))
    await env.cycles(3000)
    env.ep_request_l1("aspm")
    await env.until(lambda: env.messages_of(MSG_PM_ACTIVE_NAK, mark), 200, "Nak past a waiting turn-off")
    await env.cycles(2000)
    assert not env.messages_of(MSG_PME_TURN_OFF, mark), "PME_Turn_Off passed queued posted bursts"
    assert not env.out("p_hold"), "posted bursts held before the position was reached"

    # the queued bursts retire while later ones keep arriving, and no later one goes first
    stream.cancel()
    stream = cocotb.start_soon(publish_stream(env, 5))
    env.retire_allowed = True
    await env.until(lambda: env.messages_of(MSG_PME_TURN_OFF, mark), 200, "PME_Turn_Off at its position")
    sent = env.messages_of(MSG_PME_TURN_OFF, mark)[0][0]
    assert retired_before(env, sent) == 5, \
        f"{retired_before(env, sent)} bursts retired before PME_Turn_Off, expected the 5 queued ahead"
    assert sent - env.retired[4] <= TURN_OFF_HOLD + 2, \
        f"PME_Turn_Off {sent - env.retired[4]} cycles after its position"
    await env.cycles(300)
    assert len(env.retired) > 20, "later bursts stayed held after PME_Turn_Off"
    assert len(env.messages_of(MSG_PME_TURN_OFF, mark)) == 1

    # posted header credit withheld: the queued bursts go, later ones are held at the position,
    # and the message goes once the credit is shown
    env.p_hdr_avail = 0
    mark = env.cycle
    ahead = len(env.published)
    await env.host_pulse("pme_turn_off")
    await env.cycles(5000)
    assert not env.messages_of(MSG_PME_TURN_OFF, mark), "PME_Turn_Off without a posted header credit"
    assert env.out("p_hold"), "later posted bursts not held at the position"
    held = len(env.retired)
    assert ahead <= held <= ahead + 3, f"{held - ahead} bursts past the {ahead} queued at the request"
    await env.cycles(500)
    assert len(env.retired) == held, "a later burst retired while PME_Turn_Off waited for its credit"
    env.p_hdr_avail = 1
    credit = env.cycle
    await env.until(lambda: env.messages_of(MSG_PME_TURN_OFF, mark), TURN_OFF_HOLD + 4, "PME_Turn_Off on credit")
    assert env.messages_of(MSG_PME_TURN_OFF, mark)[0][0] - credit <= TURN_OFF_HOLD + 2
    env.p_hdr_avail = 32
    stream.cancel()
    await drained(env)

    # a second request while the first waits moves the position to the end of the queue then
    env.retire_allowed = False
    env.publish(2)
    await env.cycles(4)
    mark = env.cycle
    await env.host_pulse("pme_turn_off")
    await env.cycles(100)
    env.publish(3)
    await env.cycles(4)
    await env.host_pulse("pme_turn_off")
    await env.cycles(100)
    base = len(env.retired)
    env.retire_allowed = True
    await env.until(lambda: env.messages_of(MSG_PME_TURN_OFF, mark), 200, "merged PME_Turn_Off")
    sent = env.messages_of(MSG_PME_TURN_OFF, mark)[0][0]
    assert retired_before(env, sent) - base == 5, "merged request kept the first position"
    await env.cycles(200)
    assert len(env.messages_of(MSG_PME_TURN_OFF, mark)) == 1, "merged request sent twice"

    # a queue restart discards the bursts, so nothing is left to wait for
    env.retire_allowed = False
    env.publish(4)
    await env.cycles(4)
    mark = env.cycle
    await env.host_pulse("pme_turn_off")
    await env.cycles(300)
    assert not env.messages_of(MSG_PME_TURN_OFF, mark)
    env.restart = 1
    await env.cycles(10)
    env.restart = 0
    await env.until(lambda: env.messages_of(MSG_PME_TURN_OFF, mark), 40, "PME_Turn_Off after a restart")
    env.retire_allowed = True
    env.check()


@cocotb.test()
async def test_turn_off_with_nak_owed(dut):
    """A PM_Active_State_Nak becomes owed while the data link layer holds the PME_Turn_Off beat.
    The done of the PME_Turn_Off books the PME_Turn_Off only, so each message is sent once."""
    env = PmEnv(dut)
    await env.start()
    await env.cycles(100)

    env.tl_ready = 0
    mark = env.cycle
    await env.host_pulse("pme_turn_off")
    await env.until(lambda: env.out("tl_tx_valid"), 100, "PME_Turn_Off offered")
    env.ep_request_l1("aspm")
    await env.cycles(300)
    assert env.out("tl_tx_valid"), "message beat withdrawn"
    env.tl_ready = 1
    await env.cycles(3000)
    offs = env.messages_of(MSG_PME_TURN_OFF, mark)
    naks = env.messages_of(MSG_PM_ACTIVE_NAK, mark)
    assert len(offs) == 1, f"PME_Turn_Off sent {len(offs)} times"
    assert len(naks) == 1, f"PM_Active_State_Nak sent {len(naks)} times"
    assert offs[0][0] < naks[0][0]
    env.check()


TO_UNIT_CYCLES = 50_000


@cocotb.test()
async def test_pme_to_ack_timeout(dut):
    """The PME_TO_Ack wait after PME_Turn_Off: PME_CTRL.TO_TIMEOUT units of 100 us (50,000 link
    cycles) from the message, 0 selecting 10 ms. An ack in time allows L2/L3 Ready and raises no
    timeout; without one the timeout is reported once, and a later ack no longer allows L2/L3 Ready.
    A new request restarts the wait from its own message."""
    env = PmEnv(dut)
    await env.start(pme_l23_enable=1, pme_to_limit=0)
    expired = []

    async def watch():
        edge = RisingEdge(dut.aclk)
        read = pin_reader(dut.pme_to_expired)
        while True:
            await edge
            await ReadOnly()
            if read():
                expired.append(env.cycle)

    cocotb.start_soon(watch())
    await env.cycles(200)
    assert int(dut.u_pm.u_link.to_limit_q.value) == 100, "TO_TIMEOUT 0 is not 10 ms"
    env.config(pme_to_limit=1)
    await env.cycles(200)

    # answered in time
    mark = env.cycle
    await turn_off(env)
    sent = env.messages_of(MSG_PME_TURN_OFF, mark)[0][0]
    await env.cycles(TO_UNIT_CYCLES - 2000 - (env.cycle - sent))
    env.ep_send_to_ack()
    await env.cycles(2000 + 500)
    assert not expired, f"timeout after an ack in time: {expired}"
    await enter_l1(env, "l23")
    assert env.l1_entries[-1][1] == "L2", "L2/L3 Ready refused after an ack in time"
    await link_down_up(env)

    # no ack: one timeout, T after the message
    mark = env.cycle
    await turn_off(env)
    sent = env.messages_of(MSG_PME_TURN_OFF, mark)[0][0]
    await env.until(lambda: expired, TO_UNIT_CYCLES + 100, "PME_TO_Ack timeout")
    waited = expired[0] - sent
    assert TO_UNIT_CYCLES <= waited <= TO_UNIT_CYCLES + 20, f"timeout {waited} link cycles after the message"
    env.ep_send_to_ack()
    await env.cycles(500)
    await enter_l1(env, "l23")
    assert env.l1_entries[-1][1] == "L1", "a late PME_TO_Ack allowed L2/L3 Ready"
    await exit_by_host(env)
    await env.cycles(2000)
    assert len(expired) == 1, expired

    # a new request restarts the wait from its own message
    expired.clear()
    await turn_off(env)
    await env.cycles(TO_UNIT_CYCLES // 2)
    mark = env.cycle
    await turn_off(env)
    sent = env.messages_of(MSG_PME_TURN_OFF, mark)[0][0]
    await env.until(lambda: expired, 2 * TO_UNIT_CYCLES, "PME_TO_Ack timeout after the second request")
    waited = expired[0] - sent
    assert TO_UNIT_CYCLES <= waited <= TO_UNIT_CYCLES + 20, f"timeout {waited} cycles after the message"

    # the link going down ends the wait without a timeout
    expired.clear()
    mark = env.cycle
    await turn_off(env)
    await env.cycles(TO_UNIT_CYCLES // 2)
    await link_down_up(env)
    await env.cycles(TO_UNIT_CYCLES // 2 + 1000)
    assert not expired, f"timeout after the link went down: {expired}"
    env.check()


@cocotb.test()
async def test_wake(dut):
    """WAKE# drives wake_o only when enabled, and each assertion is one link PM event."""
    env = PmEnv(dut)
    await env.start()
    events = []

    async def count_events():
        edge = RisingEdge(dut.aclk)
        read = pin_reader(dut.link_pm_event)
        while True:
            await edge
            await ReadOnly()
            if read():
                events.append(env.cycle)

    cocotb.start_soon(count_events())
    dut.wake_n.value = 0
    await env.cycles(20 * LINK_PER_AON)
    assert env.out("wake") == 0 and not events, "wake while disabled"
    dut.wake_n.value = 1
    env.config(wake_enable=1)
    await env.cycles(20 * LINK_PER_AON)
    dut.wake_n.value = 0
    await env.until(lambda: env.out("wake"), 6 * LINK_PER_AON, "wake_o")
    await env.cycles(20 * LINK_PER_AON)
    assert len(events) == 1, events
    dut.wake_n.value = 1
    await env.until(lambda: not env.out("wake"), 6 * LINK_PER_AON, "wake_o released")
    dut.wake_n.value = 0
    await env.cycles(30 * LINK_PER_AON)
    assert len(events) == 2, events
    env.check()


@cocotb.test()
async def test_aon_reset_in_l12(dut):
    """An always-on reset alone while in L1.2: PERST# asserted, CLKREQ# released and the substate
    controller idle; the link side returns to L0 when the link goes down, and L1.2 works again."""
    env = PmEnv(dut)
    await env.start(l1ss_enable=1, l11_enable=1, aspm_l11_enable=1, aspm_l12_enable=1, t_power_on=1)
    env.ep_l1ss = True
    env.config(aspm_l1=1, l1_idle=64)
    await env.cycles(100)
    await enter_l1(env, "aspm")
    await substate_settled(env, L12)
    await env.cycles(50 * LINK_PER_AON)
    assert env.out("l12_residency") > 0

    await RisingEdge(dut.aon_clk)
    dut.aon_rst_n.value = 0
    await Timer(1, unit="ns")
    assert env.out("perst_n") == 0 and env.out("clkreq_n_oe") == 0 and env.out("wake") == 0
    await env.cycles(6)
    assert env.out("l1_substate") == L10, "substate left with the always-on reset"
    # PERST# takes the link down
    env.link_up = 0
    await env.cycles(10 * LINK_PER_AON)
    assert env.out("perst_n") == 0 and env.out("clkreq_n_oe") == 0
    assert env.out("phy_pm_req") == PM_REQ_NONE and not env.out("tx_block") and not env.out("in_l1")
    await RisingEdge(dut.aon_clk)
    dut.aon_rst_n.value = 1
    await env.until(lambda: env.out("clkreq_n_oe") == 1, 4 * LINK_PER_AON, "CLKREQ# driven after reset")
    await env.until(lambda: env.out("perst_n") == 1, 40 * LINK_PER_AON, "PERST# released again")
    await env.until(lambda: env.out("l12_residency") == 0, 40 * LINK_PER_AON, "residency restarted")
    env.link_up = 1
    await env.cycles(200)
    await enter_l1(env, "aspm")
    await substate_settled(env, L12)
    await exit_by_host(env, limit=L12_EXIT_LIMIT)
    env.check()


@cocotb.test()
async def test_tag_gate(dut):
    """The tracker clock stops when it is idle, and opens in the same cycle a request arrives."""
    env = PmEnv(dut)
    await env.start()
    dut.tag_idle.value = 1
    for _ in range(40):
        await RisingEdge(dut.aclk)
    await ReadOnly()
    assert int(dut.tag_gate.value) == 0, "idle tracker clock not gated"
    await RisingEdge(dut.aclk)
    dut.tag_wake.value = 1
    await Timer(1, unit="ps")
    assert int(dut.tag_gate.value) == 1, "request does not open the gate combinationally"
    await RisingEdge(dut.aclk)
    dut.tag_wake.value = 0
    dut.tag_idle.value = 0
    for _ in range(40):
        await RisingEdge(dut.aclk)
    await ReadOnly()
    assert int(dut.tag_gate.value) == 1, "busy tracker gated"


HOST_HOLD = 16


async def aclk_until(dut, condition, limit, what):
    for count in range(1, limit + 1):
        await RisingEdge(dut.aclk)
        await ReadOnly()
        if condition():
            return count
    raise AssertionError(f"timed out after {limit} host cycles waiting for {what}")


async def aclk_hold(dut, signal, value, count, what):
    for _ in range(count):
        await RisingEdge(dut.aclk)
        await ReadOnly()
        assert int(signal.value) == value, what


@cocotb.test()
async def test_port_gate(dut):
    """The port host clock runs while the link side is awake, closes HOST_HOLD host cycles after
    the link clocks stop with the port idle, opens in the cycle a valid shows, and stays open while
    any unit of the port is busy."""
    env = PmEnv(dut)
    await env.start()
    env.config(aspm_l1=1, l1_idle=64)
    await aclk_hold(dut, dut.port_gate, 1, 300, "port clock gated while the link clocks run")

    # closes after the link clocks stop and the hold runs out
    await enter_l1(env)
    await env.until(lambda: env.out("link_gate") == 0, WAKE_HOLD + 8, "link clock gates closed")
    waited = await aclk_until(dut, lambda: int(dut.port_gate.value) == 0, HOST_HOLD + 8,
                              "port clock gate closed")
    assert HOST_HOLD <= waited <= HOST_HOLD + 4, f"port gate closed {waited} host cycles after the link"
    await aclk_hold(dut, dut.port_gate, 0, 100, "idle port clock opened in L1")

    # a valid opens it in the same cycle, and the hold keeps it open after the valid goes
    await RisingEdge(dut.aclk)
    dut.port_wake.value = 1
    await Timer(1, unit="ps")
    assert int(dut.port_gate.value) == 1, "valid does not open the port clock combinationally"
    await RisingEdge(dut.aclk)
    dut.port_wake.value = 0
    await aclk_hold(dut, dut.port_gate, 1, HOST_HOLD - 1, "port clock closed inside the hold")
    waited = await aclk_until(dut, lambda: int(dut.port_gate.value) == 0, 8, "port clock closed")
    assert waited <= 2

    # a busy unit keeps it open for as long as it is busy
    await RisingEdge(dut.aclk)
    dut.port_idle.value = 0
    await Timer(1, unit="ps")
    assert int(dut.port_gate.value) == 1, "busy unit does not open the port clock"
    await aclk_hold(dut, dut.port_gate, 1, 200, "busy port clock gated")
    await RisingEdge(dut.aclk)
    dut.port_idle.value = 1
    await aclk_hold(dut, dut.port_gate, 1, HOST_HOLD - 1, "port clock closed inside the hold")
    await aclk_until(dut, lambda: int(dut.port_gate.value) == 0, 8, "port clock closed")
    assert env.out("link_gate") == 0 and env.out("tag_gate") == 0

    # host work wakes the link, and the port clock with it
    await exit_by_host(env)
    await RisingEdge(dut.aclk)
    await ReadOnly()
    assert int(dut.port_gate.value) == 1, "port clock closed with the link awake"
    await aclk_hold(dut, dut.port_gate, 1, 200, "port clock gated in L0")
    env.check()


@cocotb.test()
async def test_shared_gate(dut):
    """The shared host clock runs while any port clock runs or the shared units are busy, and closes
    HOST_HOLD host cycles after both end."""
    env = PmEnv(dut)
    await env.start()
    await aclk_until(dut, lambda: int(dut.shared_gate.value) == 0, HOST_HOLD + 4, "shared gate closed after reset")
    await aclk_hold(dut, dut.shared_gate, 0, 50, "idle shared clock opened")

    for port_open, idle in ((0b01, 1), (0b10, 1), (0b11, 1), (0b00, 0)):
        await RisingEdge(dut.aclk)
        dut.shared_port_open.value = port_open
        dut.shared_idle.value = idle
        await Timer(1, unit="ps")
        assert int(dut.shared_gate.value) == 1, f"ports {port_open:02b} idle {idle}: not opened at once"
        await aclk_hold(dut, dut.shared_gate, 1, 100, f"ports {port_open:02b} idle {idle}: gated")
        await RisingEdge(dut.aclk)
        dut.shared_port_open.value = 0
        dut.shared_idle.value = 1
        await aclk_hold(dut, dut.shared_gate, 1, HOST_HOLD - 1, "shared clock closed inside the hold")
        waited = await aclk_until(dut, lambda: int(dut.shared_gate.value) == 0, 8, "shared clock closed")
        assert waited <= 2


@cocotb.test()
async def test_random(dut):
    """Random requests, Naks, received TLPs, host work, LTRs and CLKREQ# exits over many L1
    entries; every entry is checked against what the port owed."""
    rng = rng_for("random")
    env = PmEnv(dut)
    await env.start(l1ss_enable=1, l11_enable=1, aspm_l11_enable=1, aspm_l12_enable=1, l12_enable=1,
                    t_power_on=1,
                    ltr_threshold_value=LTR_THRESHOLD[0], ltr_threshold_scale=LTR_THRESHOLD[1])
    env.ep_l1ss = True
    env.config(aspm_l1=1, aspm_l0s=1, l1_idle=64, l0s_idle=50)
    rounds = 0
    while rounds < 60:
        rounds += 1
        choice = rng.random()
        if env.phy == "L0" and env.ep_request is None and choice < 0.5:
            env.ep_request_l1(rng.choice(["aspm", "aspm", "l1"]))
        elif choice < 0.6:
            env.ep_send_ltr(ltr_field(rng.choice([1000, 50_000, 500_000]), rng.random() < 0.8),
                            ltr_field(rng.choice([1000, 500_000]), rng.random() < 0.8))
        for _ in range(rng.randint(50, 600)):
            roll = rng.random()
            if roll < 0.01:
                env.tx_acked = 0
            elif roll < 0.03:
                env.tx_acked = 1
            if rng.random() < 0.005:
                env.ack_owed = 1 - env.ack_owed
            if rng.random() < 0.004:
                env.update_owed = 1 - env.update_owed
            if rng.random() < 0.002 and env.phy in ("L1", "L2"):
                env.ep_want_exit = True
            await RisingEdge(dut.link_clk)
        if rng.random() < 0.2:
            await env.host_pulse("host_active")
        if env.phy in ("L1", "L2") and rng.random() < 0.3:
            env.tx_acked, env.ack_owed, env.update_owed = 1, 0, 0
            await exit_by_host(env, limit=L12_EXIT_LIMIT)
    env.tx_acked, env.ack_owed, env.update_owed = 1, 0, 0
    env.ep_request = None
    if env.phy in ("L1", "L2"):
        await exit_by_host(env, limit=L12_EXIT_LIMIT)
    # an L1.2 exit that the endpoint started may still be waiting out its stay and exit time
    await env.cycles(3000 + L12_EXIT_LIMIT)
    assert not env.out("tx_block"), "port left blocking TLPs"
    assert len(env.l1_entries) >= 8, f"only {len(env.l1_entries)} L1 entries"
    assert len(env.l1_entries) + env.naks_seen >= env.requests - 1, \
        f"{env.requests} requests, {len(env.l1_entries)} entries, {env.naks_seen} Naks"
    env.check()
