import random
import struct
import sys
import zlib
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
for _path in (ROOT / "dv" / "tb", ROOT / "dv" / "common"):
    sys.path.insert(0, str(_path))

from cocotbext.pcie.core.dllp import Dllp, DllpType  # noqa: E402
from cocotbext.pcie.core.tlp import Tlp, TlpType, CplStatus  # noqa: E402
from cocotbext.pcie.core.utils import PcieId  # noqa: E402

import phy  # noqa: E402
from phy import (  # noqa: E402
    DataLinkLayer, Deframer, Injector, OnxTlp, PhyError, frame, lcrc, lcrc_bitwise, make_dllp_packet,
    make_tlp_packet,
)


# crc

def test_lcrc_check_value():
    # CRC-32 check value CBF43926h over "123456789": same polynomial, seed, bit order and inversion
    assert lcrc(b"123456789") == bytes.fromhex("2639f4cb")
    assert lcrc_bitwise(b"123456789") == bytes.fromhex("2639f4cb")


def test_lcrc_against_zlib_and_bitwise():
    rng = random.Random(11)
    for _ in range(300):
        data = bytes(rng.randrange(256) for _ in range(rng.randrange(1, 300)))
        expected = struct.pack("<I", zlib.crc32(data))
        assert lcrc(data) == expected
        assert lcrc_bitwise(data) == expected


def dllp_crc_msb_first(data):
    # polynomial 100Bh, seed FFFFh, bit 0 of each byte first, result inverted and each byte of
    # the field holding remainder bits 15:8 then 7:0 with the highest bit in bit 0
    crc = 0xFFFF
    for byte in data:
        for bit in range(8):
            feedback = ((crc >> 15) ^ (byte >> bit)) & 1
            crc = (crc << 1) & 0xFFFF
            if feedback:
                crc ^= 0x100B
    crc ^= 0xFFFF
    return bytes(phy._reverse8((crc >> shift) & 0xFF) for shift in (8, 0))


def test_dllp_crc_against_cocotbext():
    rng = random.Random(12)
    dllps = []
    for dllp_type in (DllpType.ACK, DllpType.NAK):
        for seq in (0, 1, 0x7FF, 0xFFF, rng.randrange(4096)):
            dllps.append(Dllp.create_ack(seq) if dllp_type == DllpType.ACK else Dllp.create_nak(seq))
    for dllp_type in (DllpType.INIT_FC1_P, DllpType.INIT_FC2_NP, DllpType.UPDATE_FC_CPL, DllpType.UPDATE_FC_P):
        for _ in range(20):
            dllp = Dllp()
            dllp.type = dllp_type
            dllp.hdr_fc = rng.randrange(256)
            dllp.data_fc = rng.randrange(4096)
            dllps.append(dllp)
    for dllp_type in (DllpType.PM_ENTER_L1, DllpType.PM_ENTER_L23, DllpType.PM_ACT_ST_REQ_L1, DllpType.PM_REQ_ACK,
                      DllpType.NOP):
        dllp = Dllp()
        dllp.type = dllp_type
        dllps.append(dllp)
    for dllp in dllps:
        raw = dllp.pack_crc()
        assert raw[4:6] == dllp_crc_msb_first(raw[:4]), dllp
        assert phy.dllp_crc(raw[:4]) == raw[4:6]
        assert phy.dllp_crc_ok(raw)
        bad = bytearray(raw)
        bad[rng.randrange(6)] ^= 1 << rng.randrange(8)
        assert not phy.dllp_crc_ok(bytes(bad))


# tlp encoding

def test_message_encoding():
    msg = OnxTlp.create_message(phy.MSG_ASSERT_INTA + 1, PcieId(1, 0, 0))
    raw = bytes(msg.pack())
    # fmt 001b, type 10100b (local), requester 01:00.0, code 21h
    assert raw == bytes.fromhex("34000000" "01000021" "00000000" "00000000")
    back = OnxTlp.unpack(raw)
    assert back.is_message() and back.msg_code == 0x21 and back.routing == phy.ROUTE_LOCAL
    assert back.requester_id == PcieId(1, 0, 0)

    ltr = OnxTlp.create_message(phy.MSG_LTR, PcieId(2, 3, 1), dw3=0x8C01_9002)
    back = OnxTlp.unpack(bytes(ltr.pack()))
    assert back.msg_dw3 == 0x8C01_9002 and back.requester_id == PcieId(2, 3, 1)

    vendor = OnxTlp.create_message(phy.MSG_VENDOR_1, PcieId(1, 0, 0), routing=phy.ROUTE_ID, dw2=0x0200_1234,
                                   data=bytes(range(8)))
    raw = bytes(vendor.pack())
    assert raw[0] == 0x72 and len(raw) == 24
    back = OnxTlp.unpack(raw)
    assert back.data == bytes(range(8)) and back.length == 2 and back.msg_dw2 == 0x0200_1234

    for code, route in ((phy.MSG_PM_PME, 0x30), (phy.MSG_PME_TO_ACK, 0x35), (phy.MSG_ERR_FATAL, 0x30)):
        assert OnxTlp.create_message(code, PcieId(1, 0, 0)).pack()[0] == route


def random_tlp(rng, requester=PcieId(1, 0, 0)):
    kind = rng.randrange(5)
    tlp = OnxTlp()
    if kind == 0:
        addr = rng.randrange(1 << 12, 1 << 40) & ~3
        tlp.fmt_type = TlpType.MEM_WRITE_64 if addr >> 32 else TlpType.MEM_WRITE
        length = rng.randrange(1, 65)
        tlp.set_addr_be_data(addr & ~0xFFF, bytes(rng.randrange(256) for _ in range(4 * length)))
    elif kind == 1:
        tlp.fmt_type = TlpType.MEM_READ
        tlp.set_addr_be(rng.randrange(1 << 32) & ~0xFFF, rng.randrange(1, 512))
        tlp.tag = rng.randrange(256, 1024)
    elif kind == 2:
        tlp = OnxTlp(Tlp.create_completion_data_for_tlp(tlp, PcieId(0, 0, 0)))
        tlp.set_data(bytes(rng.randrange(256) for _ in range(4 * rng.randrange(1, 33))))
        tlp.byte_count = len(tlp.data)
        tlp.tag = rng.randrange(256)
    elif kind == 3:
        tlp = OnxTlp(Tlp.create_completion_for_tlp(tlp, PcieId(0, 0, 0), status=CplStatus.UR))
        tlp.byte_count = 4
    else:
        tlp = OnxTlp.create_message(rng.choice((phy.MSG_ERR_COR, phy.MSG_PM_PME, phy.MSG_ASSERT_INTA)), requester)
    tlp.requester_id = requester
    return tlp


def test_framing_round_trip():
    rng = random.Random(13)
    deframer = Deframer("test")
    for count in range(400):
        tlp = random_tlp(rng)
        packet = make_tlp_packet(count % 4096, bytes(tlp.pack()))
        beats = frame(packet)
        dws = len(packet.raw) // 4
        assert len(beats) == (dws + 3) // 4
        assert beats[-1].last_dws == dws - 4 * (len(beats) - 1)
        for index, beat in enumerate(beats):
            out = deframer.push(beat, index)
            assert (out is None) == (index < len(beats) - 1)
        assert out.raw == packet.raw and out.seq == count % 4096
        assert phy.packet_lcrc_ok(out)
        assert phy.expected_tlp_dwords(phy.packet_tlp_bytes(out)) == dws - 2
        assert OnxTlp.unpack(phy.packet_tlp_bytes(out)).pack() == tlp.pack()
    big = OnxTlp()
    big.fmt_type = TlpType.MEM_WRITE_64
    big.set_addr_be_data(1 << 33, bytes(256))
    assert len(frame(make_tlp_packet(0, bytes(big.pack())))) == 18


def test_framing_errors():
    good = frame(make_tlp_packet(5, bytes(random_tlp(random.Random(1)).pack())))
    cases = []
    cases.append([phy.Beat(good[1].data, 0, 0, 0, 0)])
    cases.append([good[0], good[0]])
    dllp_beat = frame(make_dllp_packet(Dllp.create_ack(3)))[0]
    cases.append([good[0], dllp_beat])
    cases.append([phy.Beat(dllp_beat.data, 1, 0, 1, 2)])
    cases.append([phy.Beat(dllp_beat.data, 1, 1, 1, 4)])
    cases.append([phy.Beat(dllp_beat.data | (1 << 100), 1, 1, 1, 2)])
    cases.append([phy.Beat(good[0].data, 1, 1, 0, 4)])
    cases.append([phy.Beat(good[0].data | 0xF0, 1, 0, 0, 0), phy.Beat(0, 0, 1, 0, 4)])
    cases.append([good[0], phy.Beat(0, 0, 1, 0, 0)])
    for beats in cases:
        deframer = Deframer("test")
        with pytest.raises(PhyError):
            for beat in beats:
                deframer.push(beat, 0)


def test_nullified_framing():
    rng = random.Random(14)
    deframer = Deframer("test")
    for count in range(100):
        tlp = random_tlp(rng)
        good = make_tlp_packet(count, bytes(tlp.pack()))
        for packet in (phy.nullify(good), make_tlp_packet(count, bytes(tlp.pack()), nullified=True)):
            beats = frame(packet)
            assert beats[-1].nullify == 1 and not any(beat.nullify for beat in beats[:-1])
            assert not any(beat.error for beat in beats)
            for index, beat in enumerate(beats):
                out = deframer.push(beat, index)
            assert out.nullified and out.raw == packet.raw and out.seq == count
            assert out.raw[-4:] == phy.invert(good.raw[-4:])
            assert phy.packet_nullified_ok(out) and not phy.packet_lcrc_ok(out)

    # cut after a few dwords: the header's length is kept, filler follows and the LCRC covers it inverted
    tlp = OnxTlp()
    tlp.fmt_type = TlpType.MEM_WRITE_64
    tlp.set_addr_be_data(1 << 33, bytes(range(256)))
    body = bytes(tlp.pack())
    for cut in (4, 7, 30):
        packet = make_tlp_packet(9, body[:4 * cut].ljust(len(body), b"\x5a"), nullified=True)
        out = None
        for beat in frame(packet):
            out = deframer.push(beat, 0)
        assert out.nullified and phy.packet_nullified_ok(out) and len(out.raw) == len(body) + 8
        assert phy.expected_tlp_dwords(phy.packet_tlp_bytes(out)) == len(body) // 4
    with pytest.raises(PhyError):
        deframer.push(phy.Beat(frame(good)[0].data, 1, 1, 0, 1, 1), 0)


def flow_controlled_receiver():
    dll = DataLinkLayer("rx", credits=(8, 64, 8, 0, 0, 0))
    delivered = []
    errors = []
    dll.on_error = errors.append
    dll.on_tlp = lambda tlp, packet: delivered.append(tlp.seq)
    dll.start()
    for cls, value in (("P", (8, 64)), ("NP", (8, 0)), ("CPL", (0, 0))):
        init = Dllp()
        init.type = phy.INIT_FC1[cls]
        init.hdr_fc, init.data_fc = value
        dll.receive(make_dllp_packet(init))
    update = Dllp()
    update.type = phy.UPDATE_FC["P"]
    update.hdr_fc, update.data_fc = 8, 64
    dll.receive(make_dllp_packet(update))
    return dll, delivered, errors


def test_nullified_discarded_silently():
    dll, delivered, errors = flow_controlled_receiver()
    tlp = OnxTlp()
    tlp.fmt_type = TlpType.MEM_WRITE
    tlp.set_addr_be_data(0x1000, bytes(16))
    body = bytes(tlp.pack())
    dll.receive(make_tlp_packet(0, body[:12].ljust(len(body), b"\x00"), nullified=True))
    dll.receive(phy.nullify(make_tlp_packet(0, body)))
    assert dll.stats["nullified"] == 2 and dll.stats["bad_tlp"] == 0
    assert not dll.nak_owed and dll.next_rx_seq == 0 and not delivered
    # the sequence number was not consumed, so the next TLP reuses it
    dll.receive(make_tlp_packet(0, body))
    dll.receive(make_tlp_packet(1, body))
    assert delivered == [0, 1] and dll.stats["out_of_sequence"] == 0 and not errors

    # ended with EDB but carrying the good LCRC: a bad TLP, answered with a Nak
    bad = make_tlp_packet(2, body)
    bad.nullified = True
    dll.receive(bad)
    assert dll.stats["bad_tlp"] == 1 and dll.nak_owed and dll.stats["nullified"] == 2


def test_framing_error_marks_last_beat():
    """A framing error is carried on the error flag of the last beat, apart from the EDB flag, and the
    receiving data link layer Naks the TLP whatever its LCRC."""
    rng = random.Random(15)
    injector = Injector(rng)
    injector.schedule("framing", match="tlp")
    injector.schedule("framing", match="dllp")
    body = bytes(random_tlp(rng).pack())
    tlp_copy, = injector.apply(make_tlp_packet(0, body))
    dllp_copy, = injector.apply(make_dllp_packet(Dllp.create_ack(3)))
    assert injector.counts["framing"] == 2
    beats = frame(tlp_copy[0])
    assert beats[-1].error == 1 and beats[-1].nullify == 0
    assert not any(beat.error or beat.nullify for beat in beats[:-1])
    assert frame(dllp_copy[0])[0].error == 1
    deframer = Deframer("test")
    for beat in beats:
        out = deframer.push(beat, 0)
    assert out.framing_error and not out.nullified and phy.packet_lcrc_ok(out)
    dll, delivered, errors = flow_controlled_receiver()
    dll.receive(out)
    assert dll.stats["bad_tlp"] == 1 and dll.nak_owed and dll.next_rx_seq == 0 and not delivered
    dll.receive(make_tlp_packet(0, body))
    assert delivered == [0] and not errors

    # both flags: the framing error decides
    both = phy.nullify(make_tlp_packet(1, body))
    both.framing_error = True
    beats = frame(both)
    assert beats[-1].error == 1 and beats[-1].nullify == 1
    for beat in beats:
        out = deframer.push(beat, 0)
    dll.nak_scheduled = False
    dll.receive(out)
    assert dll.stats["bad_tlp"] == 2 and dll.stats["nullified"] == 0 and delivered == [0]


# data link loopback

class Side:
    def __init__(self, name, rng, credits, release_delay):
        self.dll = DataLinkLayer(name, credits=credits, ack_latency=rng.randrange(8, 80), replay_timeout=900)
        self.rng = rng
        self.deframer = Deframer(name)
        self.delivered = []
        self.release_queue = []
        self.release_delay = release_delay
        self.beats = []
        self.errors = []
        self.transmitted = []
        self.dll.on_tlp = self.on_tlp
        self.dll.on_error = self.errors.append
        self.dll.on_tx_tlp = lambda tlp, packet: self.transmitted.append(bytes(tlp.pack()))

    def on_tlp(self, tlp, packet):
        self.delivered.append(bytes(tlp.pack()))
        self.release_queue.append((self.dll.now + self.rng.randrange(self.release_delay + 1), tlp))

    def release(self):
        keep = []
        for when, tlp in self.release_queue:
            if when <= self.dll.now:
                self.dll.release(tlp)
            else:
                keep.append((when, tlp))
        self.release_queue = keep


def run_loopback(seed, count, faults, credits=(8, 64, 4, 0, 0, 0), release_delay=120, cycles=400000):
    rng = random.Random(seed)
    sides = [Side("a", rng, credits, release_delay), Side("b", rng, credits, release_delay)]
    injectors = [Injector(rng), Injector(rng)]
    for injector in injectors:
        injector.set(**faults)
    sent = [[], []]
    for index, side in enumerate(sides):
        side.dll.start()
        for _ in range(count):
            tlp = random_tlp(rng)
            side.dll.submit(tlp)
            sent[index].append(bytes(tlp.pack()))
    pending = [[], []]
    for cycle in range(cycles):
        for index, side in enumerate(sides):
            other = 1 - index
            side.dll.tick()
            side.release()
            if not side.beats:
                packet = side.dll.next_packet()
                if packet is not None:
                    side.beats = frame(packet)
            if side.beats:
                beat = side.beats.pop(0)
                packet = sides[other].deframer.push(beat, cycle)
                if packet is not None:
                    for copy, delay in injectors[index].apply(packet):
                        pending[other].append((cycle + 1 + delay, copy))
            while pending[index] and pending[index][0][0] <= cycle:
                side.dll.receive(pending[index].pop(0)[1])
        if all(len(side.delivered) == count for side in sides) and all(side.dll.idle() for side in sides):
            break
    for index, side in enumerate(sides):
        assert not side.errors, side.errors
        # sequence order is the order of first transmission, which may let posted requests pass
        assert side.delivered == sides[1 - index].transmitted, f"side {side.dll.name}: {len(side.delivered)} of {count}"
        assert sorted(side.delivered) == sorted(sent[1 - index])
        assert side.dll.idle()
    return sides, injectors, cycle


def test_loopback_clean():
    sides, _, cycles = run_loopback(21, 300, {})
    assert all(side.dll.stats["replays"] == 0 for side in sides)


def test_loopback_faults_and_sequence_wrap():
    faults = {"drop": 0.03, "corrupt": 0.03, "dup": 0.03, "delay": 0.02, "nullify": 0.01}
    sides, injectors, _ = run_loopback(22, 4400, faults, credits=(32, 256, 32, 0, 0, 0), release_delay=20)
    for side in sides:
        stats = side.dll.stats
        assert stats["tlps_received"] == 4400
        assert stats["bad_tlp"] and stats["duplicate"] and stats["replays"] and stats["nullified"]
        assert stats["bad_dllp"]
        assert side.dll.next_tx_seq == 4400 % 4096
    for injector in injectors:
        assert all(injector.counts[kind] for kind in ("drop", "corrupt", "dup", "delay", "nullify"))


def test_loopback_tight_credits():
    sides, _, _ = run_loopback(23, 500, {"drop": 0.02, "corrupt": 0.02}, credits=(2, 16, 1, 0, 0, 0),
                               release_delay=300)
    for side in sides:
        header, data = side.dll.fc["P"]
        posted = [raw for raw in side.delivered if OnxTlp.unpack(raw).is_posted()]
        assert header.rx_freed == len(posted)
        assert data.rx_freed == sum((len(OnxTlp.unpack(raw).data) + 15) // 16 for raw in posted)


def test_credit_overdraw_detected():
    dll = DataLinkLayer("rx", credits=(1, 4, 1, 0, 0, 0))
    errors = []
    dll.on_error = errors.append
    dll.on_tlp = lambda tlp, packet: None
    dll.start()
    for cls, value in (("P", (1, 4)), ("NP", (1, 0)), ("CPL", (0, 0))):
        init = Dllp()
        init.type = phy.INIT_FC1[cls]
        init.hdr_fc, init.data_fc = value
        dll.receive(make_dllp_packet(init))
    update = Dllp()
    update.type = phy.UPDATE_FC["P"]
    update.hdr_fc, update.data_fc = 1, 4
    dll.receive(make_dllp_packet(update))
    tlp = OnxTlp()
    tlp.fmt_type = TlpType.MEM_WRITE
    tlp.set_addr_be_data(0x1000, bytes(16))
    dll.receive(make_tlp_packet(0, bytes(tlp.pack())))
    assert not errors
    dll.receive(make_tlp_packet(1, bytes(tlp.pack())))
    assert errors and "overdraw" in errors[0]


def test_one_shot_drop_next_ack():
    rng = random.Random(3)
    injector = Injector(rng)
    injector.schedule("drop", "ack")
    ack = make_dllp_packet(Dllp.create_ack(7))
    update = Dllp()
    update.type = DllpType.UPDATE_FC_P
    assert injector.apply(make_dllp_packet(update))
    assert injector.apply(ack) == []
    assert len(injector.apply(ack)) == 1


# environment pieces in simulation, against a port-compatible stub instead of the RTL

def test_env_stub():
    import sim
    here = Path(__file__).resolve().parent
    sim.run("onx_env_stub", "phy_cocotb", [here / "onx_env_stub.sv"], None, "phy_stub", seed=1)


def test_packet_filters():
    def dllp_packet(dllp_type):
        dllp = Dllp()
        dllp.type = dllp_type
        return make_dllp_packet(dllp)

    expected = {
        "ack": {DllpType.ACK}, "nak": {DllpType.NAK},
        "updatefc": {DllpType.UPDATE_FC_P, DllpType.UPDATE_FC_NP, DllpType.UPDATE_FC_CPL},
        "initfc": {DllpType.INIT_FC1_P, DllpType.INIT_FC1_NP, DllpType.INIT_FC1_CPL, DllpType.INIT_FC2_P,
                   DllpType.INIT_FC2_NP, DllpType.INIT_FC2_CPL},
        "pm": {DllpType.PM_ENTER_L1, DllpType.PM_ENTER_L23, DllpType.PM_ACT_ST_REQ_L1, DllpType.PM_REQ_ACK},
    }
    types = set().union(*expected.values()) | {DllpType.NOP}
    for match, members in expected.items():
        for dllp_type in types:
            assert bool(Injector.matches(dllp_packet(dllp_type), match)) == (dllp_type in members), (match, dllp_type)
    tlp_packet = make_tlp_packet(0, bytes(random_tlp(random.Random(2)).pack()))
    assert Injector.matches(tlp_packet, "tlp") and not Injector.matches(tlp_packet, "dllp")
    assert not Injector.matches(dllp_packet(DllpType.ACK), "tlp")
