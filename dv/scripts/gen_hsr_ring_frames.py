#!/usr/bin/env python3
# =============================================================================
# gen_hsr_ring_frames.py : host frames of the three-node HSR ring testbench
# =============================================================================
"""Writes dv/tests/cases/hsr/ring.hex with scapy.

For each of the three nodes of dv/tb/hsr_ring the file holds the host frames
that the node's host sends, in order, and for each frame

* 'host_N_K': the bytes on AXI4-Stream TX (no HSR tag, no FCS),
* 'wire_N_K_a', 'wire_N_K_b': the frame that port A and port B of node N
  send for it, with the HSR tag of the node's NetId, LanId 0 on port A and 1
  on port B, sequence number K, the pad to 60 bytes and the FCS,
* 'deliver_N_K': the bytes another node's host receives (tag and FCS
  removed, pad kept),
* 'meta host_N_K express 0|1', 'meta host_N_K to MASK' (bit j set when node
  j's host must receive the frame) and 'meta host_N_K stop J' (the ring node
  whose own unicast MAC it is, which takes it off the ring, or -1).

The last frame of node 0 is a normal broadcast frame of 300 bytes, which
the ring test corrupts on the link to node 1.

The HSR tag, the pad, the FCS and the address rules of the node
specification (own unicast, broadcast, and a multicast whose filter bit,
bits [5:0] of zlib.crc32 over the six destination bytes, is set) are
computed here, without the testbench's functions, so the ring testbench
checks the nodes against a second implementation. Frame sizes and contents
come from a fixed seed. The format is that of dv/tests/cases/rx_frames.hex.
"""

import argparse
import os
import random
import struct
import zlib

from scapy.fields import BitField, ShortField, XShortField
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Packet, Raw, bind_layers

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
OUT_PATH = os.path.join(ROOT, "dv", "tests", "cases", "hsr", "ring.hex")
GENERATOR = "dv/scripts/gen_hsr_ring_frames.py"

HSR_TYPE = 0x892F
VLAN_TPID = 0x8100
INNER_TYPE = 0x88B5
NODES = 3
FRAMES = 40
SEED = 62439

# node settings of the testbench (tbr_hsr_ring_tb.sv)
NODE_MAC = ["02:4e:00:00:10:00", "02:4e:00:00:10:01", "02:4e:00:00:10:02"]
NET_ID = [1, 2, 3]
MCAST_A = "01:15:4e:00:01:00"
MCAST_B = "01:00:5e:00:00:01"
NODE_FILTER = [[], [MCAST_A], [MCAST_A, MCAST_B]]
OTHER = "02:77:00:00:00:99"
BCAST = "ff:ff:ff:ff:ff:ff"


class HSR(Packet):
    """HSR tag behind its EtherType: path, LSDU size, sequence, inner type."""
    name = "HSR"
    fields_desc = [
        BitField("path", 0, 4),
        BitField("lsdu", 0, 12),
        ShortField("seq", 0),
        XShortField("type", INNER_TYPE),
    ]


bind_layers(Ether, HSR, type=HSR_TYPE)
bind_layers(Dot1Q, HSR, type=HSR_TYPE)


def mac_bytes(mac):
    return bytes(int(part, 16) for part in mac.split(":"))


def filter_index(mac):
    return zlib.crc32(mac_bytes(mac)) & 0x3F


def taken(node, destination):
    """The address rule of the node for a frame that is not its own."""
    raw = mac_bytes(destination)
    if destination == NODE_MAC[node]:
        return True
    if destination == BCAST:
        return True
    if raw[0] & 1:
        return any(filter_index(mac) == filter_index(destination) for mac in NODE_FILTER[node])
    return False


def host_frame(rng, source, destination, size, vlan):
    """Host bytes: DA, SA, optional VLAN tag, EtherType 0x88B5, payload."""
    header = 18 if vlan else 14
    payload = bytes(rng.randrange(256) for _ in range(size - header))
    if vlan:
        frame = (Ether(dst=destination, src=source, type=VLAN_TPID) /
                 Dot1Q(prio=rng.randrange(8), vlan=rng.randrange(1, 4095), type=INNER_TYPE) /
                 Raw(payload))
    else:
        frame = Ether(dst=destination, src=source, type=INNER_TYPE) / Raw(payload)
    data = bytes(frame)
    assert len(data) == size
    return data


def wire_frame(host, net_id, lan_id, seq):
    """The frame a port sends: tag behind SA or the VLAN tag, pad, FCS."""
    vlan = len(host) >= 16 and struct.unpack(">H", host[12:14])[0] == VLAN_TPID
    tag_at = 16 if vlan else 12
    inner = struct.unpack(">H", host[tag_at:tag_at + 2])[0]
    body = host[tag_at + 2:]
    width = max(len(host) + 6, 60)
    lsdu = width - (18 if vlan else 14)
    tag = HSR(path=(net_id << 1) | lan_id, lsdu=lsdu, seq=seq, type=inner)
    if vlan:
        tci = struct.unpack(">H", host[14:16])[0]
        frame = (Ether(dst=host[0:6], src=host[6:12], type=VLAN_TPID) /
                 Dot1Q(prio=tci >> 13, id=(tci >> 12) & 1, vlan=tci & 0xFFF, type=HSR_TYPE) /
                 tag / Raw(body))
    else:
        frame = Ether(dst=host[0:6], src=host[6:12], type=HSR_TYPE) / tag / Raw(body)
    data = bytes(frame)
    data += bytes(width - len(data))
    assert len(data) == width
    return data + struct.pack("<I", zlib.crc32(data)), tag_at


def delivered(wire, tag_at):
    """What a receiving host gets: tag and FCS removed, pad kept."""
    return wire[:tag_at] + wire[tag_at + 6:-4]


def hex_lines(data):
    return [" ".join(f"{b:02x}" for b in data[i:i + 16]) for i in range(0, len(data), 16)]


def build():
    rng = random.Random(SEED)
    lines = [f"# Written by {GENERATOR}; do not edit.",
             "# Host frames of the three-node ring and what the ring makes of them."]
    kinds = ["bcast", "next", "mcast_a", "previous", "mcast_b", "other", "bcast", "next"]
    for node in range(NODES):
        for index in range(FRAMES):
            kind = kinds[(index + node) % len(kinds)]
            if node == 0 and index == FRAMES - 1:
                kind = "bcast"
            destination = {
                "bcast": BCAST,
                "next": NODE_MAC[(node + 1) % NODES],
                "previous": NODE_MAC[(node + 2) % NODES],
                "mcast_a": MCAST_A,
                "mcast_b": MCAST_B,
                "other": OTHER,
            }[kind]
            vlan = rng.random() < 0.25
            if index == 7:
                size = 1518
            elif node == 0 and index == FRAMES - 1:
                size, vlan = 300, False
            elif index % 5 == 0:
                size = rng.choice([14, 15, 17, 18, 40, 53, 54, 55, 60])
            else:
                size = rng.randrange(61, 300)
            if vlan and size < 18:
                vlan = False
            express = rng.random() < 0.3
            host = host_frame(rng, NODE_MAC[node], destination, size, vlan)
            name = f"{node}_{index}"
            mask = sum(1 << other for other in range(NODES)
                       if other != node and taken(other, destination))
            stop = NODE_MAC.index(destination) if destination in NODE_MAC else -1
            lines.append(f"frame host_{name}")
            lines += hex_lines(host)
            lines.append("end")
            lines.append(f"meta host_{name} express {int(express)}")
            lines.append(f"meta host_{name} to {mask}")
            lines.append(f"meta host_{name} stop {stop}")
            for lan_id, port in ((0, "a"), (1, "b")):
                wire, tag_at = wire_frame(host, NET_ID[node], lan_id, index)
                lines.append(f"frame wire_{name}_{port}")
                lines += hex_lines(wire)
                lines.append("end")
            lines.append(f"frame deliver_{name}")
            lines += hex_lines(delivered(wire, tag_at))
            lines.append("end")
            lines.append(f"meta deliver_{name} vlan {int(tag_at == 16)}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="fail when the file differs from what would be written")
    args = parser.parse_args()
    text = build()
    if args.check:
        with open(OUT_PATH) as handle:
            if handle.read() != text:
                print(f"{OUT_PATH} is stale; run {GENERATOR}")
                return 1
        return 0
    os.makedirs(os.path.dirname(OUT_PATH), exist_ok=True)
    with open(OUT_PATH, "w") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
