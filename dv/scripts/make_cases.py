#!/usr/bin/env python3
"""Write the directed test frames of dv/tests/cases/ as hex, one frame a line.

Each frame is preceded by a comment line that names it. Frames are whole wire
frames from the destination address through the FCS, which is zlib.crc32 of
the bytes before it, sent least significant byte first. Data frames carry the
testbench payload (magic 0x4C54, 32-bit id, 16-bit length, filler, CRC-32),
so a station can tell each one apart; their ids start at 0xC0000000, above
those the testbench hands out.
"""

import argparse
import pathlib
import struct
import zlib

from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

TEST_ETYPE = 0x88B6
RING_ETYPE = 0x88B5  # reset value of RegRingEtype
RING_GROUP = "03:4c:52:53:00:01"  # reset value of RegRingGroupLo/Hi
RING_FRAME_BYTES = 60
RING_TYPES = {"test": 1, "topology": 2, "link_down": 3, "link_up": 4}
FLAG_OPEN = 0x01

STATION = "02:00:00:00:00:10"
PEER = "02:00:00:00:00:11"
ORIGIN = "02:4c:52:53:57:01"
BROADCAST = "ff:ff:ff:ff:ff:ff"
CASE_UID_BASE = 0xC000_0000


class Ids:
    def __init__(self):
        self.next = CASE_UID_BASE

    def take(self):
        self.next += 1
        return self.next - 1


def payload(uid, length):
    """The testbench payload, byte for byte as lrs_tb_pkg::make_payload builds it."""
    body = bytearray(struct.pack(">HIH", 0x4C54, uid, length))
    lfsr = (uid ^ 0x5A5A_1234) & 0xFFFF_FFFF
    while len(body) < length - 4:
        lfsr = (lfsr * 1664525 + 1013904223) & 0xFFFF_FFFF
        body.append(lfsr >> 24)
    body += struct.pack(">I", zlib.crc32(bytes(body)))
    return bytes(body)


def with_fcs(frame):
    return frame + struct.pack("<I", zlib.crc32(frame))


def data_frame(ids, wire_len, dst=BROADCAST, src=STATION, vlan=None, pcp=0):
    """A data frame of wire_len bytes including the FCS."""
    if vlan is None:
        header = Ether(dst=dst, src=src, type=TEST_ETYPE)
    else:
        header = Ether(dst=dst, src=src, type=0x8100) / Dot1Q(prio=pcp, vlan=vlan, type=TEST_ETYPE)
    length = wire_len - len(bytes(header)) - 4
    frame = bytes(header / Raw(payload(ids.take(), length)))
    assert len(frame) + 4 == wire_len
    return with_fcs(frame)


def ring_frame(kind, seq, topo_seq=0, is_open=False, port=0, tstamp=0, origin=ORIGIN):
    body = bytearray(RING_FRAME_BYTES - 14)
    body[0] = RING_TYPES[kind]
    body[1] = FLAG_OPEN if is_open else 0
    struct.pack_into(">HHB", body, 2, seq, topo_seq, port)
    struct.pack_into(">I", body, 10, tstamp)
    frame = bytes(Ether(dst=RING_GROUP, src=origin, type=RING_ETYPE) / Raw(bytes(body)))
    assert len(frame) == RING_FRAME_BYTES
    return with_fcs(frame)


def cases():
    ids = Ids()
    files = {}

    files["untagged.hex"] = [
        ("untagged unicast 64", data_frame(ids, 64, dst=PEER)),
        ("untagged unicast 128", data_frame(ids, 128, dst=PEER)),
        ("untagged unicast 1000", data_frame(ids, 1000, dst=PEER)),
    ]
    files["tagged.hex"] = [
        (f"tagged vid 1 pcp {pcp} 100", data_frame(ids, 100, dst=PEER, vlan=1, pcp=pcp))
        for pcp in range(8)
    ]
    files["sizes.hex"] = [
        ("untagged 63 runt", data_frame(ids, 63)),
        ("untagged 64 minimum", data_frame(ids, 64)),
        ("untagged 1518 maximum", data_frame(ids, 1518)),
        ("untagged 1519 oversize", data_frame(ids, 1519)),
        ("tagged 1518", data_frame(ids, 1518, vlan=5, pcp=3)),
        ("tagged 1522 maximum", data_frame(ids, 1522, vlan=5, pcp=3)),
        ("tagged 1523 oversize", data_frame(ids, 1523, vlan=5, pcp=3)),
    ]
    files["broadcast.hex"] = [
        ("broadcast 64", data_frame(ids, 64)),
        ("broadcast 1518", data_frame(ids, 1518)),
        ("broadcast tagged pcp 7", data_frame(ids, 68, vlan=10, pcp=7)),
    ]
    files["multicast.hex"] = [
        ("multicast 01:00:5e:00:00:01 bin 31", data_frame(ids, 64, dst="01:00:5e:00:00:01")),
        ("multicast 01:00:5e:7f:ff:fa", data_frame(ids, 64, dst="01:00:5e:7f:ff:fa")),
        ("multicast 33:33:00:00:00:01", data_frame(ids, 64, dst="33:33:00:00:00:01")),
        ("multicast 01:80:c2:00:00:0e", data_frame(ids, 64, dst="01:80:c2:00:00:0e")),
    ]
    files["ring_ctrl.hex"] = [
        ("ring test seq 1 closed", ring_frame("test", 1)),
        ("ring test seq 2 open topo 1", ring_frame("test", 2, topo_seq=1, is_open=True)),
        ("ring topology change open seq 1", ring_frame("topology", 1, topo_seq=1, is_open=True)),
        ("ring topology change closed seq 2", ring_frame("topology", 2, topo_seq=2)),
        ("ring link down port 1", ring_frame("link_down", 1, port=1)),
        ("ring link up port 0", ring_frame("link_up", 1, port=0)),
        ("ring test with timestamp", ring_frame("test", 3, tstamp=0x0012_3456)),
    ]
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    default = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
    parser.add_argument("--out", type=pathlib.Path, default=default, help="output folder")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    for name, frames in cases().items():
        lines = [f"# Generated by dv/scripts/make_cases.py, do not edit. {len(frames)} frames."]
        for label, frame in frames:
            lines.append(f"# {label}")
            lines.append(frame.hex())
        (args.out / name).write_text("\n".join(lines) + "\n")
        print(f"{args.out / name}: {len(frames)} frames")


if __name__ == "__main__":
    main()
