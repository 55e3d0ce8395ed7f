#!/usr/bin/env python3
# =============================================================================
# gen_vlan_frames.py : PRP trailers against the VLAN tag of the frame
# =============================================================================
"""Writes dv/tests/cases/rx_vlan_frames.hex with scapy.

Every frame carries a PRP trailer with LanId A. The frames named '_wrong'
carry the LSDUsize of the other tag rule (L - 18 on a tagged frame, L - 22 on
an untagged one), so they are not PRP frames. The frames named '_right' are
the same frames with the LSDUsize of their own rule. The format is that of
rx_frames.hex.
"""

import argparse
import os
import struct

from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

from gen_rx_frames import fcs, write

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
OUT = os.path.join(ROOT, "dv", "tests", "cases", "rx_vlan_frames.hex")

HOST_DST = "02:00:00:00:00:10"
PRP_SUFFIX = 0x88FB
LAN_A = 0xA


def trailer(frame, seq, lsdu):
    return frame + struct.pack(">HHH", seq, (LAN_A << 12) | lsdu, PRP_SUFFIX)


def body(tagged, source, payload):
    if tagged:
        frame = Ether(dst=HOST_DST, src=source) / Dot1Q(prio=3, vlan=10, type=0x0800)
    else:
        frame = Ether(dst=HOST_DST, src=source, type=0x0800)
    return bytes(frame / Raw(payload))


def pair(frames, name, tagged, source, seq, payload_size):
    """One frame with the LSDUsize of each rule, the length L with FCS."""
    payload = bytes((index * 13 + seq) & 0xFF for index in range(payload_size))
    frame = body(tagged, source, payload)
    length = len(frame) + 6 + 4
    own = length - (22 if tagged else 18)
    other = length - (18 if tagged else 22)
    frames[f"{name}_right"] = fcs(trailer(frame, seq, own))
    frames[f"{name}_wrong"] = fcs(trailer(frame, seq, other))


def build():
    frames = {}
    # minimum sizes: 68 bytes tagged, 64 bytes untagged
    pair(frames, "vlan_tagged_min", True, "02:00:00:00:07:01", 0x0101, 40)
    pair(frames, "vlan_plain_min", False, "02:00:00:00:07:02", 0x0102, 40)
    pair(frames, "vlan_tagged_mid", True, "02:00:00:00:07:03", 0x0103, 203)
    pair(frames, "vlan_plain_mid", False, "02:00:00:00:07:04", 0x0104, 301)
    pair(frames, "vlan_tagged_max", True, "02:00:00:00:07:05", 0x0105, 1500)
    pair(frames, "vlan_plain_max", False, "02:00:00:00:07:06", 0x0106, 1500)
    for name, frame in frames.items():
        assert 64 <= len(frame) <= 1536, (name, len(frame))
    return frames


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=OUT)
    args = parser.parse_args()
    os.makedirs(os.path.dirname(args.out), exist_ok=True)
    write(build(), args.out, "dv/scripts/gen_vlan_frames.py")


if __name__ == "__main__":
    main()
