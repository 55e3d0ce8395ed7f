#!/usr/bin/env python3
# =============================================================================
# gen_rx_frames.py : receive frame cases for the top-level testbench
# =============================================================================
"""Writes dv/tests/cases/rx_frames.hex with scapy.

Each frame is written from the destination MAC through the FCS, 16 bytes a
line, between 'frame NAME' and 'end'. The testbench changes source MACs and
sequence numbers itself and recomputes the FCS, and it checks its own CRC
against the FCS of every frame here.
"""

import argparse
import os
import struct
import zlib

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
OUT = os.path.join(ROOT, "dv", "tests", "cases", "rx_frames.hex")

GOOSE_DST = "01:0c:cd:01:00:01"
PUBLISHER = "00:30:a7:00:10:01"
HOST_DST = "02:00:00:00:00:10"
PRP_SUFFIX = 0x88FB


# -----------------------------------------------------------------------------
# BER and GOOSE
# -----------------------------------------------------------------------------

def ber_length(size, octets=0):
    """Short form below 128 unless a long form of 'octets' octets is asked for."""
    if octets == 0 and size < 128:
        return bytes([size])
    octets = octets or max(1, (size.bit_length() + 7) // 8)
    return bytes([0x80 | octets]) + size.to_bytes(octets, "big")


def tlv(tag, value, octets=0):
    return bytes([tag]) + ber_length(len(value), octets) + value


def ber_uint(value, width=0):
    """Unsigned INTEGER contents; a width pads with leading zero bytes."""
    body = value.to_bytes(max(1, (value.bit_length() + 8) // 8), "big")
    if width:
        body = value.to_bytes(width, "big")
    return body


def goose_pdu(stnum, sqnum, tal_ms, booleans, long_form=0, wide=False):
    data = b"".join(tlv(0x83, bytes([1 if bit else 0])) for bit in booleans)
    fields = [
        tlv(0x80, b"TBR_IED/LLN0$GO$trip"),
        tlv(0x81, ber_uint(tal_ms, 5 if wide else 0)),
        tlv(0x82, b"TBR_IED/LLN0$trip"),
        tlv(0x83, b"trip"),
        tlv(0x84, struct.pack(">I", 0x5F5E1000) + bytes([0x40, 0x00, 0x00, 0x0A])),
        tlv(0x85, ber_uint(stnum, 5 if wide else 0)),
        tlv(0x86, ber_uint(sqnum, 5 if wide else 0)),
        tlv(0x87, b"\x00"),
        tlv(0x88, ber_uint(1)),
        tlv(0x89, b"\x00"),
        tlv(0x8A, ber_uint(len(booleans))),
        tlv(0xAB, data, long_form),
    ]
    return tlv(0x61, b"".join(fields), long_form)


def goose_payload(appid, pdu):
    return struct.pack(">HHHH", appid, 8 + len(pdu), 0, 0) + pdu


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------

def pad60(frame):
    return frame + bytes(max(0, 60 - len(frame)))


def rct(frame, seq, lan_id):
    """Pad to 60 bytes with the trailer included, then append the RCT."""
    frame = frame + bytes(max(0, 54 - len(frame)))
    header = 18 if frame[12:14] == b"\x81\x00" else 14
    lsdu = len(frame) + 6 - header
    return frame + struct.pack(">HHH", seq, (lan_id << 12) | lsdu, PRP_SUFFIX)


def fcs(frame):
    return frame + struct.pack("<I", zlib.crc32(frame) & 0xFFFFFFFF)


def sized(base, total):
    """Plain frame grown with payload bytes to 'total' bytes, FCS included."""
    filler = bytes((index * 7 + 3) & 0xFF for index in range(total - 4 - len(base)))
    return fcs(base + filler)


def build():
    frames = {}
    pdu = goose_pdu(stnum=1, sqnum=0, tal_ms=2000, booleans=[1, 0, 1, 1])
    goose = bytes(Ether(dst=GOOSE_DST, src=PUBLISHER, type=0x88B8) / Raw(goose_payload(0x0001, pdu)))
    goose_tag = bytes(Ether(dst=GOOSE_DST, src=PUBLISHER) / Dot1Q(prio=4, vlan=5, type=0x88B8) /
                      Raw(goose_payload(0x0002, pdu)))
    wide_pdu = goose_pdu(stnum=0x80000000, sqnum=7, tal_ms=2000, booleans=[1] * 8, long_form=2,
                         wide=True)
    goose_wide = bytes(Ether(dst=GOOSE_DST, src=PUBLISHER, type=0x88B8) /
                       Raw(goose_payload(0x0003, wide_pdu)))
    udp = bytes(Ether(dst=HOST_DST, src="02:00:00:00:00:21") /
                IP(src="192.168.1.21", dst="192.168.1.16") / UDP(sport=4000, dport=5000) /
                Raw(b"tabora receive path"))
    plain = bytes(Ether(dst=HOST_DST, src="02:00:00:00:00:22", type=0x0800))

    frames["goose"] = fcs(pad60(goose))
    frames["goose_tagged"] = fcs(pad60(goose_tag))
    frames["goose_wide"] = fcs(pad60(goose_wide))
    frames["goose_prp"] = fcs(rct(goose, 0x0001, 0xA))
    frames["goose_tagged_prp"] = fcs(rct(goose_tag, 0x0002, 0xA))
    frames["udp"] = fcs(pad60(udp))
    frames["udp_prp"] = fcs(rct(udp, 0x0003, 0xA))
    frames["plain_min"] = sized(plain, 64)
    frames["plain_max"] = sized(plain, 1536)
    frames["plain_runt"] = sized(plain, 63)
    frames["plain_oversize"] = sized(plain, 1537)
    frames["prp_min"] = fcs(rct(plain, 0x0004, 0xA))
    frames["prp_max"] = fcs(rct(sized(plain, 1530)[:-4], 0x0005, 0xA))
    frames["prp_tagged_min"] = fcs(rct(bytes(Ether(dst=HOST_DST, src="02:00:00:00:00:23") /
                                             Dot1Q(prio=2, vlan=100, type=0x0800)), 0x0006, 0xB))
    # suffix present but LSDUsize one short: not a PRP frame
    bad = bytearray(rct(udp, 0x0007, 0xA))
    bad[-3] = (bad[-3] - 1) & 0xFF
    frames["udp_bad_lsdu"] = fcs(bytes(bad))
    for name, frame in frames.items():
        assert len(frame) >= 5, name
    return frames


def write(frames, path, generator="dv/scripts/gen_rx_frames.py"):
    """A frame is bytes, or bytes with a dict of 'meta' lines to go before it."""
    lines = [f"# generated by {generator} with scapy; do not edit"]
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
    parser.add_argument("--out", default=OUT)
    args = parser.parse_args()
    os.makedirs(os.path.dirname(args.out), exist_ok=True)
    write(build(), args.out)


if __name__ == "__main__":
    main()
