import itertools
import weakref

import cocotb
from cocotb.triggers import RisingEdge

import ref_model as rm
from scoreboard import now_ns, request_bytes


def _reader(handle):
    raw = getattr(handle, "_handle", None)
    if raw is not None and len(handle) <= 32 and hasattr(raw, "get_signal_val_long"):
        return raw.get_signal_val_long

    def read():
        try:
            return handle.value.to_unsigned()
        except ValueError:
            return 0
    return read


class PinLog:
    """Every change of one output, sampled on a clock, as (time in ns, value)."""

    def __init__(self, handle, clock, name=None):
        self.name = name or handle._name
        self.changes = []
        self._read = _reader(handle)
        self._clock = clock
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        edge = RisingEdge(self._clock)
        last = None
        while True:
            await edge
            value = self._read()
            if value != last:
                self.changes.append((now_ns(), value))
                last = value

    @property
    def value(self):
        return self.changes[-1][1] if self.changes else None

    def at(self, time):
        value = None
        for when, sampled in self.changes:
            if when > time:
                break
            value = sampled
        return value

    def bit_rises(self, bit, after=0.0):
        """Times at which the bit went from 0 to 1 after the given time."""
        rises = []
        previous = 0
        for when, value in self.changes:
            level = value >> bit & 1
            if level and not previous and when >= after:
                rises.append(when)
            previous = level
        return rises

    def bit_falls(self, bit, after=0.0):
        falls = []
        previous = 1
        for when, value in self.changes:
            level = value >> bit & 1
            if not level and previous and when >= after:
                falls.append(when)
            previous = level
        return falls

    def stop(self):
        self._task.cancel()


async def wait_until(condition, clock, cycles, what):
    """Cycle watchdog: returns once condition() holds, fails after the given clock cycles."""
    edge = RisingEdge(clock)
    for _ in range(cycles):
        if condition():
            return
        await edge
    if condition():
        return
    raise AssertionError(f"timed out after {cycles} cycles waiting for {what}")


async def poll_reg(harness, address, condition, cycles, what, step=16):
    """Reads an APB register until condition(value) holds, within a host-cycle budget."""
    value = None
    for _ in range(max(1, cycles // step)):
        value = await harness.apb_read(address)
        if condition(value):
            return value
        await harness.host_cycles(step)
    raise AssertionError(f"{what}: register {address:#06x} still reads {value:#010x}")


def port_status_fields(value):
    return {
        "link_up": value & 1,
        "dl_active": value >> 1 & 1,
        "contained": value >> 2 & 1,
        "link_state": value >> 4 & 0xf,
        "speed": value >> 8 & 0x7,
        "width": value >> 12 & 0x7,
        "substate": value >> 16 & 0x3,
        "in_l1": value >> 18 & 1,
        "in_l0s": value >> 19 & 1,
        "outbound_idle": value >> 20 & 1,
    }


async def port_status(harness, port):
    return port_status_fields(await harness.apb_read(rm.port_reg(port, 0x004)))


# link power management steps

LINK_CONTROL = 0x58


async def configure_pm(harness, port, aspm=None, l1ss=None, t_power_on_us=None, threshold=None, l0s_idle=None,
                       l1_idle=None, pme_ctrl=None):
    """Programs the power management controls of one port; None leaves a control as it is."""
    if aspm is not None:
        await harness.root_cfg_update(port, LINK_CONTROL, 0x3, aspm)
    if l1ss is not None or t_power_on_us is not None:
        current = harness.model.apb.value(rm.port_reg(port, 0x060))
        enables = current & 0xf if l1ss is None else l1ss
        power_on = current >> 8 & 0xff if t_power_on_us is None else t_power_on_us
        await harness.apb_write(rm.port_reg(port, 0x060), enables | power_on << 8)
    if threshold is not None:
        await harness.apb_write(rm.port_reg(port, 0x064), threshold)
    if l0s_idle is not None:
        await harness.apb_write(rm.port_reg(port, 0x020), l0s_idle)
    if l1_idle is not None:
        await harness.apb_write(rm.port_reg(port, 0x024), l1_idle)
    if pme_ctrl is not None:
        await harness.apb_write(rm.port_reg(port, 0x074), pme_ctrl)
    await harness.sync()


def link_clock(harness):
    return harness.dut.link_clk_i


async def request_aspm_l1(harness, port, cycles=20000):
    """The endpoint asks for ASPM L1. Returns 'accept' once the link is in L1, or 'nak' when the root
    port answered PM_Active_State_Nak."""
    phy = harness.phy(port)
    entries = phy.l1_entries
    naks = phy.ep_pm_naks
    phy.ep_request_l1("aspm")
    await wait_until(lambda: phy.l1_entries > entries or phy.ep_pm_naks > naks, link_clock(harness), cycles,
                     f"port {port} answer to PM_Active_State_Request_L1")
    return "accept" if phy.l1_entries > entries else "nak"


def pmcsr_address(harness, port):
    ep = harness.env.ep[port]
    return harness.ecam(harness.model.cfg[port].secondary_bus, 0, 0, (ep.pm_cap.offset + 1) * 4)


async def set_device_state(harness, port, state):
    """Writes the endpoint's PowerState. D3hot makes the endpoint ask for L1 with PM_Enter_L1."""
    resp = await harness.cfg_write(pmcsr_address(harness, port), state, 1)
    assert int(resp) == 0, f"port {port} PMCSR write answered {resp}"


async def enter_pcipm_l1(harness, port, cycles=20000):
    phy = harness.phy(port)
    entries = phy.l1_entries
    await set_device_state(harness, port, 3)
    await wait_until(lambda: phy.l1_entries > entries, link_clock(harness), cycles,
                     f"port {port} L1 after the endpoint entered D3hot")


async def wait_in_l1(harness, port, substate, cycles=4000):
    """Waits for PORT_STATUS to report L1 in the given substate, and the pins to agree with it."""
    phy = harness.phy(port)
    address = rm.port_reg(port, 0x004)
    try:
        value = await poll_reg(harness, address, lambda v: v >> 18 & 1 and v >> 16 & 3 == substate, cycles,
                               f"port {port} PORT_STATUS in L1.{substate or 0}")
    except AssertionError as error:
        raise AssertionError(f"{error}\n  {pm_trace(phy)}") from None
    assert value >> 4 & 0xf == rm.LINK_STATES["l1"], f"port {port} PORT_STATUS {value:#x} outside L1"
    released = int(harness.dut.clkreq_n_oe_o.value) >> port & 1 == 0
    assert released == bool(substate), \
        f"port {port} CLKREQ# {'released' if released else 'driven'} in L1.{substate}"
    assert phy.state == 6, f"port {port} physical-layer model in state {phy.state}"
    return value


async def wait_l0(harness, port, cycles=20000):
    phy = harness.phy(port)
    await wait_until(lambda: phy.state == 3 and phy.ep_pm == "idle", link_clock(harness), cycles,
                     f"port {port} back in L0")


def last_stay(harness, port):
    stays = harness.phy(port).l1_stays
    assert stays, f"port {port} never entered L1"
    return stays[-1]


def exit_delay_ns(stay):
    """Time from the CLKREQ# assertion that ended a substate to the exit request on phy_pm_req_o."""
    if not stay["line_low"] or stay["exit_request"] is None:
        return None
    return stay["exit_request"] - stay["line_low"][-1]


async def credits_settle(harness, port, cycles=12000):
    """Every credit the endpoint used is advertised again (the periodic UpdateFC bounds the wait)."""
    phy = harness.phy(port)
    await wait_until(lambda: all(h == 0 and d == 0 for h, d in phy.credits_unreturned().values()),
                     link_clock(harness), cycles, f"port {port} credits returned {phy.credits_unreturned()}")


async def ltr(harness, port, pm_model, snoop, no_snoop, cycles=4000):
    harness.phy(port).send_ltr(snoop, no_snoop)
    pm_model.ltr(port, snoop, no_snoop)
    expected = pm_model.ports[port].ltr_status
    await poll_reg(harness, rm.port_reg(port, 0x068), lambda v: v == expected, cycles,
                   f"port {port} LTR_STATUS {expected:#010x}")


# records counted so far and their bursts, per physical-layer model
_BURSTS_COUNTED = weakref.WeakKeyDictionary()


def bursts_sent(phy):
    """AXI write bursts that the memory writes the endpoint has sent so far must become."""
    # the log only grows, and watchdogs call this every cycle, so only the new records are counted
    log = phy.rx_log
    counted, total = _BURSTS_COUNTED.get(phy, (0, 0))
    if counted > len(log):
        counted, total = 0, 0
    for record in itertools.islice(log, counted, None):
        tlp = record.tlp
        if tlp.fmt_type in rm.MEM_WRITE_TYPES:
            addresses = request_bytes(tlp)
            start = min(addresses)
            total += len(rm.inbound_bursts(start, max(addresses) + 1 - start))
    _BURSTS_COUNTED[phy] = (len(log), total)
    return total


def pm_trace(phy, count=16):
    """The latest power management pin changes and PM DLLPs seen by the physical-layer model, for failure
    messages."""
    events = [(t, f"{name}={value}") for t, name, value in phy.pm_log[-count:]]
    events += [(t, f"{direction} {d.type.name}") for t, direction, d in phy.dllp_log[-200:]
               if d.type.name.startswith("PM") or d.type.name in ("ACK", "NAK")][-count:]
    events += [(t, f"message {tlp.msg_code:#04x}") for t, tlp in phy.messages[-4:]]
    return "\n  ".join(f"{t:.0f} {text}" for t, text in sorted(events)[-2 * count:])
