#!/usr/bin/env python3
# =============================================================================
# gen_hsr_frames.py : HSR frame cases for the node's testbench
# =============================================================================
"""Writes dv/tests/cases/hsr/rules.hex and dv/tests/cases/hsr/local.hex with
scapy.

rules.hex holds received frames, each with the outcome that the frame rules
of the node's specification give it for the settings of the testbench (own
MAC 02:4E:00:00:00:01, the multicast filter bit of 01:15:4E:00:01:00 set):
'meta NAME forward 0|1' and 'meta NAME host 0|1'. The rules, the multicast
filter index (zlib.crc32 of the six destination bytes) and the HSR tag are
computed here without the testbench's own functions, so the test that sends
these frames checks the testbench model against a second implementation.

local.hex holds host frames ('NAME_host', no FCS) and the frame each port
sends for them ('NAME_a', 'NAME_b', FCS included), with NetId 5 and the
sequence number in 'meta NAME_host seq N'.

The format is that of dv/tests/cases/rx_frames.hex.
"""

import argparse
import os
import struct
import zlib

from scapy.fields import BitField, ShortField, XShortEnumField
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Packet, Raw, bind_layers

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
OUT_DIR = os.path.join(ROOT, "dv", "tests", "cases", "hsr")
GENERATOR = "dv/scripts/gen_hsr_frames.py"

HSR_TYPE = 0x892F
OWN_MAC = "02:4e:00:00:00:01"
MCAST_HIT = "01:15:4e:00:01:00"
MCAST_MISS = "01:00:5e:00:00:01"
SUP_MISS = "01:15:4e:00:01:01"
OTHER = "02:77:00:00:00:99"
BCAST = "ff:ff:ff:ff:ff:ff"
NET_ID = 5


class HSR(Packet):
    """HSR tag behind its EtherType: path, LSDU size, sequence, inner type."""
    name = "HSR"
    fields_desc = [
        BitField("path", 0, 4),
        BitField("lsdu", 0, 12),
        ShortField("seq", 0),
        XShortEnumField("type", 0x88B5, {0x88FB: "supervision"}),
    ]


bind_layers(Ether, HSR, type=HSR_TYPE)
bind_layers(Dot1Q, HSR, type=HSR_TYPE)


def mac_bytes(text):
    return bytes(int(part, 16) for part in text.split(":"))


def filter_index(mac):
    return zlib.crc32(mac_bytes(mac)) & 0x3F


FILTER = {filter_index(MCAST_HIT)}


def fcs(frame):
    return frame + struct.pack("<I", zlib.crc32(frame) & 0xFFFFFFFF)


def payload(size, seed):
    return bytes((index * 11 + seed) & 0xFF for index in range(size))


# -----------------------------------------------------------------------------
# Received frames and their rows
# -----------------------------------------------------------------------------

def tagged(dst, src, seq, total, lan_id, vlan, inner=0x88B5, lsdu_delta=0, body=None):
    """An HSR-tagged frame of 'total' bytes, FCS included."""
    header = 18 if vlan else 14
    lsdu = total - 4 - header + lsdu_delta
    if vlan:
        head = Ether(dst=dst, src=src) / Dot1Q(prio=5, vlan=7)
    else:
        head = Ether(dst=dst, src=src)
    frame = head / HSR(path=(0 << 1) | lan_id, lsdu=lsdu & 0xFFF, seq=seq, type=inner)
    data = bytes(frame)
    fill = body if body is not None else payload(total - 4 - len(data), seq)
    return fcs(data + fill[:total - 4 - len(data)])


def supervision(src, seq, lan_id, vlan, last):
    body = struct.pack(">HH", 0x0001, seq) + bytes([23, 6]) + mac_bytes(src) + bytes([0, 0])
    body = body + bytes(64)
    return tagged(MCAST_HIT[:-2] + last, src, seq, 64 + (4 if vlan else 0), lan_id, vlan,
                  inner=0x88FB, body=body)


def untagged(dst, src, total, vlan, seed):
    if vlan:
        head = Ether(dst=dst, src=src) / Dot1Q(prio=1, vlan=9, type=0x88B5)
    else:
        head = Ether(dst=dst, src=src, type=0x88B5)
    data = bytes(head)
    return fcs(data + payload(total - 4 - len(data), seed))


def outcome(frame):
    """Forward and host of a good frame on an enabled port with forwarding on."""
    dst, src = frame[0:6], frame[6:12]
    vlan = frame[12:14] == b"\x81\x00"
    type_at = 16 if vlan else 12
    is_tagged = frame[type_at:type_at + 2] == struct.pack(">H", HSR_TYPE)
    own = mac_bytes(OWN_MAC)
    group = bool(dst[0] & 1)
    broadcast = dst == b"\xff" * 6
    own_dst = dst == own and not group
    own_src = src == own
    index = zlib.crc32(dst) & 0x3F
    taken = own_dst or broadcast or (group and index in FILTER)
    forward = is_tagged and not own_src and not own_dst
    host = taken and not (is_tagged and own_src)
    return int(forward), int(host)


def rules():
    frames = {}
    seq = 2000
    for vlan in (False, True):
        tag = "vlan_" if vlan else ""
        for port in (0, 1):
            src = f"02:5e:00:00:00:0{port + 1}"
            cases = [
                ("own", tagged(OWN_MAC, src, seq + 0, 64 + 4 * vlan, port, vlan)),
                ("other", tagged(OTHER, src, seq + 1, 120, port, vlan)),
                ("mcast_hit", tagged(MCAST_HIT, src, seq + 2, 200, port, vlan)),
                ("mcast_miss", tagged(MCAST_MISS, src, seq + 3, 90, port, vlan)),
                ("bcast", tagged(BCAST, src, seq + 4, 333, port, vlan)),
                ("plain_own", untagged(OWN_MAC, src, 70, vlan, 1)),
                ("plain_bcast", untagged(BCAST, src, 80, vlan, 2)),
                ("plain_mcast_hit", untagged(MCAST_HIT, src, 90, vlan, 3)),
                ("plain_mcast_miss", untagged(MCAST_MISS, src, 100, vlan, 4)),
                ("plain_other", untagged(OTHER, src, 110, vlan, 5)),
                ("sup_hit", supervision(src, seq + 5, port, vlan, "00")),
                ("sup_miss", supervision(src, seq + 6, port, vlan, "01")),
                ("own_bcast", tagged(BCAST, OWN_MAC, seq + 7, 100, port, vlan)),
                ("own_own", tagged(OWN_MAC, OWN_MAC, seq + 8, 64 + 4 * vlan, port, vlan)),
                ("plain_own_src", untagged(BCAST, OWN_MAC, 64, vlan, 6)),
                ("lsdu_own", tagged(OWN_MAC, src, seq + 9, 150, port, vlan, lsdu_delta=2)),
                ("lsdu_bcast", tagged(BCAST, src, seq + 10, 150, port, vlan, lsdu_delta=-6)),
            ]
            for name, frame in cases:
                forward, host = outcome(frame)
                key = f"{tag}{name}_{'ab'[port]}"
                frames[key] = (frame, {"port": port, "forward": forward, "host": host,
                                       "index": zlib.crc32(frame[0:6]) & 0x3F})
            seq += 20
    return frames


# -----------------------------------------------------------------------------
# Host frames and the frames the ports send
# -----------------------------------------------------------------------------

def local_wire(host, port, seq):
    """Tag after the source MAC, or after a VLAN tag of a frame of 16 bytes or
    more; pad to 60 bytes; LSDU size over the padded frame; FCS."""
    vlan = len(host) >= 16 and host[12:14] == b"\x81\x00"
    at = 16 if vlan else 12
    body = host[at:]
    width = max(len(host) + 6, 60)
    lsdu = width - (18 if vlan else 14)
    tag = struct.pack(">HHH", HSR_TYPE, (NET_ID << 13) | (port << 12) | lsdu, seq)
    frame = host[:at] + tag + body
    frame = frame + bytes(width - len(frame))
    return fcs(frame)


def local():
    frames = {}
    sizes = [14, 15, 16, 17, 18, 41, 53, 54, 55, 60, 64, 200, 1517, 1518]
    seq = 0
    for number, size in enumerate(sizes):
        for vlan in (False, True):
            if vlan and size < 18:
                continue
            if vlan:
                head = bytes(Ether(dst=BCAST, src=OWN_MAC) / Dot1Q(prio=6, vlan=3, type=0x88B5))
            else:
                head = bytes(Ether(dst=OTHER, src=OWN_MAC, type=0x88B5))
            host = (head + payload(max(0, size - len(head)), number))[:size]
            name = f"local_{size}{'_vlan' if vlan else ''}"
            frames[f"{name}_host"] = (host, {"seq": seq})
            frames[f"{name}_a"] = local_wire(host, 0, seq)
            frames[f"{name}_b"] = local_wire(host, 1, seq)
            seq += 1
    return frames


def write(frames, path):
    lines = [f"# generated by {GENERATOR} with scapy; do not edit"]
    for name, item in frames.items():
        frame, marks = item if isinstance(item, tuple) else (item, {})
        for key, value in sorted(marks.items()):
            lines.append(f"meta {name} {key} {value}")
        lines.append(f"frame {name}")
        for offset in range(0, len(frame), 16):
            lines.append(" ".join(f"{byte:02x}" for byte in frame[offset:offset + 16]))
        lines.append("end")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out-dir", default=OUT_DIR)
    args = parser.parse_args()
    os.makedirs(args.out_dir, exist_ok=True)
    assert filter_index(MCAST_HIT) == 59 and filter_index(BCAST) == 0
    write(rules(), os.path.join(args.out_dir, "rules.hex"))
    write(local(), os.path.join(args.out_dir, "local.hex"))


if __name__ == "__main__":
    main()
