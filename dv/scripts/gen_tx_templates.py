#!/usr/bin/env python3
# =============================================================================
# gen_tx_templates.py : GOOSE publication templates for the top-level testbench
# =============================================================================
"""Writes dv/tests/cases/tx_templates.hex with scapy.

Each template runs from the destination MAC through the end of the GOOSE PDU,
without pad, RCT or FCS. The counter and time-allowed-to-live fields are five
bytes wide with a leading zero byte, the T field eight bytes, all zero here,
because the block writes them. Lines 'meta NAME KEY VALUE' give the byte offset
of the first value byte of each field.
"""

import argparse
import os
import struct

from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

from gen_rx_frames import tlv, write

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
OUT = os.path.join(ROOT, "dv", "tests", "cases", "tx_templates.hex")


def template(index, booleans, tagged=False, name_size=20):
    """Returns the template bytes and the offsets of its patched fields."""
    gocb = (b"TBR_IED/LLN0$GO$pub%02d" % index).ljust(name_size, b"_")
    data = b"".join(tlv(0x83, bytes([bit & 1])) for bit in booleans)
    parts = [
        tlv(0x80, gocb),
        tlv(0x81, bytes(5)),
        tlv(0x82, b"TBR_IED/LLN0$ds%02d" % index),
        tlv(0x83, b"pub%02d" % index),
        tlv(0x84, bytes(8)),
        tlv(0x85, bytes(5)),
        tlv(0x86, bytes(5)),
        tlv(0x87, b"\x00"),
        tlv(0x88, b"\x01"),
        tlv(0x89, b"\x00"),
        tlv(0x8A, bytes([len(booleans)]) if len(booleans) < 128 else bytes([0, len(booleans)])),
        tlv(0xAB, data),
    ]
    pdu = tlv(0x61, b"".join(parts))
    appid = 0x1000 + index
    goose = struct.pack(">HHHH", appid, 8 + len(pdu), 0, 0) + pdu
    dst = "01:0c:cd:01:%02x:%02x" % (index >> 8, index & 0xFF)
    src = "00:30:a7:00:20:%02x" % index
    if tagged:
        frame = bytes(Ether(dst=dst, src=src) / Dot1Q(prio=4, vlan=10, type=0x88B8) / Raw(goose))
    else:
        frame = bytes(Ether(dst=dst, src=src, type=0x88B8) / Raw(goose))

    # offsets of the first value byte behind each tag and length
    body = b"".join(parts)
    assert frame.endswith(body)
    offsets = {}
    position = len(frame) - len(body)
    for part in parts:
        tag = part[0]
        value_start = position + 1 + len(ber_length_of(part))
        if tag == 0x81:
            offsets["off_tal"] = value_start + 1
        elif tag == 0x84:
            offsets["off_t"] = value_start
        elif tag == 0x85:
            offsets["off_stnum"] = value_start + 1
        elif tag == 0x86:
            offsets["off_sqnum"] = value_start + 1
        position += len(part)
    return frame, offsets


def ber_length_of(part):
    """The length octets of a TLV."""
    first = part[1]
    if first < 0x80:
        return part[1:2]
    return part[1:2 + (first & 0x7F)]


def build():
    templates = {}
    templates["tpl_small"] = template(0, [1, 0, 1, 1])
    templates["tpl_tagged"] = template(1, [1] * 8, tagged=True)
    templates["tpl_medium"] = template(2, [index & 1 for index in range(32)], name_size=40)
    templates["tpl_large"] = template(3, [index % 3 == 0 for index in range(64)], name_size=64)
    # grow the large one to the 512-byte limit with a longer control block name;
    # the length octets grow with it, so step back until it fits
    frame, _ = templates["tpl_large"]
    name_size = 64 + 512 - len(frame)
    while len(template(3, [index % 3 == 0 for index in range(64)], name_size=name_size)[0]) > 512:
        name_size -= 1
    templates["tpl_large"] = template(3, [index % 3 == 0 for index in range(64)],
                                      name_size=name_size)
    for name, (frame, offsets) in templates.items():
        assert len(frame) <= 512, name
        for key in ("off_stnum", "off_sqnum", "off_tal"):
            assert frame[offsets[key] - 1] == 0, (name, key)
    return templates


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=OUT)
    args = parser.parse_args()
    os.makedirs(os.path.dirname(args.out), exist_ok=True)
    templates = build()
    assert all(len(frame) <= 512 for frame, _ in templates.values())
    write(templates, args.out, "dv/scripts/gen_tx_templates.py")


if __name__ == "__main__":
    main()
