import os
import random

import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotbext.axi import AxiBurstType, AxiLockType
from cocotbext.axi.axi_master import AxiWriteRespCmd
from cocotbext.axi.constants import AxiProt
from cocotbext.pcie.core.bridge import Bridge

import ref_model as rm
from scoreboard import Scoreboard, now_ns

ECAM_DEFAULT = 0xE000_0000
HOST_MHZ = 533.0


def params_from_env():
    params = rm.Params()
    for item in filter(None, os.environ.get("ONX_PARAMS", "").split(",")):
        name, value = item.split("=")
        setattr(params, name.strip().lower(), int(value, 0))
    return params


def seed_from_env():
    return int(os.environ.get("ONX_SEED", "1"))


def memory_bars(function):
    """(index, base, size, 64-bit) of every memory BAR of a cocotbext-pcie function."""
    bars = []
    index = 0
    while index < len(function.bar):
        value, mask = function.bar[index], function.bar_mask[index]
        start = index
        index += 1
        if mask == 0 or value & 1:
            continue
        wide = bool(value & 4)
        if wide:
            value |= function.bar[index] << 32
            mask |= function.bar_mask[index] << 32
            index += 1
            full = (1 << 64) - 1
        else:
            full = (1 << 32) - 1
        size = (~mask & full) + 1
        bars.append((start, value & mask & ~0xf, size, wide))
    return bars


class Held(list):
    """TLPs taken by an intercept. stop() lets later ones through."""

    active = True

    def stop(self):
        self.active = False



def start_write(master, address, beats, awid, size, event, lock=0):
    """The AW of an INCR burst of the given beats for cocotbext-axi's write master, with the command
    that matches its B and sets event, so bursts driven on its channels keep its response tracking."""
    aw = master.aw_channel._transaction_obj()
    aw.awid = awid
    aw.awaddr = address
    aw.awlen = len(beats) - 1
    aw.awsize = size
    aw.awburst = AxiBurstType.INCR
    aw.awlock = lock
    aw.awcache = 0b0011
    aw.awprot = AxiProt.NONSECURE
    aw.awqos = 0
    aw.awregion = 0
    aw.awuser = 0
    master.active_id[awid] += 1
    master.tag_context_manager.start_cmd(
        awid, AxiWriteRespCmd(address, len(beats), size, len(beats), AxiProt.NONSECURE, [len(beats)], event))
    return aw


async def send_beats(master, beats):
    for index, (data, strobe) in enumerate(beats):
        w = master.w_channel._transaction_obj()
        w.wdata = data
        w.wstrb = strobe
        w.wlast = index == len(beats) - 1
        w.wuser = 0
        await master.w_channel.send(w)


class Harness:
    """Environment, reference model and scoreboard of one top-level test."""

    def __init__(self, dut, ports=None, seed=None, **options):
        try:
            from tb.env import OnxEnv
        except ImportError:
            from env import OnxEnv

        self.dut = dut
        self.params = params_from_env()
        self.seed = seed_from_env() if seed is None else seed
        self.rng = random.Random(self.seed)
        self.env = OnxEnv(dut, num_ports=self.params.num_ports, seed=self.seed, **options)
        self.model = rm.RootComplexModel(self.params)
        self.sb = Scoreboard.attach(dut, self.model, self.env)
        self.ports = list(range(self.params.num_ports)) if ports is None else list(ports)
        self.targets = {}
        self.log = dut._log

    @property
    def axi(self):
        return self.env.axi

    async def start(self, bringup=True, wide_bar=True, **bringup_options):
        await self.env.start()
        if wide_bar:
            for ep in self.env.ep:
                if ep.bar_ptr == 1:
                    ep.add_prefetchable_mem_region(1 << 16)
        if bringup:
            for port in self.ports:
                await self.env.bringup(port, **bringup_options)
        for ep in self.env.ep:
            for region in ep.regions:
                if region is not None and not isinstance(region, tuple):
                    region[:] = self.rng.randbytes(len(region))
        await self.sync()

    async def sync(self):
        """Replays the traffic so far through the model, so its registers match the block's, and
        fails at once on any error seen so far. The monitors first catch up with the last handshake."""
        await self.host_cycles(2)
        errors = self.sb.check(allow_pending=True, allow_strays=True)
        assert not errors, "scoreboard errors:\n  " + "\n  ".join(errors[:40])

    async def finish(self, allow_strays=False, drain_ns=2000):
        await self.idle()
        await Timer(drain_ns, "ns")
        self.sb.assert_clean(allow_strays=allow_strays)
        for port, phy in enumerate(self.env.phy):
            seen = [entry for entry in self.sb.link.tx if entry.port == port]
            assert len(seen) == len(phy.tx_log), \
                f"port {port}: link monitor saw {len(seen)} TLPs sent, the physical-layer model {len(phy.tx_log)}"

    async def idle(self):
        await self.axi.wait()

    async def host_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.aclk_i)

    # registers

    async def apb_write(self, address, data):
        await self.env.apb.write(address, data)

    async def apb_read(self, address, error_expected=False):
        value = await self.env.apb.read(address, error_expected=error_expected)
        if isinstance(value, (bytes, bytearray)):
            return int.from_bytes(value, "little")
        return int(value)

    async def enable_ecam(self, base=ECAM_DEFAULT, root_bus=0):
        await self.apb_write(0x010, base & 0xffffffff)
        await self.apb_write(0x014, base >> 32)
        await self.apb_write(0x018, root_bus << 8 | 1)
        await self.sync()

    def ecam(self, bus, device=0, function=0, offset=0):
        return self.model.apb.ecam_base + (bus << 20 | device << 15 | function << 12 | offset)

    def root_cfg(self, port, offset):
        return self.ecam(self.model.apb.root_bus, port, 0, offset)

    async def cfg_read(self, address, length=4):
        result = await self.axi.read(address, length, size=2 if length > 2 else length - 1)
        return int.from_bytes(result.data, "little"), result.resp

    async def cfg_write(self, address, value, length=4):
        data = value.to_bytes(4, "little")[:length]
        result = await self.axi.write(address, data, size=2 if length > 2 else length - 1)
        return result.resp

    async def root_cfg_update(self, port, offset, clear_mask, set_bits):
        value, _ = await self.cfg_read(self.root_cfg(port, offset))
        await self.cfg_write(self.root_cfg(port, offset), (value & ~clear_mask) | set_bits)
        await self.sync()

    async def set_mps_mrrs(self, port, mps_code=None, mrrs_code=None):
        clear = 0
        bits = 0
        if mps_code is not None:
            clear |= 0x7 << 5
            bits |= mps_code << 5
        if mrrs_code is not None:
            clear |= 0x7 << 12
            bits |= mrrs_code << 12
        await self.root_cfg_update(port, rm.CFG_DEVICE_CONTROL, clear | 0xf0000, bits)

    async def set_ten_bit_tags(self, port, enable=True):
        await self.root_cfg_update(port, rm.CFG_DEVICE_CONTROL_2, 1 << 12, (1 << 12) if enable else 0)
        self.env.phy[port].ten_bit_tags = enable

    async def set_port_reg(self, port, offset, value):
        await self.apb_write(rm.port_reg(port, offset), value)
        await self.sync()

    # targets

    def free_window(self):
        for index in range(rm.NUM_WINDOWS - 1, -1, -1):
            if not self.model.apb.window(index).enable:
                return index
        raise AssertionError("no free window")

    async def program_window(self, index, axi_base, pcie_base, size_log2, port, relaxed=False, no_snoop=False):
        await self.apb_write(rm.window_reg(index, 0x04), axi_base & 0xffffffff)
        await self.apb_write(rm.window_reg(index, 0x08), axi_base >> 32)
        await self.apb_write(rm.window_reg(index, 0x0c), pcie_base & 0xffffffff)
        await self.apb_write(rm.window_reg(index, 0x10), pcie_base >> 32)
        ctrl = 1 | relaxed << 1 | no_snoop << 2 | port << 4 | size_log2 << 8
        await self.apb_write(rm.window_reg(index, 0x00), ctrl)
        await self.sync()

    def bars(self, port):
        return memory_bars(self.env.ep[port])

    def region(self, port, bar_index):
        return self.env.ep[port].regions[bar_index]

    async def target(self, port, wide=False):
        """(AXI address, size, BAR index) of endpoint memory behind port, through a window of its own.

        wide asks for a PCIe address above 4 GiB, which needs a 64-bit BAR that this routine moves there
        through ECAM. None when the endpoint has no suitable BAR."""
        key = (port, wide)
        if key in self.targets:
            return self.targets[key]
        candidates = [bar for bar in self.bars(port) if bar[3] or not wide]
        if not candidates:
            return None
        index, base, size, is_wide = candidates[-1] if wide else candidates[0]
        if not wide:
            existing = self.env.bar_axi_address(port)
            target = self.model.decode(existing)
            if target.kind == "window" and target.port == port and target.pcie_address == base:
                self.targets[key] = (existing, size, index)
                return self.targets[key]
        if wide and base < 1 << 32:
            secondary = self.model.cfg[port].secondary_bus
            base = (0x40 + port) << 32
            await self.cfg_write(self.ecam(secondary, 0, 0, 0x10 + 4 * index), base & 0xffffffff)
            await self.cfg_write(self.ecam(secondary, 0, 0, 0x14 + 4 * index), base >> 32)
            await self.sync()
        size_log2 = max(12, (size - 1).bit_length())
        axi_base = ((0x5000 + 0x100 * port + (0x10 if wide else 0)) << 32)
        await self.program_window(self.free_window(), axi_base, base & ~((1 << size_log2) - 1), size_log2, port)
        assert self.model.decode(axi_base + (base & ((1 << size_log2) - 1))).kind == "window"
        result = (axi_base + (base & ((1 << size_log2) - 1)), size, index)
        self.targets[key] = result
        return result

    async def bus_master(self, port, enable=True):
        await self.root_cfg_update(port, 0x04, 0x6, 0x6 if enable else 0x2)

    # accesses

    async def write(self, address, data, **kwargs):
        return await self.axi.write(address, data, **kwargs)

    async def read(self, address, length, **kwargs):
        return await self.axi.read(address, length, **kwargs)

    async def sparse_write(self, address, beats, awid=0, size=5, lock=0):
        """One INCR burst with the given (wdata, wstrb) beats, driven through cocotbext-axi's own
        channels so its response tracking still holds. Waits until the master is idle first."""
        master = self.axi.write_if
        await master.wait()
        event = cocotb.triggers.Event()
        master.in_flight_operations += 1
        master._idle.clear()
        aw = start_write(master, address, beats, awid, size, event, lock)
        await master.aw_channel.send(aw)
        await send_beats(master, beats)
        await event.wait()
        return event.data

    def backpressure(self, r=None, b=None):
        """Pause generators on R and B (iterables of 0/1), None to remove."""
        self.axi.read_if.r_channel.set_pause_generator(r)
        self.axi.write_if.b_channel.set_pause_generator(b)

    def random_pauses(self, probability):
        rng = random.Random(self.rng.random())

        def generator():
            while True:
                yield 1 if rng.random() < probability else 0
        return generator()

    # endpoint side hooks

    def phy(self, port):
        return self.env.phy[port]

    def intercept(self, port, predicate, count=None, respond=None):
        """Takes TLPs the block sends on port that match predicate away from the endpoint (at most
        count of them) and returns the list they are collected in. Their credits are returned, and
        respond(tlp) may give a TLP for the endpoint to send back at once."""
        held = Held()
        dll = self.phy(port).dll
        deliver = dll.on_tlp

        def receive(tlp, packet):
            if held.active and (count is None or len(held) < count) and predicate(tlp):
                held.append(tlp)
                dll.release(tlp)
                answer = respond(tlp) if respond else None
                if answer is not None:
                    self.send_tlp(port, answer)
                return
            deliver(tlp, packet)

        dll.on_tlp = receive
        return held

    def send_tlp(self, port, tlp):
        return self.phy(port).send_tlp(tlp)

    def ep_id(self, port):
        return self.env.ep[port].pcie_id


def time_us():
    return now_ns() / 1000.0


def burst_beats(address, payload, size=5):
    """(wdata, wstrb) beats of an INCR burst carrying payload from address, every byte enabled."""
    step = 1 << size
    beats = []
    offset = 0
    current = address
    while offset < len(payload):
        low = current % rm.HOST_BYTES
        high = (current & ~(step - 1)) % rm.HOST_BYTES + step
        data = 0
        strobe = 0
        for lane in range(low, high):
            if offset < len(payload):
                data |= payload[offset] << (8 * lane)
                strobe |= 1 << lane
                offset += 1
        beats.append((data, strobe))
        current = (current & ~(step - 1)) + step
    return beats


def apply_strobes(memory, address, beats, size=5):
    """Shadow of the bytes an INCR burst writes."""
    burst = rm.Burst(address, len(beats) - 1, size)
    for byte_address, value in rm.write_bytes(burst, beats).items():
        memory[byte_address] = value


LOCK_EXCLUSIVE = AxiLockType.EXCLUSIVE
FIXED = AxiBurstType.FIXED
WRAP = AxiBurstType.WRAP
INCR = AxiBurstType.INCR


def completion_for(request, completer_id, memory, bar_base):
    """Successful completion of a memory read from the bytes of memory (a BAR region at bar_base),
    as one TLP."""
    from cocotbext.pcie.core.tlp import Tlp

    cpl = Tlp.create_completion_data_for_tlp(request, completer_id)
    offset = request.address - bar_base
    cpl.set_data(bytes(memory[offset:offset + 4 * request.length]))
    cpl.byte_count = request.get_be_byte_count()
    # Tlp.get_lower_address adds before masking, so the field is built here
    cpl.lower_address = (request.address & 0x7c) | request.get_first_be_offset()
    return cpl


def root_port_reference(params, port):
    """cocotbext-pcie's Type 1 function, set up as the specification describes port."""
    bridge = Bridge()
    bridge.vendor_id = params.vendor_id
    bridge.device_id = params.device_id
    bridge.revision_id = params.revision_id
    bridge.class_code = params.class_code
    bridge.io_limit = 0
    bridge.io_addr_capability = 0
    pm = bridge.pm_cap
    pm.pme_support = 0b01001
    pm.no_soft_reset = True
    cap = bridge.pcie_cap
    cap.pcie_device_type = 0x4
    cap.max_payload_size_supported = params.mps_code_supported
    cap.extended_tag_supported = True
    cap.endpoint_l0s_acceptable_latency = 0
    cap.endpoint_l1_acceptable_latency = 0
    cap.role_based_error_reporting = True
    cap.enable_relaxed_ordering = True
    cap.enable_no_snoop = True
    cap.slot_clock_configuration = True
    cap.presence_detect_state = True
    cap.completion_timeout_ranges_supported = 0b0001
    cap.max_read_request_size = 2
    cap.max_link_speed = 4
    cap.max_link_width = 4
    cap.aspm_support = 3
    cap.l0s_exit_latency = 6
    cap.l1_exit_latency = 6
    cap.clock_power_management = True
    cap.surprise_down_error_reporting_capability = True
    cap.link_bandwidth_notification_capability = True
    cap.data_link_layer_link_active_reporting_capable = True
    cap.aspm_optionality_compliance = True
    cap.port_number = port
    cap.read_completion_boundary = False
    cap.crs_software_visibility = True
    cap.ltr_mechanism_supported = True
    cap.supported_link_speeds = 0b1111
    cap.target_link_speed = 4
    return bridge
