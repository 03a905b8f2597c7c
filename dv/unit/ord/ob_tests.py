"""Outbound queues and arbiter: every emitted TLP is decoded with cocotbext-pcie and checked against
the expected split of its burst and against the ordering rules (no non-posted request and no
completion without relaxed ordering passes an earlier posted TLP; posted TLPs may pass)."""

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer
from cocotbext.pcie.core.utils import PcieId
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpAttr, TlpType

from ord_model import (beats_to_bytes, check_be_rules, gated_clocks, hdr_value, make_rng,
                       posted_tlp, split_burst)

ACLK_PS, LINK_PS = 1876, 2000
DL_ACTIVE = 2
P, NP, CPL = 0, 1, 2
NAMES = {P: "posted", NP: "non-posted", CPL: "completion"}
ROOT_ID = 0x0100


class Item:
    def __init__(self, cls, ident):
        self.cls = cls
        self.ident = ident
        self.seq = None          # global enqueue order
        self.expected = []       # expected TLPs, in order
        self.emitted = 0
        self.ro = False
        self.epochs = set()
        self.hs_epoch = None


class OutboundEnv:
    def __init__(self, dut, rng, mps=256, max_words=16, max_cpl_dws=64):
        self.dut = dut
        self.rng = rng
        self.mps = mps
        self.max_words = max_words
        self.max_cpl_dws = max_cpl_dws
        self.next_id = 0
        self.backlog = {P: [], NP: [], CPL: []}
        self.pending = {P: [], NP: [], CPL: []}     # enqueued, TLPs still expected
        self.current = {P: None, NP: None, CPL: None}
        self.order = 0
        self.emitted = {P: 0, NP: 0, CPL: 0}
        self.commits = []
        self.tlp_classes = []
        # credits: limit and used per class, None for infinite
        self.window = {P: [16, 256], NP: [8, None], CPL: [None, None]}
        self.limit = {P: [16, 256], NP: [8, None], CPL: [None, None]}
        self.used = {c: [0, 0] for c in (P, NP, CPL)}
        self.withheld = set()
        self.refresh_prob = 0.2
        self.ready_prob = 0.85
        self.in_tlp = False
        self.beats = []
        self.sop_cycle = 0
        self.link_cycle = 0
        self.restart_done = 0
        self.lenient_before = 0
        self.stalls = []
        self.gap_prob = 0.15
        self.epoch = 0
        self.items = []
        self.aborted = 0
        self.withdraw_np = False
        self.withdrawn = []

    # setup
    async def start(self):
        d = self.dut
        d.aresetn.value = 0
        d.link_rst_n.value = 0
        for name in ("p_data_valid", "p_hdr_valid", "np_valid", "cpl_hdr_valid", "cpl_data_valid",
                     "tx_block", "contain", "tl_tx_ready", "tx_hdr_avail", "tx_data_avail",
                     "stall_limit", "cpl_flush"):
            getattr(d, name).value = 0
        d.mps.value = {128: 0, 256: 1, 512: 2}[self.mps]
        d.root_port_id.value = ROOT_ID
        d.dl_state.value = DL_ACTIVE
        await gated_clocks(d, [(d.aclk, ACLK_PS), (d.link_clk, LINK_PS)])
        await Timer(20, unit="ns")
        d.aresetn.value = 1
        d.link_rst_n.value = 1
        for coro in (self._p_driver(), self._np_driver(), self._cpl_driver(), self._host_monitor(),
                     self._credits(), self._sink()):
            cocotb.start_soon(coro)

    def new_item(self, cls):
        item = Item(cls, self.next_id)
        self.next_id += 1
        self.items.append(item)
        return item

    # traffic
    def add_burst(self, dense=None, addr64=None, words=None, zero=False, ro=None):
        rng = self.rng
        item = self.new_item(P)
        if words is None:
            words = rng.randint(1, self.max_words)
        if addr64 is None:
            addr64 = rng.random() < 0.4
        page = rng.randrange(1 << 20) << 12
        if addr64:
            page |= rng.randrange(1, 1 << 20) << 32
        word_off = rng.randrange(0, 128 - words + 1)
        first = rng.randrange(32)
        last = rng.randrange(first if words == 1 else 0, 32)
        addr = page + 32 * word_off + first
        span = 32 * (words - 1) + last - first + 1
        if dense is None:
            dense = rng.random() < 0.6
        strobes, data = [], []
        for w in range(words):
            strb = 0
            for b in range(32):
                pos = 32 * w + b
                inside = 32 * 0 + first <= pos <= 32 * (words - 1) + last
                if zero or not inside:
                    continue
                if dense:
                    strb |= 1 << b
                else:
                    mode = (w * 7 + b // 4) % 3
                    p = (0.9, 0.5, 0.05)[mode] if rng.random() < 0.8 else rng.random()
                    if rng.random() < p:
                        strb |= 1 << b
            if not dense and not zero and rng.random() < 0.15:
                strb = 0
            strobes.append(strb)
            data.append(bytes(rng.getrandbits(8) for _ in range(32)))
        item.addr = addr
        item.byte_count = span
        item.words = words
        item.strobes = strobes
        item.data = data
        item.ro = rng.random() < 0.3 if ro is None else ro
        item.ns = rng.random() < 0.3
        for a, dws in split_burst(addr, strobes, data, self.mps):
            item.expected.append(posted_tlp(a, dws, ROOT_ID, item.ro, item.ns))
        self.backlog[P].append(item)
        return item

    def add_np(self, kind=None):
        rng = self.rng
        item = self.new_item(NP)
        tlp = Tlp()
        kind = kind or rng.choice(("mrd32", "mrd64", "cfgrd", "cfgwr"))
        if kind in ("mrd32", "mrd64"):
            tlp.fmt_type = TlpType.MEM_READ_64 if kind == "mrd64" else TlpType.MEM_READ
            base = rng.randrange(1 << 30) << 2
            if kind == "mrd64":
                base |= rng.randrange(1, 1 << 16) << 32
            tlp.set_addr_be(base + rng.randrange(4), rng.randint(1, 64))
            tlp.data = bytearray()
        else:
            tlp.fmt_type = TlpType.CFG_WRITE_0 if kind == "cfgwr" else TlpType.CFG_READ_0
            tlp.completer_id = PcieId.from_int(rng.randrange(1 << 16))
            tlp.address = rng.randrange(1024) << 2
            tlp.length = 1
            tlp.first_be = rng.randrange(1, 16)
            tlp.last_be = 0
            if kind == "cfgwr":
                tlp.data = bytearray(rng.getrandbits(8) for _ in range(4))
        tlp.requester_id = PcieId.from_int(ROOT_ID)
        tlp.tag = rng.randrange(0x100, 0x400)
        item.tlp = tlp
        item.expected = [tlp]
        self.backlog[NP].append(item)
        return item

    def add_cpl(self, ro=None, dws=None):
        rng = self.rng
        item = self.new_item(CPL)
        tlp = Tlp()
        if dws is None:
            dws = 0 if rng.random() < 0.15 else rng.randint(1, self.max_cpl_dws)
        tlp.fmt_type = TlpType.CPL_DATA if dws else TlpType.CPL
        tlp.completer_id = PcieId.from_int(ROOT_ID)
        tlp.requester_id = PcieId.from_int(rng.randrange(1 << 16))
        tlp.tag = rng.randrange(0x100)
        tlp.status = CplStatus.SC if dws else rng.choice((CplStatus.UR, CplStatus.SC))
        item.ro = rng.random() < 0.25 if ro is None else ro
        tlp.attr = TlpAttr.RO if item.ro else TlpAttr(0)
        tlp.lower_address = rng.randrange(0x80) & ~3
        tlp.byte_count = 4 * dws if dws else 4
        if dws:
            tlp.data = bytearray(rng.getrandbits(8) for _ in range(4 * dws))
            tlp.length = dws
        item.tlp = tlp
        item.dws = dws
        item.expected = [tlp]
        self.backlog[CPL].append(item)
        return item

    # host drivers
    async def _handshake(self, valid, withdraw=None):
        """Wait for ready with valid held; returns True after the edge that took the transfer, or
        False after an edge that did not take it once withdraw() says the producer gives it up."""
        d = self.dut
        while True:
            await ReadOnly()
            fire = int(getattr(d, valid).value) and int(getattr(d, valid.replace("valid", "ready")).value)
            await RisingEdge(d.aclk)
            if fire:
                return True
            if withdraw is not None and withdraw():
                return False

    async def _idle(self):
        while self.rng.random() < self.gap_prob:
            await RisingEdge(self.dut.aclk)

    async def _p_driver(self):
        d = self.dut
        while True:
            await RisingEdge(d.aclk)
            if not self.backlog[P]:
                continue
            item = self.backlog[P].pop(0)
            # space for the whole burst is reserved first, as the axi slave does
            while True:
                await ReadOnly()
                room = (int(d.p_words_free.value) >= item.words and int(d.p_hdrs_free.value) >= 1)
                await RisingEdge(d.aclk)
                if room:
                    break
            self.current[P] = item
            for w in range(item.words):
                await self._idle()
                d.p_data_valid.value = 1
                d.p_data_strb.value = item.strobes[w]
                d.p_data_data.value = int.from_bytes(item.data[w], "little")
                await self._handshake("p_data_valid")
                d.p_data_valid.value = 0
                item.epochs.add(self.epoch)
            await self._idle()
            d.p_hdr_valid.value = 1
            d.p_hdr_addr.value = item.addr
            d.p_hdr_byte_count.value = item.byte_count
            d.p_hdr_words.value = item.words
            d.p_hdr_ro.value = int(item.ro)
            d.p_hdr_ns.value = int(item.ns)
            await self._handshake("p_hdr_valid")
            d.p_hdr_valid.value = 0
            self.current[P] = None

    async def _np_driver(self):
        d = self.dut
        while True:
            await RisingEdge(d.aclk)
            if not self.backlog[NP]:
                continue
            item = self.backlog[NP].pop(0)
            await self._idle()
            self.current[NP] = item
            d.np_valid.value = 1
            d.np_hdr.value = hdr_value(item.tlp)
            d.np_data.value = int.from_bytes(bytes(item.tlp.data[:4]).ljust(4, b"\0"), "little")
            taken = await self._handshake("np_valid", lambda: self.withdraw_np)
            d.np_valid.value = 0
            if not taken:
                self.withdrawn.append(item)
            self.current[NP] = None

    async def _cpl_driver(self):
        d = self.dut
        while True:
            await RisingEdge(d.aclk)
            if not self.backlog[CPL]:
                continue
            item = self.backlog[CPL].pop(0)
            self.current[CPL] = item
            beats = (item.dws + 7) // 8
            for b in range(beats):
                await self._idle()
                chunk = bytes(item.tlp.data[32 * b:32 * b + 32])
                d.cpl_data_valid.value = 1
                d.cpl_data_sop.value = int(b == 0)
                d.cpl_data_eop.value = int(b == beats - 1)
                d.cpl_data_dws.value = len(chunk) // 4
                d.cpl_data_data.value = int.from_bytes(chunk, "little")
                await self._handshake("cpl_data_valid")
                d.cpl_data_valid.value = 0
                item.epochs.add(self.epoch)
            await self._idle()
            d.cpl_hdr_valid.value = 1
            d.cpl_hdr.value = hdr_value(item.tlp)
            d.cpl_len.value = item.dws
            await self._handshake("cpl_hdr_valid")
            d.cpl_hdr_valid.value = 0
            self.current[CPL] = None

    async def _host_monitor(self):
        """Enqueue order as the queue sees it; a burst published in the same cycle as a non-posted
        or completion entry counts as first."""
        d = self.dut
        restart = 0
        while True:
            await RisingEdge(d.aclk)
            await ReadOnly()
            now = int(d.ob_restart.value) or not int(d.aresetn.value)
            if now and not restart:
                self.epoch += 1
            restart = now
            if not int(d.aresetn.value):
                continue
            for cls, sig in ((P, "p_hdr"), (NP, "np"), (CPL, "cpl_hdr")):
                if int(getattr(d, sig + "_valid").value) and int(getattr(d, sig + "_ready").value):
                    item = self.current[cls]
                    item.seq = self.order
                    item.hs_epoch = self.epoch
                    self.order += 1
                    # an entry whose data went in before a restart is dropped by the queue
                    if item.expected and item.epochs <= {self.epoch}:
                        self.pending[cls].append(item)

    # link side
    def avail(self, cls):
        out = []
        for k, width in ((0, 8), (1, 12)):
            lim = self.limit[cls][k]
            out.append((1 << width) - 1 if lim is None else (lim - self.used[cls][k]) % (1 << width))
        return out

    async def _credits(self):
        d = self.dut
        pending = None
        while True:
            await RisingEdge(d.link_clk)
            self.link_cycle += 1
            if pending is not None:
                c, n = pending
                self.used[c][0] += 1
                self.used[c][1] += n
                pending = None
            for c in (P, NP, CPL):
                if c not in self.withheld and self.rng.random() < self.refresh_prob:
                    for k in (0, 1):
                        if self.window[c][k] is not None:
                            self.limit[c][k] = self.used[c][k] + self.window[c][k]
            hdr, data = 0, 0
            for c in (P, NP, CPL):
                h, dd = self.avail(c)
                hdr |= h << (8 * c)
                data |= dd << (12 * c)
            d.tx_hdr_avail.value = hdr
            d.tx_data_avail.value = data
            await ReadOnly()
            if not int(d.link_rst_n.value):
                continue
            if int(d.tx_commit_valid.value):
                c, n = int(d.tx_commit_cls.value), int(d.tx_commit_data.value)
                for k, need in ((0, 1), (1, n)):
                    lim = self.limit[c][k]
                    assert lim is None or self.used[c][k] + need <= lim, \
                        f"{NAMES[c]} credits overdrawn: used {self.used[c]} need {need} limit {lim}"
                assert int(d.dl_state.value) == DL_ACTIVE and not int(d.tx_block.value)
                self.commits.append((c, n))
                pending = (c, n)

    async def _sink(self):
        d = self.dut
        while True:
            await RisingEdge(d.link_clk)
            d.tl_tx_ready.value = int(self.rng.random() < self.ready_prob)
            await ReadOnly()
            if not int(d.link_rst_n.value):
                self.in_tlp = False
                self.beats = []
                continue
            if int(d.stall.value):
                self.stalls.append(self.link_cycle)
            valid = int(d.tl_tx_valid.value)
            if self.in_tlp:
                assert valid, "gap inside a TLP on the source side"
            if not (valid and int(d.tl_tx_ready.value)):
                continue
            sop, eop = int(d.tl_tx_sop.value), int(d.tl_tx_eop.value)
            assert sop != self.in_tlp, "framing"
            if sop:
                self.in_tlp = True
                self.beats = []
                self.dws = int(d.tl_tx_dws.value)
                self.sop_cycle = self.link_cycle
            count = int(d.tl_tx_last_dws.value) if eop else 4
            self.beats.append((int(d.tl_tx_data.value), count))
            if eop:
                self.in_tlp = False
                self._received(beats_to_bytes(self.beats), int(d.tl_tx_abort.value))

    # checking
    def _received(self, raw, abort):
        assert len(raw) == 4 * self.dws, f"tl_tx_dws {self.dws} against {len(raw) // 4} dwords sent"
        self.aborted += abort
        if abort or self.sop_cycle <= self.lenient_before:
            return
        tlp = Tlp.unpack(raw)
        if tlp.fmt_type in (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64):
            cls = P
        elif tlp.fmt_type in (TlpType.CPL, TlpType.CPL_DATA):
            cls = CPL
        else:
            cls = NP
        assert self.pending[cls], f"unexpected {NAMES[cls]} TLP {tlp!r}"
        item = self.pending[cls][0]
        exp = item.expected[item.emitted]
        if cls == P:
            self._check_posted(tlp, exp)
        elif raw != bytes(exp.pack()):
            owner = [(i.ident, i.seq, i.epochs) for i in self.items
                     if i.cls == cls and i.expected and bytes(i.expected[0].pack()) == raw]
            raise AssertionError(f"{NAMES[cls]} mismatch: got item {owner}, expected item "
                                 f"{item.ident} order {item.seq}\n got {tlp!r}\n exp {exp!r}")
        item.emitted += 1
        self.emitted[cls] += 1
        self.tlp_classes.append(cls)
        if item.emitted == len(item.expected):
            self.pending[cls].pop(0)
        if cls == NP or (cls == CPL and not item.ro):
            # every posted TLP enqueued before this one must already be out
            for burst in self.pending[P]:
                if burst.emitted < len(burst.expected):
                    assert burst.seq > item.seq, (
                        f"{NAMES[cls]} {item.ident} (order {item.seq}) passed posted burst "
                        f"{burst.ident} (order {burst.seq})")
                    break

    def _check_posted(self, got, exp):
        for field in ("fmt_type", "tc", "attr", "ep", "td", "at", "length", "requester_id", "tag",
                      "first_be", "last_be", "address", "ph"):
            assert getattr(got, field) == getattr(exp, field), \
                f"posted {field}: got {got!r}\n exp {exp!r}"
        check_be_rules(got)
        assert len(got.data) == 4 * exp.length
        for i in range(exp.length):
            be = exp.first_be if i == 0 else (exp.last_be if i == exp.length - 1 else 0xF)
            for b in range(4):
                if be >> b & 1:
                    assert got.data[4 * i + b] == exp.data[4 * i + b], f"posted data byte {i}.{b}"

    # flow
    def outstanding(self):
        return sum(len(v) for v in self.backlog.values()) + sum(len(v) for v in self.pending.values()) + \
            sum(1 for v in self.current.values() if v is not None)

    async def drain(self, limit=200000):
        d = self.dut
        for _ in range(limit):
            await RisingEdge(d.link_clk)
            if not self.outstanding():
                await ReadOnly()
                if not int(d.tx_pending.value) and not int(d.tl_tx_valid.value):
                    await Timer(1, unit="ps")
                    return
        raise AssertionError(f"traffic did not drain: pending {[len(v) for v in self.pending.values()]}"
                             f" todo {[len(v) for v in self.backlog.values()]}")

    def check_commits(self):
        assert [c for c, _ in self.commits] == self.tlp_classes, "commits differ from TLPs sent"


def random_mix(env, n_bursts, n_np, n_cpl):
    rng = env.rng
    kinds = [P] * n_bursts + [NP] * n_np + [CPL] * n_cpl
    rng.shuffle(kinds)
    for k in kinds:
        if k == P:
            env.add_burst(zero=rng.random() < 0.03)
        elif k == NP:
            env.add_np()
        else:
            env.add_cpl()


async def link_cycles(env, n):
    for _ in range(n):
        await RisingEdge(env.dut.link_clk)


async def run_mix(dut, mps):
    rng = make_rng(f"mix{mps}")
    env = OutboundEnv(dut, rng, mps=mps, max_cpl_dws=min(mps // 4, 64))
    env.window = {P: [6, 40], NP: [3, None], CPL: [None, None]}
    env.limit = {P: [6, 40], NP: [3, None], CPL: [None, None]}
    await env.start()
    random_mix(env, 150, 70, 70)
    await env.drain()
    env.check_commits()
    for item in env.items:
        assert item.emitted == len(item.expected), (
            f"{NAMES[item.cls]} {item.ident} sent {item.emitted} of {len(item.expected)} TLPs, "
            f"order {item.seq}, epochs {item.epochs}")
    assert env.emitted[P] > 150 and env.emitted[NP] == 70 and env.emitted[CPL] == 70
    assert not env.stalls
    dut._log.info("mps %d: %s TLPs", mps, env.emitted)


@cocotb.test()
async def test_random_mix_mps128(dut):
    """Random posted bursts (dense and sparse strobes), non-posted and completion entries across
    the crossing, with random credit returns and transmit backpressure, MPS 128."""
    await run_mix(dut, 128)


@cocotb.test()
async def test_random_mix_mps512(dut):
    """The same mix with MPS 512 and 64-bit and 32-bit addresses."""
    await run_mix(dut, 512)


async def wait_for(env, cond, limit=20000, what="condition"):
    for _ in range(limit):
        await RisingEdge(env.dut.link_clk)
        if cond():
            return
    raise AssertionError(f"timed out waiting for {what}")


def withhold(env, cls):
    env.withheld.add(cls)
    env.limit[cls] = list(env.used[cls])
    if env.window[cls][1] is None:
        env.limit[cls][1] = None


def release(env, cls):
    env.withheld.discard(cls)


@cocotb.test()
async def test_credits_withheld(dut):
    """Each class in turn gets no credits for a while: none of its TLPs leaves, the others go on,
    and everything leaves once the credits return."""
    env = OutboundEnv(dut, make_rng("withheld"), mps=256)
    env.window = {P: [8, 64], NP: [4, None], CPL: [4, 64]}
    env.limit = {P: [8, 64], NP: [4, None], CPL: [4, 64]}
    await env.start()
    for cls in (P, NP, CPL):
        withhold(env, cls)
        before = len(env.commits)
        random_mix(env, 20, 10, 10)
        await link_cycles(env, 3000)
        window = env.commits[before:]
        assert all(c != cls for c, _ in window), f"{NAMES[cls]} sent without credits"
        assert len(window) > 5, "the other classes must go on"
        release(env, cls)
        await env.drain()
    env.check_commits()


@cocotb.test()
async def test_np_blocked_while_posted_pass(dut):
    """A non-posted head with no header credits while more posted TLPs than the stamp range pass
    it, then released; and a non-posted request behind a posted burst waits for it."""
    env = OutboundEnv(dut, make_rng("r3"), mps=128)
    await env.start()
    withhold(env, NP)
    first = env.add_np("mrd32")
    await wait_for(env, lambda: first.seq is not None, what="first read enqueued")
    for _ in range(60):
        env.add_burst(dense=True, words=2)
    await wait_for(env, lambda: not env.backlog[P] and not env.pending[P] and env.current[P] is None,
                   what="posted bursts out")
    assert env.emitted[P] >= 60 and first.emitted == 0
    later = env.add_np("mrd64")
    await link_cycles(env, 200)
    release(env, NP)
    await env.drain()
    assert first.emitted == 1 and later.emitted == 1

    # a read behind a blocked posted burst waits, however many reads pass through meanwhile
    withhold(env, P)
    blocked = env.add_burst(dense=True, words=4)
    await wait_for(env, lambda: blocked.seq is not None, what="burst enqueued")
    behind = env.add_np("cfgwr")
    await link_cycles(env, 1500)
    assert behind.emitted == 0 and blocked.emitted == 0
    release(env, P)
    await env.drain()
    env.check_commits()


@cocotb.test()
async def test_relaxed_completions_pass(dut):
    """Relaxed-ordering completions pass a blocked posted burst far beyond the stamp range, then a
    strict completion and a read must still wait for the burst."""
    env = OutboundEnv(dut, make_rng("ro"), mps=256)
    await env.start()
    withhold(env, P)
    blocked = env.add_burst(dense=True, words=3)
    await wait_for(env, lambda: blocked.seq is not None, what="burst enqueued")
    relaxed = [env.add_cpl(ro=True, dws=env.rng.randint(0, 16)) for _ in range(50)]
    await wait_for(env, lambda: all(c.emitted == 1 for c in relaxed), what="relaxed completions")
    assert blocked.emitted == 0
    strict = env.add_cpl(ro=False, dws=4)
    read = env.add_np("mrd32")
    more = [env.add_cpl(ro=True, dws=2) for _ in range(20)]
    await link_cycles(env, 1500)
    assert strict.emitted == 0 and read.emitted == 0, "a strict entry passed the blocked burst"
    assert blocked.emitted == 0
    release(env, P)
    await env.drain()
    assert strict.emitted == 1 and read.emitted == 1 and all(c.emitted == 1 for c in more)
    env.check_commits()


@cocotb.test()
async def test_stall_event(dut):
    """A head that waits longer than the stall limit raises one stall event; flowing traffic and a
    limit of zero raise none."""
    env = OutboundEnv(dut, make_rng("stall"), mps=256)
    env.ready_prob = 1.0
    env.refresh_prob = 1.0
    env.gap_prob = 0.0
    await env.start()
    unit = 16
    dut.stall_limit.value = 60
    random_mix(env, 40, 20, 20)
    await env.drain()
    assert not env.stalls, "stall event while traffic flowed"

    dut.stall_limit.value = 4
    withhold(env, NP)
    item = env.add_np("mrd32")
    await wait_for(env, lambda: int(dut.u_arb.np_valid_i.value) == 1, what="read at the head")
    start = env.link_cycle
    await link_cycles(env, 12 * unit)
    assert len(env.stalls) == 1, f"stall events {env.stalls}"
    waited = env.stalls[0] - start
    assert 4 * unit < waited <= 4 * unit + 4, f"stall after {waited} cycles"
    release(env, NP)
    await env.drain()
    assert item.emitted == 1

    dut.stall_limit.value = 0
    withhold(env, NP)
    env.add_np("mrd64")
    await link_cycles(env, 12 * unit)
    assert len(env.stalls) == 1, "a limit of zero disables the stall event"
    release(env, NP)
    await env.drain()


@cocotb.test()
async def test_stall_limit_lowered(dut):
    """A limit written while a head waits applies to that head: lowered below its wait, the stall
    event follows within one unit; lowered to a value still ahead of it, the event comes when the
    head has waited the new limit."""
    env = OutboundEnv(dut, make_rng("stall_lowered"), mps=256)
    env.ready_prob = 1.0
    env.refresh_prob = 1.0
    env.gap_prob = 0.0
    await env.start()
    unit = 16
    dut.stall_limit.value = 60

    withhold(env, NP)
    item = env.add_np("mrd32")
    await wait_for(env, lambda: int(dut.u_arb.np_valid_i.value) == 1, what="read at the head")
    await link_cycles(env, 20 * unit)
    assert not env.stalls, f"stall event before the limit: {env.stalls}"
    dut.stall_limit.value = 1
    written = env.link_cycle
    await link_cycles(env, 4 * unit)
    assert len(env.stalls) == 1, f"stall events after lowering the limit: {env.stalls}"
    late = env.stalls[0] - written
    assert late <= unit + 4, f"stall {late} cycles after the lowered limit"
    release(env, NP)
    await env.drain()
    assert item.emitted == 1

    dut.stall_limit.value = 60
    withhold(env, NP)
    env.add_np("cfgrd")
    await wait_for(env, lambda: int(dut.u_arb.np_valid_i.value) == 1, what="second read at the head")
    start = env.link_cycle
    await link_cycles(env, 3 * unit)
    dut.stall_limit.value = 8
    await link_cycles(env, 10 * unit)
    assert len(env.stalls) == 2, f"stall events: {env.stalls}"
    waited = env.stalls[1] - start
    assert 8 * unit < waited <= 8 * unit + 6, f"stall after {waited} cycles against a limit of 8"
    release(env, NP)
    await env.drain()
    env.check_commits()


@cocotb.test()
async def test_block_and_contain(dut):
    """No TLP starts while tx_block is set; containment drains the queues without sending or
    taking credits, and traffic after it is correct."""
    env = OutboundEnv(dut, make_rng("contain"), mps=256)
    await env.start()
    random_mix(env, 30, 15, 15)
    await link_cycles(env, 300)
    dut.tx_block.value = 1
    await link_cycles(env, 400)
    dut.tx_block.value = 0
    await env.drain()

    for cls in (P, NP):
        withhold(env, cls)
    random_mix(env, 6, 6, 0)
    await wait_for(env, lambda: not env.backlog[P] and not env.backlog[NP] and
                   env.current[P] is None and env.current[NP] is None, what="queued")
    await link_cycles(env, 100)
    before = (len(env.commits), sum(env.emitted.values()))
    dut.contain.value = 1
    await wait_for(env, lambda: not int(dut.tx_pending.value), what="containment flush")
    await link_cycles(env, 50)
    assert (len(env.commits), sum(env.emitted.values())) == before, "sent while contained"
    dut.contain.value = 0
    env.pending = {P: [], NP: [], CPL: []}
    release(env, P)
    release(env, NP)
    env.lenient_before = env.link_cycle
    env.commits, env.tlp_classes = [], []
    random_mix(env, 30, 15, 15)
    await env.drain()
    env.check_commits()



@cocotb.test()
async def test_np_offer_withdrawn(dut):
    """A containment makes the tracker withdraw a request that the full non-posted queue has not
    taken, and drop the rest of its queue. The queue takes nothing of it, the containment discards
    what was queued, and later traffic is correct."""
    env = OutboundEnv(dut, make_rng("withdraw"), mps=256)
    await env.start()
    withhold(env, NP)
    for _ in range(40):
        env.add_np("mrd32")
    await wait_for(env, lambda: env.current[NP] is not None and int(dut.np_valid.value) and
                   not int(dut.np_ready.value), what="non-posted offer held")
    await ClockCycles(dut.aclk, 5)
    assert env.current[NP] is not None and not int(dut.np_ready.value), "offer taken"
    before = (len(env.commits), sum(env.emitted.values()))
    env.backlog[NP] = []
    env.withdraw_np = True
    await wait_for(env, lambda: env.current[NP] is None, what="withdrawal")
    env.withdraw_np = False
    assert len(env.withdrawn) == 1
    dut.contain.value = 1
    await wait_for(env, lambda: not int(dut.tx_pending.value), what="containment flush")
    await link_cycles(env, 50)
    assert (len(env.commits), sum(env.emitted.values())) == before, "sent while contained"
    dut.contain.value = 0
    env.pending = {P: [], NP: [], CPL: []}
    release(env, NP)
    env.lenient_before = env.link_cycle
    env.commits, env.tlp_classes = [], []
    random_mix(env, 20, 15, 10)
    await env.drain()
    env.check_commits()


@cocotb.test()
async def test_contain_released_early(dut):
    """A containment released before the queues have drained still discards everything queued at
    the trigger: nothing of it is sent once the credits return, and later traffic is correct."""
    env = OutboundEnv(dut, make_rng("early"), mps=256)
    await env.start()
    for cls in (P, NP):
        withhold(env, cls)
    for _ in range(6):
        env.add_burst(dense=True, words=8)
        env.add_np("mrd32")
    await wait_for(env, lambda: not env.backlog[P] and not env.backlog[NP] and
                   env.current[P] is None and env.current[NP] is None, what="queued")
    await link_cycles(env, 100)
    assert int(dut.tx_pending.value), "nothing queued"
    before = (len(env.commits), sum(env.emitted.values()))
    dut.contain.value = 1
    await link_cycles(env, 3)
    dut.contain.value = 0
    env.pending = {P: [], NP: [], CPL: []}
    release(env, P)
    release(env, NP)
    await wait_for(env, lambda: not int(dut.tx_pending.value), what="queues discarded")
    await link_cycles(env, 100)
    assert (len(env.commits), sum(env.emitted.values())) == before, "sent after an early release"
    env.lenient_before = env.link_cycle
    env.commits, env.tlp_classes = [], []
    random_mix(env, 30, 15, 15)
    await env.drain()
    env.check_commits()

@cocotb.test()
async def test_completion_after_release(dut):
    """Completions handed over while the discard still drains what a short containment left are
    held until it ends, then sent whole and in order; nothing queued before the trigger is sent."""
    env = OutboundEnv(dut, make_rng("cpl_release"), mps=256)
    await env.start()
    withhold(env, P)
    for _ in range(6):
        env.add_burst(dense=True, words=8)
    await wait_for(env, lambda: not env.backlog[P] and env.current[P] is None, what="queued")
    await link_cycles(env, 100)
    before = (len(env.commits), sum(env.emitted.values()))
    dut.contain.value = 1
    await link_cycles(env, 3)
    dut.contain.value = 0
    env.pending = {P: [], NP: [], CPL: []}
    release(env, P)
    await ClockCycles(dut.aclk, 8)
    await ReadOnly()
    assert int(dut.discard.value), "the discard ended before the completions were offered"
    await RisingEdge(dut.aclk)
    env.lenient_before = env.link_cycle
    env.commits, env.tlp_classes = [], []
    cpls = [env.add_cpl(ro=False, dws=16), env.add_cpl(ro=False, dws=0), env.add_cpl(ro=True, dws=5)]
    await wait_for(env, lambda: not int(dut.discard.value), what="end of the discard")
    assert sum(env.emitted.values()) == before[1], "sent before the discard ended"
    await wait_for(env, lambda: all(c.emitted == 1 for c in cpls), limit=3000,
                   what="completions handed over after the release")
    random_mix(env, 10, 5, 10)
    await env.drain()
    env.check_commits()


async def hand_cpl_beat(env, data, sop, eop):
    d = env.dut
    d.cpl_data_valid.value = 1
    d.cpl_data_sop.value = int(sop)
    d.cpl_data_eop.value = int(eop)
    d.cpl_data_dws.value = 8
    d.cpl_data_data.value = data
    await env._handshake("cpl_data_valid")
    d.cpl_data_valid.value = 0


@cocotb.test()
async def test_completion_cut_by_flush(dut):
    """A flush while a completion is being handed over drops all of it, including the beats and the
    header that arrive after the flush has ended; the completions after it are sent intact."""
    env = OutboundEnv(dut, make_rng("cpl_cut"), mps=512)
    env.gap_prob = 0.0
    await env.start()
    for cut_at in (1, 3):
        await ClockCycles(dut.aclk, 4)
        cut = env.add_cpl(ro=False, dws=32)
        env.backlog[CPL].pop()
        cut.expected = []
        env.current[CPL] = cut
        for beat in range(4):
            if beat == cut_at:
                dut.cpl_flush.value = 1
            await hand_cpl_beat(env, env.rng.getrandbits(256), beat == 0, beat == 3)
            dut.cpl_flush.value = 0
        dut.cpl_hdr_valid.value = 1
        dut.cpl_hdr.value = hdr_value(cut.tlp)
        dut.cpl_len.value = 32
        await env._handshake("cpl_hdr_valid")
        dut.cpl_hdr_valid.value = 0
        env.current[CPL] = None
        later = [env.add_cpl(ro=False, dws=n) for n in (32, 0, 9)]
        await wait_for(env, lambda: all(c.emitted == 1 for c in later), limit=3000,
                       what="completions after the cut one")
    await link_cycles(env, 200)
    random_mix(env, 10, 5, 10)
    await env.drain()
    env.check_commits()


async def reset_one_side(dut, host):
    env = OutboundEnv(dut, make_rng("reset_host" if host else "reset_link"), mps=256)
    await env.start()
    random_mix(env, 40, 20, 20)
    await link_cycles(env, 600)
    assert sum(env.emitted.values()) > 5, "traffic must be under way"
    dut._log.info("reset at order %d", env.order)
    # phase one: whatever the reset cuts is neither checked nor expected
    env.lenient_before = 1 << 60
    if host:
        dut.aresetn.value = 0
    else:
        dut.link_rst_n.value = 0
    random_mix(env, 30, 15, 15)
    await Timer(60, unit="ns")
    dut.aresetn.value = 1
    dut.link_rst_n.value = 1
    if not host:
        env.used = {c: [0, 0] for c in (P, NP, CPL)}
        env.limit = {c: list(env.window[c]) for c in (P, NP, CPL)}
    await wait_for(env, lambda: int(dut.ob_restart.value) or int(dut.l_restart.value) or
                   not int(dut.p_hdrs_free.value), what="restart seen")
    await wait_for(env, lambda: not int(dut.ob_restart.value) and not int(dut.l_restart.value) and
                   int(dut.p_hdrs_free.value) > 0, what="restart done")
    env.lenient_before = env.link_cycle
    # entries the queue took before it saw the restart are gone with it
    epoch = env.epoch
    for cls in (P, NP, CPL):
        env.pending[cls] = [i for i in env.pending[cls] if i.hs_epoch == epoch]
    random_mix(env, 40, 20, 20)
    await env.drain()
    assert env.epoch == epoch
    late = [i for i in env.items if i.seq is not None and i.hs_epoch == epoch and i.expected
            and i.epochs <= {epoch}]
    assert len(late) > 60, "traffic after the reset must be checked"
    for item in late:
        assert item.emitted == len(item.expected), f"{NAMES[item.cls]} {item.ident} lost after reset"


async def restart_settled(env):
    """Waits for the crossing restart to begin and end; returns the host epoch after it."""
    dut = env.dut
    await wait_for(env, lambda: int(dut.ob_restart.value) or int(dut.l_restart.value) or
                   not int(dut.p_hdrs_free.value), what="restart seen")
    await wait_for(env, lambda: not int(dut.ob_restart.value) and not int(dut.l_restart.value) and
                   int(dut.p_hdrs_free.value) > 0, what="restart done")
    env.lenient_before = env.link_cycle
    # entries the queue took before it saw the restart are gone with it
    for cls in (P, NP, CPL):
        env.pending[cls] = [i for i in env.pending[cls] if i.hs_epoch == env.epoch]
    return env.epoch


@cocotb.test()
async def test_reset_host_during_tlp(dut):
    """The host side is reset while long posted TLPs leave on a slow link, with more bursts queued
    at once after each restart. Each cut TLP keeps its length and ends aborted, and every burst
    queued after the last restart is sent whole and in order."""
    env = OutboundEnv(dut, make_rng("reset_slow"), mps=512)
    env.ready_prob = 0.15
    await env.start()
    rounds = 6
    for _ in range(rounds):
        for _ in range(3):
            env.add_burst(dense=True, words=16)
        await wait_for(env, lambda: env.in_tlp and len(env.beats) >= 2 and
                       (env.dws + 3) // 4 - len(env.beats) >= 8, limit=50000, what="a TLP under way")
        await link_cycles(env, env.rng.randrange(6))
        aborted = env.aborted
        env.lenient_before = 1 << 60
        dut.aresetn.value = 0
        await Timer(env.rng.randrange(4, 80), unit="ns")
        dut.aresetn.value = 1
        await restart_settled(env)
        for _ in range(3):
            env.add_burst(dense=True, words=16)
        await wait_for(env, lambda: env.aborted > aborted, limit=50000, what="the cut TLP")
    epoch = env.epoch
    random_mix(env, 20, 10, 10)
    await env.drain()
    assert env.epoch == epoch
    late = [i for i in env.items if i.seq is not None and i.hs_epoch == epoch and i.expected
            and i.epochs <= {epoch}]
    assert len(late) > 30, "traffic after the last reset must be checked"
    for item in late:
        assert item.emitted == len(item.expected), f"{NAMES[item.cls]} {item.ident} lost after reset"


@cocotb.test()
async def test_reset_host_alone(dut):
    """The host side is reset in mid-traffic; traffic afterwards is complete and ordered."""
    await reset_one_side(dut, host=True)


@cocotb.test()
async def test_reset_link_alone(dut):
    """The link side is reset in mid-traffic; traffic afterwards is complete and ordered."""
    await reset_one_side(dut, host=False)


# a 4 KiB burst is the largest the host can write, and the queue must take it whole
QUEUE_WORDS = 4096 // 32


@cocotb.test()
async def test_words_free_within_space(dut):
    """With no posted credits the link side takes no further than its own stages, so the free words
    reported to the host never exceed the queue depth less the words the queue still stores. Bursts
    sized to the reported count then fill the queue, and everything leaves once the credits return."""
    env = OutboundEnv(dut, make_rng("words_free"), mps=256)
    await env.start()
    withhold(env, P)
    taken = 0
    left = {"data": 0, "strb": 0}
    over = []
    watching = True

    async def watch_host():
        nonlocal taken
        while watching:
            await RisingEdge(dut.aclk)
            await ReadOnly()
            free = int(dut.p_words_free.value)
            stored = taken - min(left.values())
            if free > QUEUE_WORDS - stored:
                over.append((stored, free))
            if int(dut.p_data_valid.value) and int(dut.p_data_ready.value):
                taken += 1

    # a word shown on the link side has left the queue's storage, taken or not
    async def watch_link():
        reads = {name: 0 for name in left}
        while watching:
            await RisingEdge(dut.link_clk)
            await ReadOnly()
            for name in left:
                valid = int(getattr(dut, name + "_valid").value)
                left[name] = reads[name] + valid
                if valid and int(getattr(dut, name + "_ready").value):
                    reads[name] += 1

    cocotb.start_soon(watch_host())
    cocotb.start_soon(watch_link())
    await link_cycles(env, 20)
    assert int(dut.p_words_free.value) == QUEUE_WORDS, "queue not empty after reset"

    # each burst takes what is reported free, or less, while the link side is stalled
    bursts = []
    while True:
        await RisingEdge(dut.aclk)
        await ReadOnly()
        free = int(dut.p_words_free.value)
        headers = int(dut.p_hdrs_free.value)
        await RisingEdge(dut.aclk)
        if free == 0 or headers == 0:
            break
        words = free if headers == 1 else min(free, env.rng.randint(12, 40))
        item = env.add_burst(words=words)
        bursts.append(item)
        await wait_for(env, lambda: item.seq is not None, what="burst taken")
        await link_cycles(env, 20)

    watching = False
    assert not over, f"free words over the space left (stored, reported): {over[:4]}"
    assert free == 0, f"headers ran out at {taken} words"
    assert taken >= QUEUE_WORDS, f"queue full after {taken} words"
    assert not env.commits, "posted TLP sent without credits"
    dut._log.info("%d words in %d bursts, %s out of storage", taken, len(bursts), left)

    release(env, P)
    await env.drain()
    env.check_commits()
    for item in bursts:
        assert item.emitted == len(item.expected), f"burst {item.ident} not sent in full"
