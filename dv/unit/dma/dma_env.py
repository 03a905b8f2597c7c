"""Testbench for onx_axi_mst with onx_cpl: dispatcher drivers, an AXI memory slave and checkers."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dma_model import (HOST_BEAT, IB_FLUSH, IB_RD, IB_READ, IB_UR, IB_WR, MPS_CODE, TLP_DESC, CLASS_CPL,
                       ReadCheck, fields_width, pack, split_bursts, tlp_from_hdr, unpack, ur_expected,
                       write_beats)
from cocotbext.pcie.core.tlp import TlpType

MEM_BASE = 0x7A5C_0000_0000
MEM_SIZE = 1 << 20
READ_REGION = MEM_BASE
WRITE_REGION = MEM_BASE + (MEM_SIZE // 2)
SLOTS_TOTAL = 64


class Memory:
    def __init__(self, rng):
        self.data = bytearray(rng.getrandbits(8) for _ in range(MEM_SIZE))

    def read(self, addr, n):
        off = addr - MEM_BASE
        assert 0 <= off and off + n <= MEM_SIZE, hex(addr)
        return bytes(self.data[off:off + n])

    def write(self, addr, data, strb):
        off = addr - MEM_BASE
        for b in range(32):
            if strb >> b & 1:
                self.data[off + b] = (data >> (8 * b)) & 0xFF


class WriteRecord:
    def __init__(self, req, payload, abort_at):
        self.req = req
        self.bursts = write_beats(req, payload)
        self.abort_at = abort_at
        self.next_burst = 0
        self.out_beat = 0
        self.err = False
        self.issued = 0
        self.beats_left = 0
        self.taken_cycle = None


class Port:
    """One port's dispatcher and its completion consumer."""

    def __init__(self, env, index):
        self.env = env
        self.p = index
        self.rng = env.rng
        self.wr_reqs = deque()
        self.wr_beats = deque()
        self.rd_reqs = deque()
        self.ur_reqs = deque()
        self.cur_wr = None
        self.cur_beat = None
        self.cur_rd = None
        self.cur_ur = None
        self.idle = 0.0
        self.beat_gap = 0
        self.gap_left = 0
        self.strict = 0
        self.flush = 0
        self.mps = 512
        self.completer_id = 0x0100 | (index << 3)
        self.ido_cpl = 1
        self.hdr_ready_p = 1.0
        self.data_ready_p = 1.0
        self.stall = False
        self.hdr_ready = 0
        self.data_ready = 0
        # write checking
        self.writes = deque()
        self.done_queue = deque()
        self.writes_done = 0
        self.write_errors = 0
        self.allow_skip = False
        # read checking
        self.rd_expect = deque()
        self.reads = {}
        self.urs = {}
        self.tag_next = 0
        self.beats = []
        self.cpl_count = 0
        self.data_beats = 0
        self.lost_reads = set()
        self.flushed = {}

    # traffic
    def new_tag(self):
        while True:
            tag = self.tag_next
            self.tag_next = (self.tag_next + 1) % 1024
            if tag not in self.reads and tag not in self.urs and tag not in self.flushed:
                return tag

    def write(self, addr, len_dw, first_be=0xF, last_be=0xF, ns=0, abort_beat=None):
        if len_dw == 1:
            last_be = 0
        req = dict(addr=addr, len_dw=len_dw, first_be=first_be, last_be=last_be, ns=ns)
        payload = bytes(self.rng.getrandbits(8) for _ in range(4 * len_dw))
        in_beats = (len_dw + 7) // 8
        beats = []
        for k in range(in_beats):
            if abort_beat is not None and k == abort_beat:
                beats.append(dict(sop=int(k == 0), eop=0, dws=0, data=self.rng.getrandbits(256), abort=1))
                break
            dws = min(8, len_dw - 8 * k)
            data = int.from_bytes(payload[32 * k:32 * k + 4 * dws], "little")
            beats.append(dict(sop=int(k == 0), eop=int(k == in_beats - 1), dws=dws, data=data, abort=0))
        # output beat j joins input beats j-1 and j, so the abort empties every beat from its own on
        record = WriteRecord(req, payload, abort_beat)
        record.beats_left = len(beats)
        for beat in beats:
            beat["record"] = record
        self.wr_reqs.append(req)
        self.wr_beats.extend(beats)
        self.writes.append(record)
        self.done_queue.append(record)

    def read(self, addr, len_dw, first_be=0xF, last_be=0xF, tc=0, ro=0, ns=0, ido=0, error_blocks=()):
        if len_dw == 1:
            last_be = 0
        tag = self.new_tag()
        req = dict(kind=IB_READ, addr=addr, len_dw=len_dw, first_be=first_be, last_be=last_be,
                   requester_id=self.rng.getrandbits(16), tag=tag, tc=tc, ro=ro, ns=ns, ido=ido)
        check = ReadCheck(req, self.env.mem, self.completer_id, self.mps, error_blocks, self.ido_cpl)
        self.reads[tag] = check
        self.rd_reqs.append(req)
        for awaddr, awlen, _, _ in split_bursts(addr, len_dw):
            self.rd_expect.append((awaddr, awlen, ns, tag))
        return check

    def ur(self, kind, addr, len_dw=1, first_be=0xF, last_be=0, ido=None):
        tag = self.new_tag()
        req = dict(kind=kind, addr=addr, len_dw=len_dw, first_be=first_be, last_be=last_be,
                   requester_id=self.rng.getrandbits(16), tag=tag, tc=self.rng.randrange(8),
                   ro=self.rng.randrange(2), ns=self.rng.randrange(2),
                   ido=self.rng.randrange(2) if ido is None else ido)
        self.urs[tag] = ur_expected(req, self.completer_id, self.ido_cpl)
        self.ur_reqs.append(req)

    # per-cycle drive
    def drive(self):
        gap = self.rng.random() < self.idle
        if self.cur_wr is None and self.wr_reqs and not gap:
            self.cur_wr = self.wr_reqs.popleft()
        if self.gap_left:
            self.gap_left -= 1
        elif self.cur_beat is None and self.wr_beats and not gap:
            self.cur_beat = self.wr_beats.popleft()
        if self.cur_rd is None and self.rd_reqs and not gap:
            self.cur_rd = self.rd_reqs.popleft()
        if self.cur_ur is None and self.ur_reqs and not gap:
            self.cur_ur = self.ur_reqs.popleft()
        self.hdr_ready = int(not self.stall and self.rng.random() < self.hdr_ready_p)
        self.data_ready = int(not self.stall and self.rng.random() < self.data_ready_p)

    def idle_now(self):
        return not (self.wr_reqs or self.wr_beats or self.rd_reqs or self.ur_reqs or self.cur_wr
                    or self.cur_beat or self.cur_rd or self.cur_ur)

    # completion consumer; a header counts the beats of cycles before its own
    def sample_cpl(self, hdr_fire, hdr_word, data_fire, beat_word):
        if hdr_fire:
            desc = unpack(TLP_DESC, hdr_word)
            assert desc["cls"] == CLASS_CPL and desc["port"] == self.p, desc
            tlp = tlp_from_hdr(desc["hdr"])
            nbeats = (desc["len_dw"] + 7) // 8
            assert len(self.beats) == nbeats, f"port {self.p}: {len(self.beats)} beats before a header of {desc['len_dw']} dw"
            if tlp.fmt_type == TlpType.CPL_DATA:
                assert tlp.length == desc["len_dw"] & 0x3FF and desc["len_dw"] > 0
            else:
                assert tlp.fmt_type == TlpType.CPL and desc["len_dw"] == 0 and tlp.length == 0, tlp
            data = bytearray()
            for i, beat in enumerate(self.beats):
                assert beat["sop"] == int(i == 0) and beat["eop"] == int(i == nbeats - 1), beat
                expect_dws = 8 if i < nbeats - 1 else (desc["len_dw"] - 1) % 8 + 1
                assert beat["dws"] == expect_dws, (beat["dws"], expect_dws)
                data += beat["data"].to_bytes(32, "little")[:4 * beat["dws"]]
            self.beats = []
            self.cpl_count += 1
            self.completion(tlp, data)
        if data_fire:
            self.beats.append(unpack(HOST_BEAT, beat_word))
            self.data_beats += 1

    def completion(self, tlp, data):
        exp = self.urs.pop(tlp.tag, None)
        held = self.flushed.get(tlp.tag)
        if exp is None and held is not None and not isinstance(held, ReadCheck):
            exp = self.flushed.pop(tlp.tag)
        if exp is not None:
            for name in ("fmt_type", "status", "completer_id", "requester_id", "tag", "tc", "byte_count",
                         "lower_address", "length"):
                assert getattr(tlp, name) == getattr(exp, name), (name, tlp, exp)
            assert int(tlp.attr) == int(exp.attr), (tlp, exp)
            return
        if tlp.tag in self.flushed:
            # a completion already started when the port was flushed still has to be right
            self.flushed[tlp.tag].completion(tlp, data)
            return
        assert tlp.tag in self.reads, f"port {self.p}: completion for unknown tag {tlp!r}"
        check = self.reads[tlp.tag]
        check.completion(tlp, data)
        if check.done:
            del self.reads[tlp.tag]

    # write checking
    def expect_aw(self, addr, awlen, cache):
        while True:
            assert self.writes, f"port {self.p}: unexpected AW {hex(addr)}"
            record = self.writes[0]
            awaddr, exp_len, beats = record.bursts[record.next_burst]
            if awaddr == addr and exp_len == awlen:
                break
            assert self.allow_skip, f"port {self.p}: AW {hex(addr)}/{awlen} expected {hex(awaddr)}/{exp_len}"
            self.writes.popleft()
        first = record.next_burst == 0
        record.next_burst += 1
        assert cache == (0 if record.req["ns"] else 3), cache
        burst = dict(record=record, beats=beats, index=0, first=first, addr=addr)
        if record.next_burst == len(record.bursts):
            self.writes.popleft()
        record.issued += 1
        return burst

    def start_flush(self):
        self.flush = 1
        self.allow_skip = True
        self.flushed.update(self.reads)
        self.reads.clear()
        self.flushed.update(self.urs)
        self.urs.clear()

    def end_flush(self):
        self.flush = 0
        self.allow_skip = False
        self.rd_expect.clear()
        self.writes.clear()
        self.flushed.clear()

    def expect_ar(self, addr, arlen, cache):
        while True:
            assert self.rd_expect, f"port {self.p}: unexpected AR {hex(addr)}"
            exp = self.rd_expect.popleft()
            if exp[0] == addr and exp[1] == arlen:
                break
            assert self.allow_skip, f"port {self.p}: AR {hex(addr)}/{arlen} expected {hex(exp[0])}/{exp[1]}"
            self.lost_reads.add(exp[3])
        assert cache == (0 if exp[2] else 3), cache

    def beat_taken(self):
        record = self.cur_beat["record"]
        record.beats_left -= 1
        if record.beats_left == 0:
            record.taken_cycle = self.env.cycle
        self.cur_beat = None
        self.gap_left = self.beat_gap

    def wr_done(self, err):
        assert self.done_queue, f"port {self.p}: wr_done with no write pending"
        record = self.done_queue.popleft()
        # the dispatcher retires the write on this pulse, so its whole payload must have been taken before
        assert record.taken_cycle is not None and record.taken_cycle < self.env.cycle, \
            f"port {self.p}: wr_done for {hex(record.req['addr'])} with {record.beats_left} payload beats not taken"
        assert err == int(record.err), f"port {self.p}: wr_err {err}, expected {record.err}"
        self.writes_done += 1
        self.write_errors += err


class AxiSlave:
    """AXI4 memory slave with random ready, out-of-order interleaved R across IDs and delayed B."""

    def __init__(self, env):
        self.env = env
        self.rng = env.rng
        self.aw_ready_p = 0.8
        self.w_ready_p = 0.8
        self.ar_ready_p = 0.8
        self.r_latency = (2, 40)
        self.b_latency = (1, 40)
        self.r_interleave = True
        self.rerr_blocks = set()
        self.berr_blocks = set()
        self.aw_bursts = deque()
        self.w_open = None
        self.b_queue = {}
        self.b_cur = None
        self.reads = []
        self.read_ids = set()
        self.r_cur = None
        self.writes_out = 0
        self.port_out = {}
        self.aw_ready = self.w_ready = self.ar_ready = 0
        self.aw_count = self.ar_count = self.w_beats = self.r_beats = 0
        self.w_log = []
        self.r_passed = 0

    def drive(self, now):
        self.aw_ready = int(self.rng.random() < self.aw_ready_p)
        self.w_ready = int(self.rng.random() < self.w_ready_p)
        self.ar_ready = int(self.rng.random() < self.ar_ready_p)
        if self.b_cur is None:
            due = [i for i, q in self.b_queue.items() if q and q[0][0] <= now]
            if due:
                ident = self.rng.choice(due)
                self.b_cur = (ident, self.b_queue[ident].popleft())
        if self.r_cur is None:
            ready = [r for r in self.reads if r["due"] <= now]
            if ready:
                self.r_cur = self.rng.choice(ready) if self.r_interleave else ready[0]

    def sample(self, s, now):
        env = self.env
        if s["awvalid"] and self.aw_ready:
            ident, addr, awlen = s["awid"], s["awaddr"], s["awlen"]
            assert s["awsize"] == 5 and s["awburst"] == 1 and s["awlock"] == 0 and s["awprot"] == 2, s
            assert addr % 32 == 0 and addr % 256 + 32 * (awlen + 1) <= 256, (hex(addr), awlen)
            assert ident < env.num_ports, ident
            port = env.ports[ident]
            burst = port.expect_aw(addr, awlen, s["awcache"])
            if burst["first"] and port.strict:
                assert self.port_out.get(ident, 0) == 0, f"strict port {ident}: AW before previous B"
            burst["id"] = ident
            burst["len"] = awlen
            self.aw_bursts.append(burst)
            self.writes_out += 1
            self.port_out[ident] = self.port_out.get(ident, 0) + 1
            assert self.writes_out <= 32, "more than 32 write bursts outstanding"
            self.aw_count += 1
        if s["wvalid"] and self.w_ready:
            self.w_log.append((s["wdata"], s["wstrb"], s["wlast"]))
            self.w_beats += 1
        while self.w_log and self.aw_bursts:
            wdata, wstrb, wlast = self.w_log.pop(0)
            burst = self.aw_bursts[0]
            record = burst["record"]
            exp_strb, exp_data = burst["beats"][burst["index"]]
            if record.abort_at is not None and record.out_beat >= record.abort_at:
                exp_strb = 0
            assert wstrb == exp_strb, f"WSTRB {wstrb:08x} expected {exp_strb:08x} at {hex(burst['addr'])}"
            for b in range(32):
                if wstrb >> b & 1:
                    assert (wdata >> (8 * b)) & 0xFF == (exp_data >> (8 * b)) & 0xFF, "W data"
            env.mem.write(burst["addr"] + 32 * burst["index"], wdata, wstrb)
            record.out_beat += 1
            burst["index"] += 1
            last = burst["index"] == len(burst["beats"])
            assert wlast == int(last), "WLAST"
            if last:
                self.aw_bursts.popleft()
                resp = 2 if (burst["addr"] // 256) in self.berr_blocks else 0
                if resp:
                    record.err = True
                due = now + self.rng.randint(*self.b_latency)
                self.b_queue.setdefault(burst["id"], deque()).append((due, resp))
        if s["bvalid"] and s["bready"]:
            ident = self.b_cur[0]
            self.b_cur = None
            self.writes_out -= 1
            self.port_out[ident] -= 1
        if s["arvalid"] and self.ar_ready:
            ident, addr, arlen = s["arid"], s["araddr"], s["arlen"]
            assert s["arsize"] == 5 and s["arburst"] == 1 and s["arlock"] == 0 and s["arprot"] == 2, s
            assert addr % 32 == 0 and addr % 256 + 32 * (arlen + 1) <= 256, (hex(addr), arlen)
            assert ident not in self.read_ids, f"read ID {ident} reused before its last R beat"
            per_port = SLOTS_TOTAL // env.num_ports
            port = env.ports[ident // per_port]
            port.expect_ar(addr, arlen, s["arcache"])
            self.read_ids.add(ident)
            assert len(self.read_ids) <= 64
            beats = []
            err_beat = self.rng.randrange(arlen + 1) if addr // 256 in self.rerr_blocks else None
            for k in range(arlen + 1):
                data = int.from_bytes(env.mem.read(addr + 32 * k, 32), "little")
                beats.append((data, 2 if k == err_beat else 0))
            self.reads.append(dict(id=ident, beats=beats, index=0, due=now + self.rng.randint(*self.r_latency),
                                   order=self.ar_count))
            self.ar_count += 1
        if s["rvalid"] and s["rready"]:
            r = self.r_cur
            r["index"] += 1
            if any(o["order"] < r["order"] for o in self.reads):
                self.r_passed += 1
            if r["index"] == len(r["beats"]):
                self.reads.remove(r)
                self.read_ids.discard(r["id"])
            self.r_cur = None
            self.r_beats += 1

    def outputs(self):
        out = dict(m_axi_awready_i=self.aw_ready, m_axi_wready_i=self.w_ready, m_axi_arready_i=self.ar_ready)
        if self.b_cur is not None:
            out.update(m_axi_bvalid_i=1, m_axi_bid_i=self.b_cur[0], m_axi_bresp_i=self.b_cur[1][1])
        else:
            out.update(m_axi_bvalid_i=0, m_axi_bid_i=0, m_axi_bresp_i=0)
        if self.r_cur is not None:
            r = self.r_cur
            data, resp = r["beats"][r["index"]]
            out.update(m_axi_rvalid_i=1, m_axi_rid_i=r["id"], m_axi_rdata_i=data, m_axi_rresp_i=resp,
                       m_axi_rlast_i=int(r["index"] == len(r["beats"]) - 1))
        else:
            out.update(m_axi_rvalid_i=0, m_axi_rid_i=0, m_axi_rdata_i=0, m_axi_rresp_i=0, m_axi_rlast_i=0)
        return out

    def idle(self):
        return not (self.aw_bursts or self.w_log or self.reads or self.b_cur
                    or any(self.b_queue.values()))


class Env:
    def __init__(self, dut, seed, num_ports=2):
        self.dut = dut
        self.num_ports = num_ports
        self.rng = random.Random(seed)
        self.mem = Memory(self.rng)
        self.ports = [Port(self, p) for p in range(num_ports)]
        self.slave = AxiSlave(self)
        self.cycle = 0
        self.w_wr = fields_width(IB_WR)
        self.w_rd = fields_width(IB_RD)
        self.w_beat = fields_width(HOST_BEAT)
        self.w_desc = fields_width(TLP_DESC)
        self.hooks = []
        self.sig_out = ["wr_req_ready_o", "wr_data_ready_o", "wr_done_o", "wr_err_o", "rd_req_ready_o",
                        "ur_req_ready_o", "ob_cpl_hdr_valid_o", "ob_cpl_hdr_o", "ob_cpl_data_valid_o",
                        "ob_cpl_data_o", "m_axi_awid_o", "m_axi_awaddr_o", "m_axi_awlen_o", "m_axi_awsize_o",
                        "m_axi_awburst_o", "m_axi_awlock_o", "m_axi_awcache_o", "m_axi_awprot_o",
                        "m_axi_awvalid_o", "m_axi_wdata_o", "m_axi_wstrb_o", "m_axi_wlast_o",
                        "m_axi_wvalid_o", "m_axi_bready_o", "m_axi_arid_o", "m_axi_araddr_o", "m_axi_arlen_o",
                        "m_axi_arsize_o", "m_axi_arburst_o", "m_axi_arlock_o", "m_axi_arcache_o",
                        "m_axi_arprot_o", "m_axi_arvalid_o", "m_axi_rready_o"]
        self.handles = {name: getattr(dut, name) for name in self.sig_out}

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.aclk_i, 1876, unit="ps").start())
        dut.aresetn_i.value = 0
        self.write_inputs(reset=True)
        for _ in range(5):
            await RisingEdge(dut.aclk_i)
        dut.aresetn_i.value = 1
        cocotb.start_soon(self.loop())

    def write_inputs(self, reset=False):
        dut = self.dut
        vec = {name: 0 for name in ("wr_req_valid_i", "wr_req_i", "wr_data_valid_i", "wr_data_i", "wr_abort_i",
                                    "rd_req_valid_i", "rd_req_i", "ur_req_valid_i", "ur_req_i",
                                    "port_strict_i", "port_flush_i", "port_mps_i", "root_port_id_i", "port_ido_cpl_i",
                                    "ob_cpl_hdr_ready_i", "ob_cpl_data_ready_i")}
        if not reset:
            for port in self.ports:
                p = port.p
                if port.cur_wr is not None:
                    vec["wr_req_valid_i"] |= 1 << p
                    vec["wr_req_i"] |= pack(IB_WR, port.cur_wr) << (p * self.w_wr)
                if port.cur_beat is not None:
                    vec["wr_data_valid_i"] |= 1 << p
                    vec["wr_data_i"] |= pack(HOST_BEAT, port.cur_beat) << (p * self.w_beat)
                    vec["wr_abort_i"] |= port.cur_beat["abort"] << p
                if port.cur_rd is not None:
                    vec["rd_req_valid_i"] |= 1 << p
                    vec["rd_req_i"] |= pack(IB_RD, port.cur_rd) << (p * self.w_rd)
                if port.cur_ur is not None:
                    vec["ur_req_valid_i"] |= 1 << p
                    vec["ur_req_i"] |= pack(IB_RD, port.cur_ur) << (p * self.w_rd)
                vec["port_strict_i"] |= port.strict << p
                vec["port_flush_i"] |= port.flush << p
                vec["port_mps_i"] |= MPS_CODE[port.mps] << (3 * p)
                vec["root_port_id_i"] |= port.completer_id << (16 * p)
                vec["port_ido_cpl_i"] |= port.ido_cpl << p
                vec["ob_cpl_hdr_ready_i"] |= port.hdr_ready << p
                vec["ob_cpl_data_ready_i"] |= port.data_ready << p
            vec.update(self.slave.outputs())
        else:
            vec.update(m_axi_awready_i=0, m_axi_wready_i=0, m_axi_arready_i=0, m_axi_bvalid_i=0, m_axi_bid_i=0,
                       m_axi_bresp_i=0, m_axi_rvalid_i=0, m_axi_rid_i=0, m_axi_rdata_i=0, m_axi_rresp_i=0,
                       m_axi_rlast_i=0)
        self.inputs = vec
        for name, value in vec.items():
            getattr(dut, name).value = value

    async def loop(self):
        clk = self.dut.aclk_i
        while True:
            await FallingEdge(clk)
            for port in self.ports:
                port.drive()
            self.slave.drive(self.cycle)
            self.write_inputs()
            await ReadOnly()
            self.sample()
            self.cycle += 1

    def sample(self):
        o = {name: int(h.value) for name, h in self.handles.items()}
        i = self.inputs
        for port in self.ports:
            p = port.p
            if port.cur_wr is not None and (o["wr_req_ready_o"] >> p) & 1:
                port.cur_wr = None
            if port.cur_beat is not None and (o["wr_data_ready_o"] >> p) & 1:
                port.beat_taken()
            if port.cur_rd is not None and (o["rd_req_ready_o"] >> p) & 1:
                port.cur_rd = None
            if port.cur_ur is not None and (o["ur_req_ready_o"] >> p) & 1:
                port.cur_ur = None
            if (o["wr_done_o"] >> p) & 1:
                port.wr_done((o["wr_err_o"] >> p) & 1)
            else:
                assert not (o["wr_err_o"] >> p) & 1, "wr_err without wr_done"
            hdr_fire = (o["ob_cpl_hdr_valid_o"] >> p) & 1 and port.hdr_ready
            data_fire = (o["ob_cpl_data_valid_o"] >> p) & 1 and port.data_ready
            port.sample_cpl(hdr_fire, (o["ob_cpl_hdr_o"] >> (p * self.w_desc)) & ((1 << self.w_desc) - 1),
                            data_fire, (o["ob_cpl_data_o"] >> (p * self.w_beat)) & ((1 << self.w_beat) - 1))
        s = {k[6:-2]: v for k, v in o.items() if k.startswith("m_axi_")}
        s["bvalid"] = i["m_axi_bvalid_i"]
        s["rvalid"] = i["m_axi_rvalid_i"]
        self.slave.sample(s, self.cycle)
        for hook in self.hooks:
            hook(o, i)

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.aclk_i)

    async def drain(self, limit=100000, ports=None):
        """Wait until every request is answered and the AXI side is idle."""
        ports = self.ports if ports is None else ports
        for _ in range(limit):
            await RisingEdge(self.dut.aclk_i)
            busy = not self.slave.idle() or any(not p.idle_now() or p.reads or p.urs or p.done_queue
                                                or p.beats for p in ports)
            if not busy:
                await self.cycles(20)
                return
        raise AssertionError("traffic did not drain: " + "; ".join(
            f"port {p.p}: {len(p.reads)} reads, {len(p.urs)} urs, {len(p.done_queue)} writes open"
            for p in ports))
