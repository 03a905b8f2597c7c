import math
from dataclasses import dataclass

import ref_model as rm
from phy import MSG_ERR_COR, MSG_ERR_FATAL, MSG_ERR_NONFATAL
from scoreboard import AxiSlaveMonitor, LinkMonitor, Scoreboard

BOUND_CYCLES = 2000
HOST_PERIOD_NS = 1.876

# link-side triggers reach the host side through synchronizers, so the model applies them this
# much later and lets requests in between take either outcome
TRIGGER_SLACK_NS = 200.0

CONTAIN_CTRL_NONFATAL = 1 << 1
CONTAIN_CTRL_FATAL = 1 << 7

ERR_SEVERITY = 0x03c
SEVERITY_RESET = 0x0001_10c2

PORT_TARGETS = ("window", "ecam_type0", "ecam_type1")


def contain_bit(reason):
    return 1 << rm.CONTAIN_BITS[reason]


def err_bit(name):
    return 1 << rm.ERR_CODES[name]


@dataclass
class MessageEffect:
    root_status: int
    reason: str = None


def message_effect(code, contain_ctrl):
    """ROOT_ERR_STATUS bit and containment reason of a received error message, given CONTAIN_CTRL."""
    if code == MSG_ERR_COR:
        return MessageEffect(1 << 0)
    if code == MSG_ERR_NONFATAL:
        return MessageEffect(1 << 1, "err_nonfatal" if contain_ctrl & CONTAIN_CTRL_NONFATAL else None)
    if code == MSG_ERR_FATAL:
        return MessageEffect(1 << 2, "err_fatal" if contain_ctrl & CONTAIN_CTRL_FATAL else None)
    raise ValueError(f"message code {code:#x} is not an error message")


def root_status_after(status, codes):
    """ROOT_ERR_STATUS after a run of error messages from a clear register."""
    for code in codes:
        bit = message_effect(code, 0).root_status
        if code == MSG_ERR_COR and status & 1:
            status |= 1 << 3
        elif code != MSG_ERR_COR and status & 0x6:
            status |= 1 << 4
        status |= bit
    return status


def severity(model, port):
    address = rm.port_reg(port, ERR_SEVERITY)
    return model.apb.value(address) if model.apb.file.exists(address) else SEVERITY_RESET


def trigger_reasons(model, port, reason):
    """CONTAIN_STATUS reasons a trigger sets. A link down logs surprise down, which contains the
    port as a fatal error as well while its severity is fatal."""
    reasons = [reason]
    if reason == "link_down" and severity(model, port) >> rm.ERR_CODES["surprise_down"] & 1:
        reasons.append("fatal")
    return reasons


def error_reason(model, port, name):
    """Containment reason of an error the port detects, None when its severity is not fatal."""
    return "fatal" if severity(model, port) >> rm.ERR_CODES[name] & 1 else None


def is_malformed(tlp):
    """A request whose payload does not match its Length field."""
    try:
        if not tlp.has_data() or tlp.fmt_type in rm.CPL_TYPES:
            return False
    except ValueError:
        return False
    return len(tlp.data) != 4 * (tlp.length or 1024)


def cycles(nanoseconds):
    return math.ceil(nanoseconds / HOST_PERIOD_NS - 1e-6)


def bound_line(label, count):
    return f"bound: {label} {count} cycles"


@dataclass
class Trigger:
    port: int
    reason: str
    time: float
    label: str


@dataclass
class Bound:
    trigger: Trigger
    requests: int
    last: float
    cycles: int
    worst_request: int
    late: list


class ContainScoreboard(Scoreboard):
    """Scoreboard with the containment rules: triggers from every source, domain resets, release by
    software, the responses owed to requests caught by a trigger and the 2,000-cycle bound."""

    def __init__(self, model, axi=None, link=None, env=None):
        super().__init__(model, axi, link, env)
        self.triggers = []

    @classmethod
    def attach(cls, dut, model, env=None, aclk=None, link_clk=None):
        board = cls(model, AxiSlaveMonitor(dut, aclk or dut.aclk_i),
                    LinkMonitor(dut, link_clk or dut.link_clk_i, model.params.num_ports), env)
        board.start()
        return board

    # stimulus

    def trigger(self, port, reason, label, time, reasons=None, slack=TRIGGER_SLACK_NS, optional=()):
        """A containment trigger the model cannot see on the ports, at the time it happened. reasons
        overrides the CONTAIN_STATUS bits the trigger must set, optional names bits it may set, and
        slack is zero for a time taken from the trigger's first visible effect."""
        entry = Trigger(port, reason, time, label)
        self.triggers.append(entry)
        self.notes.append(("trigger", time, port))
        if reasons is None:
            reasons = trigger_reasons(self.model, port, reason) if reason is not None else []
        for name in reasons:
            self.notes.append(("contain", time + slack, port, name))
        if optional:
            self.notes.append(("optional", time, port, sum(contain_bit(name) for name in optional)))
        return entry

    def software_trigger(self, port, label, time):
        """The APB write itself contains the port in the model, so only the bound is kept."""
        entry = Trigger(port, "software", time, label)
        self.triggers.append(entry)
        return entry

    def domain_reset(self, domain, time):
        self.notes.append(("reset", time, domain))
        if domain == "host":
            self.notes.append(("purge", time + TRIGGER_SLACK_NS))
            return [self.software_trigger(port, "host reset", time) for port in range(self.params.num_ports)]
        # an always-on reset is named as a LINK_DOWN containment alone, so a surprise down it may
        # also log is left optional
        reason = "link_reset" if domain == "link" else "link_down"
        label = "link reset" if domain == "link" else "always-on reset"
        return [self.trigger(port, reason, label, time, reasons=[reason]) for port in range(self.params.num_ports)]

    # replay

    def check(self, allow_pending=False, allow_strays=False):
        self.intervals = {port: [] for port in range(self.params.num_ports)}
        self.optional = {}
        self.voided = []
        # malformed TLPs are dropped by the port, so the inbound checks must not look for them
        received = self.link.rx
        self.link.rx = [entry for entry in received if not is_malformed(entry.tlp)]
        try:
            return super().check(allow_pending=allow_pending, allow_strays=allow_strays)
        finally:
            self.link.rx = received

    def _open(self, port, time):
        spans = self.intervals[port]
        if not spans or spans[-1][1] is not None:
            spans.append([time, None])

    def _close(self, port, time):
        spans = self.intervals[port]
        if spans and spans[-1][1] is None:
            spans[-1][1] = time

    def _on_note(self, note):
        kind, time = note[0], note[1]
        if kind == "trigger":
            self._open(note[2], time)
            return
        if kind == "optional":
            self.optional[note[2]] = self.optional.get(note[2], 0) | note[3]
            return
        if kind == "purge":
            self._purge()
            return
        if kind == "reset":
            domain = note[2]
            if domain == "host":
                self._void(time)
                for port in range(self.params.num_ports):
                    self._open(port, time)
            super()._on_note(note)
            return
        super()._on_note(note)

    def _void(self, time):
        # a host reset drops every request in flight on s_axi together with the manager's own state
        keep = []
        for request in self.requests:
            if request.answered:
                keep.append(request)
            else:
                request.answered = True
                request.answered_at = time
                request.voided = True
                self.voided.append(request)
        self.requests = keep
        for table in (self.reads, self.writes):
            for ident in list(table):
                table[ident] = [r for r in table[ident] if not getattr(r, "voided", False)]
        self.aw_waiting.clear()
        self.w_queue.clear()
        self.open_read = None

    def _purge(self):
        # TLPs of dropped requests may still leave while the trigger crosses to the link side
        def live(request):
            return not getattr(request, "voided", False)

        for port in range(self.params.num_ports):
            self.np[port] = [entry for entry in self.np[port] if live(entry.request)]
            self.posted[port] = type(self.posted[port])(item for item in self.posted[port] if live(item[0]))
            self.writes_by_port[port] = [request for request in self.writes_by_port[port] if live(request)]

    def _on_apb(self, event):
        address = event.address
        port = None
        offset = None
        if address >= rm.APB_PORT_BASE:
            port = (address - rm.APB_PORT_BASE) // rm.APB_PORT_STRIDE
            offset = (address - rm.APB_PORT_BASE) % rm.APB_PORT_STRIDE
            if port >= self.params.num_ports:
                port = None
        if port is not None and offset == 0x008 and not event.last:
            self._check_contain_status(port, event)
        if port is not None and offset == 0x008 and event.last and not event.resp:
            self.optional[port] = self.optional.get(port, 0) & ~event.data
        was = port is not None and self.model.apb.contained(port)
        super()._on_apb(event)
        if port is None:
            return
        now = self.model.apb.contained(port)
        if now and not was:
            self._open(port, event.time)
        elif was and not now:
            self._close(port, event.time)
            self._discard(port)

    def _discard(self, port):
        # the contained port dropped its queues and answered everything, so nothing older may
        # leave or be matched after the release
        for entry in self.np[port]:
            if entry.state in ("pending", "crs_wait", "sent"):
                entry.state = "dropped"
        self.posted[port].clear()
        for request in self.writes_by_port[port]:
            request.unsent = 0
        self.trackers[port].outstanding.clear()

    def _check_contain_status(self, port, event):
        if event.resp:
            return
        required = self.model.apb.contain_status(port)
        # the port's own link disable takes the link down, which may also be recorded as a link down
        # and a fatal surprise down
        optional = contain_bit("link_down") | contain_bit("fatal") if self.model.apb.contained(port) else 0
        optional |= self.optional.get(port, 0)
        if event.data & required != required or event.data & ~(required | optional) & 0xff:
            self._error(f"port {port} CONTAIN_STATUS read {event.data:#04x} at {event.time:.1f} ns, expected "
                        f"{required:#04x} (optional {optional:#04x})")

    def _contained_before(self, request, time):
        port = request.expected.target.port if request.expected is not None else None
        if port is None or port not in self.intervals:
            return False
        for start, end in self.intervals[port]:
            if start <= time and (end is None or request.accepted <= end):
                return True
        return False

    def _write_resps(self, request, time):
        expected = request.expected
        if expected.kind == "mem_write":
            allowed = {expected.resp}
            if self._contained_before(request, time):
                allowed.add(self._error_resp(request))
            return allowed
        return super()._write_resps(request, time)

    # bound

    def bound(self, trigger):
        """Trigger to last response of the requests the trigger caught. check() must have run."""
        port = trigger.port
        release = None
        for start, end in self.intervals.get(port, []):
            if start <= trigger.time + TRIGGER_SLACK_NS and (end is None or end >= trigger.time):
                release = end
                break
        caught = []
        for request in self.requests:
            expected = request.expected
            if expected is None or expected.target.port != port or expected.target.kind not in PORT_TARGETS:
                continue
            if request.answered_at is None or request.answered_at < trigger.time:
                continue
            if release is not None and request.accepted > release:
                continue
            caught.append(request)
        last = max((r.answered_at for r in caught), default=trigger.time)
        late = []
        worst = 0
        for request in caught:
            start = max(trigger.time, request.accepted, self._ordered_after(request))
            count = cycles(request.answered_at - start)
            worst = max(worst, count)
            if count > BOUND_CYCLES:
                late.append(f"{request.channel.upper()} id {request.ident:#x} at {request.burst.address:#x} "
                            f"accepted at {request.accepted:.1f} ns answered {count} cycles after "
                            f"{start:.1f} ns")
        return Bound(trigger, len(caught), last, cycles(last - trigger.time), worst, late)

    def _ordered_after(self, request):
        """A response may not pass the response of an earlier request with the same ID."""
        table = self.reads if request.channel == "ar" else self.writes
        latest = 0.0
        for other in table.get(request.ident, []):
            if other is request:
                break
            if other.answered_at is not None and other.accepted < request.accepted:
                latest = max(latest, other.answered_at)
        return latest
