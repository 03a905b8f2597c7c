import random
from collections import defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from cocotbext.axi import AxiBus, AxiMaster, AxiBurstType, AxiLockType
from cocotbext.axi.axi_channels import (AxiAWSource, AxiAWTransaction, AxiWSource,
                                        AxiWTransaction, AxiBSink, AxiARSource,
                                        AxiARTransaction, AxiRSink)

import axi_slv_ref as ref
from axi_slv_ref import (OKAY, SLVERR, INCR, WORD, REQ_MEM_READ, REQ_CFG_READ, REQ_CFG_WRITE,
                         ALL_ONES_WORD)

OB_P_WORDS = 128
OB_P_HDRS = 32
MAX_OWED = 1024


def pause_gen(rng, prob):
    while True:
        yield rng.random() < prob


class Vec:
    """A per-port packed vector of the harness, written only when it changes."""

    def __init__(self, handle, fields_width, ports):
        self.handle = handle
        self.w = fields_width
        self.n = ports
        self.last = None

    def get(self):
        v = int(self.handle.value)
        return [(v >> (p * self.w)) & ((1 << self.w) - 1) for p in range(self.n)]

    def get_one(self, p):
        return (int(self.handle.value) >> (p * self.w)) & ((1 << self.w) - 1)

    def put(self, values):
        v = 0
        for p in reversed(range(self.n)):
            v = (v << self.w) | (values[p] & ((1 << self.w) - 1))
        if v != self.last:
            self.handle.value = v
            self.last = v


class PostedQueue:
    """Outbound posted queue of one port: words then their header; a header publishes the burst."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.pending = []
        self.published = deque()
        self.drain = True
        self.drain_prob = 0.3
        self.ready_prob = 0.95
        self.data_ready = 0
        self.hdr_ready = 0
        self.bursts = []
        self.word_log = []
        self.aborts = 0
        self.contained_once = False
        self.hold_headers = False

    def reset(self):
        self.pending = []
        self.published.clear()

    def used_words(self):
        return len(self.pending) + sum(self.published)

    def free(self):
        return OB_P_WORDS - self.used_words(), OB_P_HDRS - len(self.published)

    def on_word(self, word):
        assert self.used_words() < OB_P_WORDS, f"port {self.port}: posted word overflow"
        self.pending.append(word)
        self.word_log.append(self.env.cycle)

    def on_header(self, hdr):
        words = self.pending
        self.pending = []
        if hdr["words"] != len(words):
            # a burst dropped by containment after some of its words were written is aborted by a
            # header whose word count differs
            assert words, f"port {self.port}: abort header with no words written"
            assert self.contained_once, f"port {self.port}: header says {hdr['words']} words, " \
                f"{len(words)} written, and the port was never contained"
            self.aborts += 1
            return
        assert len(self.published) < OB_P_HDRS, f"port {self.port}: posted header overflow"
        self.published.append(len(words))
        assert hdr["words"] == len(words), \
            f"port {self.port}: header says {hdr['words']} words, {len(words)} written"
        base = hdr["addr"] & ~(WORD - 1)
        data = {}
        for k, w in enumerate(words):
            for lane in range(WORD):
                if (w["strb"] >> lane) & 1:
                    a = base + k * WORD + lane
                    assert hdr["addr"] <= a < hdr["addr"] + hdr["byte_count"], \
                        f"port {self.port}: strobe outside the burst at {a:#x}"
                    data[a] = (w["data"] >> (8 * lane)) & 0xff
        self.bursts.append((self.env.cycle, hdr, data))
        self.env.check_posted(self.port, hdr, data)

    def step(self):
        # the queue keeps taking words while the port is contained: only an abort header or a
        # restart drops words that no header has published
        self.contained_once |= bool(self.env.contain[self.port])
        if self.drain and self.published and self.env.rng.random() < self.drain_prob:
            self.published.popleft()
        self.data_ready = int(self.env.rng.random() < self.ready_prob)
        self.hdr_ready = int(self.env.rng.random() < self.ready_prob and not self.hold_headers)


class TagModel:
    """Stands in for onx_tag: takes requests, returns R bursts and config-write B in order."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.accept_prob = 0.9
        self.delay = (2, 30)
        self.respond = True
        self.b_allowed = None
        self.gap_prob = 0.1
        self.reset()

    def reset(self):
        self.chunks = []
        self.r_jobs = deque()
        self.b_jobs = deque()
        self.r_cur = None
        self.b_cur = None
        self.req_ready = 0
        self.requests = []
        self.b_sent = []
        self.r_log = []

    def error_beat(self, beat):
        resp = OKAY if self.env.ports[self.port].err_okay else SLVERR
        return {"id": beat["id"], "data": ALL_ONES_WORD, "resp": resp, "last": beat["last"]}

    def contained(self):
        return self.env.contain[self.port]

    def on_request(self, req):
        env = self.env
        self.requests.append((env.cycle, req))
        # the tracker takes the requests of one read burst back to back
        assert not self.chunks or (req["kind"] == REQ_MEM_READ and not req["first"]), \
            f"port {self.port}: request inside a read burst: {req}"
        if req["kind"] == REQ_CFG_WRITE:
            env.check_tag_request(self.port, "write", req)
            resp = SLVERR if self.contained() else OKAY
            self.b_jobs.append([self.ready_time(), {"id": req["axi_id"], "resp": resp}])
            env.cfg_writes.append((self.port, req))
            return
        env.check_tag_request(self.port, "read", req)
        self.chunks.append(req)
        if not req["last"]:
            return
        first = self.chunks[0]
        self.chunks = []
        beats = []
        if first["kind"] == REQ_CFG_READ:
            value = ref.cfg_dword(self.port, first["addr"])
            data = 0
            for lane in range(8):
                data |= value << (32 * lane)
            beats.append({"id": first["axi_id"], "data": data, "resp": OKAY, "last": 1})
        else:
            size = first["axi_size"]
            lo = first["axi_addr_lo"]
            aligned = lo & ~((1 << size) - 1)
            for k in range(first["axi_len"] + 1):
                word = ((aligned + k * (1 << size)) if k else lo) & ~(WORD - 1)
                data = 0
                for lane in range(WORD):
                    a = first["addr"] + (word + lane - lo)
                    data |= ref.mem_byte(self.port, a) << (8 * lane)
                beats.append({"id": first["axi_id"], "data": data, "resp": OKAY,
                              "last": int(k == first["axi_len"])})
        if self.contained():
            beats = [self.error_beat(b) for b in beats]
        self.r_jobs.append([self.ready_time(), beats])

    def ready_time(self):
        if self.contained():
            return self.env.cycle
        return self.env.cycle + self.env.rng.randint(*self.delay)

    def on_contain(self):
        for job in self.r_jobs:
            job[0] = self.env.cycle
            job[1] = [self.error_beat(b) for b in job[1]]
        for job in self.b_jobs:
            job[0] = self.env.cycle
            job[1] = {"id": job[1]["id"], "resp": SLVERR}

    def step(self, r_ready, b_ready):
        env = self.env
        if self.r_cur is not None and r_ready:
            self.r_log.append(env.cycle)
            self.r_cur = None
        if self.b_cur is not None and b_ready:
            self.b_sent.append((env.cycle, self.b_cur))
            self.b_cur = None
        go = self.respond or self.contained()
        if self.r_cur is None and self.r_jobs and go and env.rng.random() >= self.gap_prob:
            t, beats = self.r_jobs[0]
            if env.cycle >= t:
                self.r_cur = beats.pop(0)
                if not beats:
                    self.r_jobs.popleft()
        # b_allowed, when set, is how many more configuration write B the model may present
        withheld = self.b_allowed == 0 and not self.contained()
        if self.b_cur is None and self.b_jobs and go and not withheld:
            t, b = self.b_jobs[0]
            if env.cycle >= t:
                self.b_cur = b
                self.b_jobs.popleft()
                if self.b_allowed:
                    self.b_allowed -= 1
        self.req_ready = int(env.rng.random() < self.accept_prob)


class RootModel:
    """Stands in for the root-bus configuration target in onx_regs."""

    def __init__(self, env):
        self.env = env
        self.delay = (1, 8)
        self.reset()

    def reset(self):
        self.jobs = deque()
        self.cur = None
        self.req_ready = 0
        self.writes = []
        self.rsp_sent = []
        self.log = []

    def on_request(self, req):
        env = self.env
        env.check_root_request(req)
        self.log.append((env.cycle, req))
        if req["write"]:
            self.writes.append(req)
            rsp = {"rdata": 0, "resp": OKAY}
        else:
            rsp = {"rdata": ref.root_dword(req["device"], req["func"], req["dword"]),
                   "resp": OKAY}
        self.jobs.append((env.cycle + env.rng.randint(*self.delay), rsp))

    def step(self, rsp_ready):
        env = self.env
        if self.cur is not None and rsp_ready:
            self.rsp_sent.append(env.cycle)
            self.cur = None
        if self.cur is None and self.jobs and env.cycle >= self.jobs[0][0]:
            self.cur = self.jobs.popleft()[1]
        self.req_ready = int(env.rng.random() < 0.8)


class Env:
    def __init__(self, dut, raw=False, seed=1, r_pause=0.3, b_pause=0.3):
        self.dut = dut
        self.n = len(dut.port_ready)
        self.rng = random.Random(seed)
        self.raw = raw
        self.cycle = 0
        self.host = ref.HostCfg()
        self.ports = [ref.PortCfg(secondary_bus=0x10 * (p + 1), subordinate_bus=0x10 * (p + 1) + 7)
                      for p in range(self.n)]
        self.port_ready = [1] * self.n
        self.contain = [0] * self.n
        self.lenient = [False] * self.n

        self.queues = [PostedQueue(self, p) for p in range(self.n)]
        self.tags = [TagModel(self, p) for p in range(self.n)]
        self.root = RootModel(self)

        self.exp_tag = {(p, k): deque() for p in range(self.n) for k in ("read", "write")}
        self.exp_posted = [deque() for _ in range(self.n)]
        self.exp_root = {"read": deque(), "write": deque()}
        self.cfg_writes = []

        self.aw_queue = deque()
        self.w_queue = deque()
        self.owed_r = 0
        self.owed_w = 0
        self.max_owed_r = 0
        self.max_owed_w = 0
        self.ar_log = []
        self.aw_log = []
        self.aw_offered = None
        self.r_log = []
        self.b_log = []
        self.w_count = 0
        self.w_wait = 0
        self.w_wait_max = 0
        self.w_wait_at = None
        self.tag_req_log = []
        self.in_reset = False
        self.reset_checks = 0
        self.reset_release = 0
        self.rd_owed = defaultdict(deque)
        self.wr_owed = defaultdict(deque)
        self.cross_target = 0
        self.r_open = None
        self.null_cfg_writes = 0

        s = ref
        self.v_data = Vec(dut.ob_p_data, s.width(s.OB_WORD_FIELDS), self.n)
        self.v_hdr = Vec(dut.ob_p_hdr, s.width(s.OB_BURST_FIELDS), self.n)
        self.v_tag_req = Vec(dut.tag_req, s.width(s.TAG_REQ_FIELDS), self.n)
        self.v_tag_r = Vec(dut.tag_r, s.width(s.AXI_R_FIELDS), self.n)
        self.v_tag_b = Vec(dut.tag_b, s.width(s.AXI_B_FIELDS), self.n)
        self.v_words_free = Vec(dut.ob_p_words_free, 8, self.n)
        self.v_hdrs_free = Vec(dut.ob_p_hdrs_free, 6, self.n)
        for name in ("ob_p_data_ready", "ob_p_hdr_ready", "tag_req_ready", "tag_r_valid",
                     "tag_b_valid", "port_ready", "contain"):
            setattr(self, "v_" + name, Vec(getattr(dut, name), 1, self.n))

        assert len(dut.host_cfg) == ref.width(ref.WINDOW_FIELDS) * 8 + ref.width(ref.HOST_TAIL_FIELDS)
        assert len(dut.tag_req) == self.n * ref.width(ref.TAG_REQ_FIELDS)
        assert len(dut.port_cfg) == self.n * ref.width(ref.PORT_FIELDS)

        if raw:
            self.aw_src = AxiAWSource(AxiBus.from_prefix(dut, "s_axi").write.aw, dut.aclk,
                                      dut.aresetn, reset_active_level=False)
            self.w_src = AxiWSource(AxiBus.from_prefix(dut, "s_axi").write.w, dut.aclk,
                                    dut.aresetn, reset_active_level=False)
            self.b_sink = AxiBSink(AxiBus.from_prefix(dut, "s_axi").write.b, dut.aclk,
                                   dut.aresetn, reset_active_level=False)
            self.ar_src = AxiARSource(AxiBus.from_prefix(dut, "s_axi").read.ar, dut.aclk,
                                      dut.aresetn, reset_active_level=False)
            self.r_sink = AxiRSink(AxiBus.from_prefix(dut, "s_axi").read.r, dut.aclk,
                                   dut.aresetn, reset_active_level=False)
            self.r_sink.set_pause_generator(pause_gen(random.Random(seed + 1), r_pause))
            self.b_sink.set_pause_generator(pause_gen(random.Random(seed + 2), b_pause))
        else:
            self.axi = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.aclk, dut.aresetn,
                                 reset_active_level=False)
            self.axi.read_if.r_channel.set_pause_generator(
                pause_gen(random.Random(seed + 1), r_pause))
            self.axi.write_if.b_channel.set_pause_generator(
                pause_gen(random.Random(seed + 2), b_pause))

    # setup

    def apply_cfg(self):
        self.dut.host_cfg.value = self.host.pack()
        v = 0
        for p in reversed(range(self.n)):
            v = (v << ref.width(ref.PORT_FIELDS)) | self.ports[p].pack()
        self.dut.port_cfg.value = v
        self.v_port_ready.put(self.port_ready)
        self.v_contain.put(self.contain)

    def default_windows(self):
        """Eight windows over the ports, both 32-bit and 64-bit pcie targets."""
        w = self.host.windows
        layout = [
            (0x0010_0000_0000, 20, 0x0000_0000_e000_0000),
            (0x0010_0020_0000, 16, 0x0000_0008_0000_0000),
            (0x0010_0100_0000, 24, 0x0000_0000_c100_0000),
            (0x0020_0000_0000, 32, 0x1234_5600_0000_0000),
            (0x0010_0040_0000, 12, 0x0000_0000_f000_3000),
            (0x0030_0000_0000, 30, 0xffff_fff0_0000_0000),
            (0x0010_0200_0000, 21, 0x0000_0001_0020_0000),
            (0x0040_0000_0000, 34, 0x0000_0080_0000_0000),
        ]
        for i, (axi, size, pcie) in enumerate(layout):
            w[i] = ref.Window(enable=1, axi_base=axi, size_log2=size, pcie_base=pcie,
                              port=i % self.n, ro=(i >> 1) & 1, ns=i & 1)
        self.host.ecam_base = 0x00f0_0000_0000
        self.host.ecam_enable = 1
        self.host.root_bus = 0

    async def start(self):
        # the harness holds the design in reset until aresetn falls, and the simulator may start
        # it low, so it is raised first
        self.dut.aresetn.value = 1
        await Timer(1, "ns")
        self.dut.aresetn.value = 0
        self.dut.aclk.value = 0
        self.apply_cfg()
        self._drive_idle()
        await Timer(1, "ns")
        cocotb.start_soon(Clock(self.dut.aclk, 2, unit="ns").start())
        await ClockCycles(self.dut.aclk, 5)
        self.dut.aresetn.value = 1
        cocotb.start_soon(self._run())
        await ClockCycles(self.dut.aclk, 5)

    async def reset(self, cycles=10):
        self.dut.aresetn.value = 0
        await ClockCycles(self.dut.aclk, cycles)
        self.dut.aresetn.value = 1

    def _drive_idle(self):
        for vec in (self.v_ob_p_data_ready, self.v_ob_p_hdr_ready, self.v_tag_req_ready,
                    self.v_tag_r_valid, self.v_tag_b_valid):
            vec.put([0] * self.n)
        self.v_words_free.put([OB_P_WORDS] * self.n)
        self.v_hdrs_free.put([OB_P_HDRS] * self.n)
        self.v_tag_r.put([0] * self.n)
        self.v_tag_b.put([0] * self.n)
        self.dut.rootcfg_req_ready.value = 0
        self.dut.rootcfg_rsp_valid.value = 0
        self.dut.rootcfg_rsp_rdata.value = 0
        self.dut.rootcfg_rsp_resp.value = 0

    def set_contain(self, port, value):
        self.contain[port] = value
        self.port_ready[port] = int(not value)
        self.v_contain.put(self.contain)
        self.v_port_ready.put(self.port_ready)
        if value:
            self.tags[port].on_contain()

    # expectations

    def expect_read(self, ar):
        route = ref.decode(self.host, self.ports, self.port_ready, self.n, ar["addr"],
                           ar["len"] + 1, ar["size"], ar["burst"])
        ar["route"] = route
        base = {"axi_id": ar["id"], "axi_len": ar["len"], "axi_size": ar["size"],
                "axi_addr_lo": ar["addr"] & 31}
        if route.kind == "mem":
            first, last = ref.burst_span(ar["addr"], ar["len"] + 1, ar["size"])
            mrrs = 128 << min(self.ports[route.port].mrrs, 5)
            chunks = ref.split_read(route.addr, last - first + 1, mrrs)
            for i, c in enumerate(chunks):
                e = dict(base, kind=REQ_MEM_READ, first=int(i == 0),
                         last=int(i == len(chunks) - 1), ro=route.ro, ns=route.ns,
                         cfg_type1=0, wdata=0, **c)
                self.exp_tag[(route.port, "read")].append(e)
        elif route.kind == "cfg_port":
            e = dict(base, kind=REQ_CFG_READ, first=1, last=1, addr=route.addr, byte_count=4,
                     first_be=ref.cfg_be(ar["addr"], ar["size"]), last_be=0, ro=0, ns=0,
                     cfg_type1=route.type1, wdata=0)
            self.exp_tag[(route.port, "read")].append(e)
        elif route.kind == "cfg_root":
            off = route.addr
            self.exp_root["read"].append({"write": 0, "device": (off >> 15) & 0x1f,
                                          "func": (off >> 12) & 7, "dword": (off >> 2) & 0x3ff,
                                          "be": ref.cfg_be(ar["addr"], ar["size"]), "wdata": 0,
                                          "id": ar["id"]})

    def expect_write(self, aw, beats):
        route = aw["route"]
        addr = aw["addr"]
        lanes = ref.burst_bytes(addr, aw["len"] + 1, aw["size"])
        if route.kind == "mem":
            data = {}
            for (wdata, wstrb), beat in zip(beats, lanes):
                for a in beat:
                    lane = a & (WORD - 1)
                    if (wstrb >> lane) & 1:
                        data[route.addr + (a - addr)] = (wdata >> (8 * lane)) & 0xff
            first, last = ref.burst_span(addr, aw["len"] + 1, aw["size"])
            pfirst = route.addr
            plast = route.addr + (last - first)
            hdr = {"addr": pfirst, "byte_count": last - first + 1,
                   "words": (plast >> 5) - (pfirst >> 5) + 1, "ro": route.ro, "ns": route.ns}
            self.exp_posted[route.port].append((hdr, data))
        elif route.kind in ("cfg_port", "cfg_root"):
            wdata, wstrb = beats[0]
            lane = (addr >> 2) & 7
            dword = (wdata >> (32 * lane)) & 0xffffffff
            be = ((wstrb >> (4 * lane)) & 0xf) & ref.cfg_be(addr, aw["size"])
            if route.kind == "cfg_port" and be == 0:
                # no enabled byte: no request, and an OKAY in order with the id's other responses
                self.null_cfg_writes += 1
            elif route.kind == "cfg_port":
                e = {"kind": REQ_CFG_WRITE, "axi_id": aw["id"], "first": 1, "last": 1,
                     "axi_len": 0, "axi_size": aw["size"], "axi_addr_lo": addr & 31,
                     "addr": route.addr, "byte_count": 4, "first_be": be, "last_be": 0,
                     "ro": 0, "ns": 0, "cfg_type1": route.type1, "wdata": dword}
                self.exp_tag[(route.port, "write")].append(e)
            else:
                off = route.addr
                self.exp_root["write"].append({"write": 1, "device": (off >> 15) & 0x1f,
                                               "func": (off >> 12) & 7,
                                               "dword": (off >> 2) & 0x3ff, "be": be,
                                               "wdata": dword, "id": aw["id"]})

    def check_tag_request(self, port, kind, req):
        self.tag_req_log.append((self.cycle, port, req))
        if self.lenient[port]:
            return
        q = self.exp_tag[(port, kind)]
        assert q, f"port {port}: unexpected {kind} request {req}"
        e = q.popleft()
        assert e == req, f"port {port}: {kind} request\n  got      {req}\n  expected {e}"

    def check_posted(self, port, hdr, data):
        if self.lenient[port]:
            return
        q = self.exp_posted[port]
        assert q, f"port {port}: unexpected posted burst {hdr}"
        ehdr, edata = q.popleft()
        assert ehdr == hdr, f"port {port}: posted header\n  got      {hdr}\n  expected {ehdr}"
        assert edata == data, f"port {port}: posted data differs at " + \
            str(sorted(set(edata.items()) ^ set(data.items()))[:8])

    def check_root_request(self, req):
        q = self.exp_root["write" if req["write"] else "read"]
        assert q, f"unexpected root request {req}"
        e = q.popleft()
        assert e == req, f"root request\n  got      {req}\n  expected {e}"

    def assert_drained(self):
        for key, q in self.exp_tag.items():
            assert not q or self.lenient[key[0]], f"tag requests never seen on {key}: {list(q)[:2]}"
        for p, q in enumerate(self.exp_posted):
            assert not q or self.lenient[p], f"posted bursts never seen on port {p}: {list(q)[:1]}"
        for k, q in self.exp_root.items():
            assert not q, f"root {k} requests never seen: {list(q)[:2]}"
        assert self.max_owed_r <= MAX_OWED, f"owed R beats reached {self.max_owed_r}"
        assert self.max_owed_w <= MAX_OWED, f"owed W beats reached {self.max_owed_w}"

    # per-id response order

    def owe(self, owed, req, write=False):
        """Record what an accepted request is owed; responses of one id come back in order."""
        route = req["route"]
        port = route.port if route.kind in ("mem", "cfg_port") else None
        if route.kind == "error":
            target, resp = "error", route.resp
        elif route.kind == "cfg_root":
            target, resp = "root", OKAY
        elif write and route.kind == "mem":
            target, resp = "posted", OKAY
        else:
            target, resp = ("port", route.port), OKAY
        if any(entry[0] != target for entry in owed[req["id"]]):
            self.cross_target += 1
        beats = 1 if write else req["len"] + 1
        owed[req["id"]].append([target, beats, resp, port])

    def answer(self, owed, ident, resp, last):
        q = owed[ident]
        assert q, f"response for id {ident} with nothing owed"
        entry = q[0]
        target, beats, expected, port = entry
        assert bool(last) == (beats == 1), f"id {ident}: last flag on beat {beats} from the end"
        if port is None or not self.lenient[port]:
            assert resp == expected, f"id {ident} from {target}: resp {resp}, expected {expected}"
        entry[1] -= 1
        if entry[1] == 0:
            q.popleft()

    # cycle loop

    def _run_reset_cycle(self):
        d = self.dut
        for sig in ("s_axi_awready", "s_axi_wready", "s_axi_arready", "s_axi_rvalid",
                    "s_axi_bvalid", "rootcfg_rsp_ready", "rootcfg_req_valid", "tag_r_ready",
                    "tag_b_ready", "tag_req_valid", "ob_p_data_valid", "ob_p_hdr_valid"):
            assert int(getattr(d, sig).value) == 0, f"{sig} asserted during reset"
        self.reset_checks += 1
        for q in self.queues:
            q.reset()
        for t in self.tags:
            t.reset()
        self.root.reset()
        for q in self.exp_tag.values():
            q.clear()
        for q in self.exp_posted:
            q.clear()
        for q in self.exp_root.values():
            q.clear()
        self.aw_queue.clear()
        self.w_queue.clear()
        self.rd_owed.clear()
        self.wr_owed.clear()
        self.r_open = None
        self.owed_r = 0
        self.owed_w = 0
        self.w_wait = 0
        self._drive_idle()

    def _sample_axi(self):
        d = self.dut
        if int(d.s_axi_arvalid.value) and int(d.s_axi_arready.value):
            ar = {"id": int(d.s_axi_arid.value), "addr": int(d.s_axi_araddr.value),
                  "len": int(d.s_axi_arlen.value), "size": int(d.s_axi_arsize.value),
                  "burst": int(d.s_axi_arburst.value), "cycle": self.cycle}
            self.expect_read(ar)
            self.owe(self.rd_owed, ar)
            self.ar_log.append(ar)
            self.owed_r += ar["len"] + 1
        if int(d.s_axi_rvalid.value) and int(d.s_axi_rready.value):
            self.owed_r -= 1
            beat = (self.cycle, int(d.s_axi_rid.value), int(d.s_axi_rlast.value),
                    int(d.s_axi_rresp.value))
            self.r_log.append(beat)
            assert self.r_open is None or self.r_open == beat[1], \
                f"R beat of id {beat[1]} inside the burst of id {self.r_open}"
            self.r_open = None if beat[2] else beat[1]
            self.answer(self.rd_owed, beat[1], beat[3], beat[2])
        # the cycle an AW was first offered, which its acceptance may follow by several cycles
        if int(d.s_axi_awvalid.value) and self.aw_offered is None:
            self.aw_offered = self.cycle
        if int(d.s_axi_awvalid.value) and int(d.s_axi_awready.value):
            aw = {"id": int(d.s_axi_awid.value), "addr": int(d.s_axi_awaddr.value),
                  "len": int(d.s_axi_awlen.value), "size": int(d.s_axi_awsize.value),
                  "burst": int(d.s_axi_awburst.value), "cycle": self.cycle,
                  "offered": self.aw_offered}
            self.aw_offered = None
            aw["route"] = ref.decode(self.host, self.ports, self.port_ready, self.n, aw["addr"],
                                     aw["len"] + 1, aw["size"], aw["burst"])
            aw["beats"] = []
            self.owe(self.wr_owed, aw, write=True)
            self.aw_queue.append(aw)
            self.aw_log.append(aw)
            self.owed_w += aw["len"] + 1
        if int(d.s_axi_wvalid.value) and int(d.s_axi_wready.value):
            self.w_queue.append((int(d.s_axi_wdata.value), int(d.s_axi_wstrb.value),
                                 int(d.s_axi_wlast.value), self.cycle))
            self.owed_w -= 1
            self.w_count += 1
        while self.aw_queue and self.w_queue:
            aw = self.aw_queue[0]
            wdata, wstrb, wlast, taken = self.w_queue.popleft()
            if not aw["beats"]:
                aw["w_first"] = taken
                aw["w_cycles"] = []
            aw["w_cycles"].append(taken)
            aw["beats"].append((wdata, wstrb))
            if len(aw["beats"]) == aw["len"] + 1:
                assert wlast, "wlast missing"
                aw["w_done"] = taken
                self.aw_queue.popleft()
                self.expect_write(aw, aw["beats"])
        # the longest run of a W beat offered and not taken while an accepted AW owes beats
        if int(d.s_axi_wvalid.value) and not int(d.s_axi_wready.value) and self.aw_queue:
            self.w_wait += 1
            if self.w_wait > self.w_wait_max:
                self.w_wait_max = self.w_wait
                self.w_wait_at = self.cycle
        else:
            self.w_wait = 0
        if int(d.s_axi_bvalid.value) and int(d.s_axi_bready.value):
            b = (self.cycle, int(d.s_axi_bid.value), int(d.s_axi_bresp.value))
            self.b_log.append(b)
            self.answer(self.wr_owed, b[1], b[2], 1)
        self.max_owed_r = max(self.max_owed_r, self.owed_r)
        self.max_owed_w = max(self.max_owed_w, self.owed_w)

    async def _run(self):
        d = self.dut
        data_ready = [0] * self.n
        hdr_ready = [0] * self.n
        req_ready = [0] * self.n
        root_req_ready = 0
        while True:
            await RisingEdge(d.aclk)
            self.cycle += 1
            if not int(d.aresetn.value):
                self.in_reset = True
                self._run_reset_cycle()
                data_ready = [0] * self.n
                hdr_ready = [0] * self.n
                req_ready = [0] * self.n
                root_req_ready = 0
                continue
            if self.in_reset:
                self.reset_release = self.cycle
            self.in_reset = False
            self._sample_axi()

            # posted queues
            data_valid = int(d.ob_p_data_valid.value)
            hdr_valid = int(d.ob_p_hdr_valid.value)
            for p in range(self.n):
                if (data_valid >> p) & 1 and data_ready[p]:
                    self.queues[p].on_word(ref.unpack(ref.OB_WORD_FIELDS, self.v_data.get_one(p)))
                if (hdr_valid >> p) & 1 and hdr_ready[p]:
                    self.queues[p].on_header(ref.unpack(ref.OB_BURST_FIELDS, self.v_hdr.get_one(p)))
                self.queues[p].step()

            # tag trackers
            req_valid = int(d.tag_req_valid.value)
            r_ready = int(d.tag_r_ready.value)
            b_ready = int(d.tag_b_ready.value)
            for p in range(self.n):
                if (req_valid >> p) & 1 and req_ready[p]:
                    self.tags[p].on_request(ref.unpack(ref.TAG_REQ_FIELDS,
                                                       self.v_tag_req.get_one(p)))
                self.tags[p].step((r_ready >> p) & 1, (b_ready >> p) & 1)

            # root target
            if int(d.rootcfg_req_valid.value) and root_req_ready:
                self.root.on_request({"write": int(d.rootcfg_req_write.value),
                                      "device": int(d.rootcfg_req_device.value),
                                      "func": int(d.rootcfg_req_func.value),
                                      "dword": int(d.rootcfg_req_dword.value),
                                      "be": int(d.rootcfg_req_be.value),
                                      "wdata": int(d.rootcfg_req_wdata.value),
                                      "id": int(d.rootcfg_req_id.value)})
            self.root.step(int(d.rootcfg_rsp_ready.value))

            # drive
            data_ready = [q.data_ready for q in self.queues]
            hdr_ready = [q.hdr_ready for q in self.queues]
            req_ready = [t.req_ready for t in self.tags]
            root_req_ready = self.root.req_ready
            self.v_ob_p_data_ready.put(data_ready)
            self.v_ob_p_hdr_ready.put(hdr_ready)
            self.v_words_free.put([q.free()[0] for q in self.queues])
            self.v_hdrs_free.put([q.free()[1] for q in self.queues])
            self.v_tag_req_ready.put(req_ready)
            self.v_tag_r_valid.put([int(t.r_cur is not None) for t in self.tags])
            self.v_tag_r.put([ref.pack(ref.AXI_R_FIELDS, t.r_cur) if t.r_cur else 0
                              for t in self.tags])
            self.v_tag_b_valid.put([int(t.b_cur is not None) for t in self.tags])
            self.v_tag_b.put([ref.pack(ref.AXI_B_FIELDS, t.b_cur) if t.b_cur else 0
                              for t in self.tags])
            d.rootcfg_req_ready.value = root_req_ready
            cur = self.root.cur
            d.rootcfg_rsp_valid.value = int(cur is not None)
            if cur is not None:
                d.rootcfg_rsp_rdata.value = cur["rdata"]
                d.rootcfg_rsp_resp.value = cur["resp"]

    # axi helpers

    def expected(self, addr, beats, size, burst):
        return ref.expected_read(self.host, self.ports, self.port_ready, self.n, addr, beats,
                                 size, burst)

    @staticmethod
    def length(addr, beats, size):
        return beats * (1 << size) - (addr % (1 << size))

    async def read(self, addr, beats=1, size=5, burst=INCR, arid=None, lock=0, check=True):
        assert burst != INCR or ref.split_bursts(addr, self.length(addr, beats, size), size) == \
            [(addr, beats)], "one burst a read"
        route, resp, data = self.expected(addr, beats, size, burst)
        r = await self.axi.read(addr, self.length(addr, beats, size), arid=arid,
                                burst=AxiBurstType(burst), size=size, lock=AxiLockType(lock))
        if check:
            assert int(r.resp) == resp, \
                f"read {addr:#x} x{beats} size {size}: resp {int(r.resp)}, expected {resp} ({route})"
            assert r.data == data, f"read {addr:#x} x{beats} size {size}: data differs ({route})"
        return r

    async def write(self, addr, data, size=5, burst=INCR, awid=None, lock=0, check=True):
        resp = OKAY
        routes = []
        for start, beats in ref.split_bursts(addr, len(data), size):
            route = ref.decode(self.host, self.ports, self.port_ready, self.n, start, beats,
                               size, burst)
            routes.append(route)
            if route.kind == "error" and route.resp != OKAY:
                resp = route.resp
        r = await self.axi.write(addr, data, awid=awid, burst=AxiBurstType(burst), size=size,
                                 lock=AxiLockType(lock))
        if check:
            assert int(r.resp) == resp, \
                f"write {addr:#x} len {len(data)}: resp {int(r.resp)}, expected {resp} ({routes})"
        return r

    # raw channel helpers

    async def raw_write(self, awid, addr, beats, size, burst=INCR, strobes=None, datas=None):
        await self.aw_src.send(AxiAWTransaction(awid=awid, awaddr=addr, awlen=beats - 1,
                                                awsize=size, awburst=burst))
        for k in range(beats):
            strb = strobes[k] if strobes else (1 << 32) - 1
            data = datas[k] if datas else self.rng.getrandbits(256)
            await self.w_src.send(AxiWTransaction(wdata=data, wstrb=strb,
                                                  wlast=int(k == beats - 1)))

    async def raw_read(self, arid, addr, beats, size, burst=INCR):
        await self.ar_src.send(AxiARTransaction(arid=arid, araddr=addr, arlen=beats - 1,
                                                arsize=size, arburst=burst))
