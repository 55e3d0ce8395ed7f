#!/usr/bin/env python3
# =============================================================================
# gen_sub_frames.py : subscribed GOOSE frames for the top-level testbench
# =============================================================================
"""Writes dv/tests/cases/sub_frames.hex with scapy.

Every frame is a GOOSE frame of APPID 0x2001 from the destination MAC through
the FCS, without RCT. The dataset has eight booleans and, as element 8, a
structure of three booleans. Lines 'meta NAME KEY VALUE' give the offsets of
the first stNum, sqNum and timeAllowedtoLive value bytes (five-byte fields
with a leading zero) and of each boolean's value byte, so the testbench can
change them and recompute the FCS. The variants cover long-form lengths,
short integers, malformed PDUs and a PDU cut off by the end of the frame.

The frames named nest_* are read with one nested member, index 0 of the
structure at dataset element 0, whose value byte is marked nest0. Their
faults put the header of an element across the end of its parent: a
structure of one byte, and a PDU whose length ends it on the first FCS byte.
"""

import argparse
import os
import struct

from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

from gen_rx_frames import fcs, write

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
OUT = os.path.join(ROOT, "dv", "tests", "cases", "sub_frames.hex")

DST = "01:0c:cd:01:20:01"
SRC = "00:30:a7:00:30:01"
APPID = 0x2001


def length_octets(size, form=0):
    """Shortest form, or a long form with 'form' length octets (1 to 4)."""
    if form == 0 and size < 128:
        return bytes([size])
    if form == 0:
        form = (size.bit_length() + 7) // 8
    return bytes([0x80 | form]) + size.to_bytes(form, "big")


class Tlv:
    """A TLV that remembers where its value starts inside the PDU."""

    def __init__(self, tag, value, form=0, children=None):
        self.tag = tag
        self.value = value
        self.form = form
        self.children = children or []

    def encode(self, base, marks, name=None):
        """Bytes of this TLV placed at 'base'; marks collects value offsets."""
        if self.children:
            body = b""
            header_size = 1 + len(length_octets(self.total_child_size(), self.form))
            for child in self.children:
                body += child.encode(base + header_size + len(body), marks)
            header = bytes([self.tag]) + length_octets(len(body), self.form)
            return header + body
        header = bytes([self.tag]) + length_octets(len(self.value), self.form)
        if getattr(self, "mark", None):
            marks[self.mark] = base + len(header)
        return header + self.value

    def total_child_size(self):
        size = 0
        for child in self.children:
            size += len(child.encode(0, {}))
        return size


def leaf(tag, value, mark=None, form=0):
    node = Tlv(tag, value, form)
    node.mark = mark
    return node


def nested():
    """A structure that holds the nested member as its element 0."""
    return Tlv(0xA2, b"", 0, [leaf(0x83, b"\x01", "nest0")])


def pdu(form=0, ints=5, extra=None, drop=None, member3=None, nested_tag=0xA2, data=None,
        holder=None):
    booleans = [leaf(0x83, bytes([index & 1]), f"bool{index}") for index in range(8)]
    if member3 is not None:
        booleans[3] = member3
    structure = Tlv(nested_tag, b"", 0,
                    [leaf(0x83, b"\x01", "nest0"), leaf(0x84, b"\x03\x00"),
                     leaf(0x83, b"\x00", "nest1"), leaf(0x83, b"\x01", "nest2")])
    if data is None:
        data = booleans + [structure, leaf(0x85, b"\x07")]
    dataset = Tlv(0xAB, b"", form, data)

    def integer(tag, mark, value):
        if ints == 5:
            return leaf(tag, b"\x00" + value.to_bytes(4, "big"), mark)
        return leaf(tag, value.to_bytes(ints, "big"), mark)

    elements = [
        leaf(0x80, b"TBR_PEER/LLN0$GO$sub01"),
        integer(0x81, "tal", 20),
        leaf(0x82, b"TBR_PEER/LLN0$ds01"),
        leaf(0x83, b"sub01"),
        leaf(0x84, struct.pack(">I", 0x5F5E1000) + bytes([0x40, 0, 0, 0x0A])),
        integer(0x85, "st", 1),
        integer(0x86, "sq", 0),
        leaf(0x87, b"\x00"),
        leaf(0x88, b"\x01"),
        leaf(0x89, b"\x00"),
        leaf(0x8A, b"\x0a"),
        dataset,
    ]
    if drop is not None:
        elements = [element for element in elements if element.tag != drop]
    if extra is not None:
        elements.insert(6, extra)
    # a PDU element that holds the nested structure instead of its own value
    for element in elements:
        if element.tag == holder:
            element.children = [nested()]
    return Tlv(0x61, b"", form, elements)


def frame_of(root, tagged=False, cut=0, ethertype=0x88B8, raw_pdu=None):
    marks = {}
    head = 26 if tagged else 22
    body = raw_pdu if raw_pdu is not None else root.encode(head, marks)
    goose = struct.pack(">HHHH", APPID, 8 + len(body), 0, 0) + body
    if tagged:
        frame = bytes(Ether(dst=DST, src=SRC) / Dot1Q(prio=4, vlan=20, type=ethertype) /
                      Raw(goose))
    else:
        frame = bytes(Ether(dst=DST, src=SRC, type=ethertype) / Raw(goose))
    if cut:
        frame = frame[:-cut]
    frame = frame + bytes(max(0, 60 - len(frame)))
    return fcs(frame), marks


def build():
    cases = {}
    cases["sub_base"] = frame_of(pdu())
    cases["sub_tagged"] = frame_of(pdu(), tagged=True)
    for form in range(1, 5):
        cases[f"sub_long{form}"] = frame_of(pdu(form=form))
    cases["sub_short_ints"] = frame_of(pdu(ints=1))
    # malformed PDUs
    cases["bad_int_wide"] = frame_of(pdu(extra=leaf(0x85, bytes(6))))
    cases["bad_twice"] = frame_of(pdu(extra=leaf(0x86, b"\x00\x00\x00\x00\x05")))
    cases["bad_missing"] = frame_of(pdu(drop=0x86))
    cases["bad_member"] = frame_of(pdu(member3=leaf(0x84, b"\x03\x00")))
    cases["bad_structure"] = frame_of(pdu(nested_tag=0x82))
    # the PDU claims 40 bytes more than the frame holds
    root = pdu()
    encoded = root.encode(22, {})
    header = 1 + len(length_octets(len(encoded) - 2))
    stretched = bytes([0x61, 0x81, len(encoded) - header + 40]) + encoded[header:]
    assert len(encoded) - header + 40 < 256
    cases["cut_pdu"] = frame_of(None, raw_pdu=stretched)
    # the frame ends in the middle of the dataset
    cases["cut_frame"] = frame_of(pdu(), cut=30)
    cases["bad_ethertype"] = frame_of(pdu(), ethertype=0x88B9)
    # a negative stNum: one octet with the sign bit set
    negative = pdu(ints=1)
    for element in negative.children:
        if element.tag == 0x85:
            element.value = b"\x80"
    cases["bad_negative"] = frame_of(negative)
    # an indefinite length inside the PDU
    root = pdu()
    encoded = bytearray(root.encode(22, {}))
    index = encoded.index(b"\x82\x12TBR_PEER")
    encoded[index + 1] = 0x80
    cases["bad_indefinite"] = frame_of(None, raw_pdu=bytes(encoded))
    cases.update(nested_cases())
    return cases


def nested_cases():
    cases = {}
    tail = [leaf(0x83, b"\x00"), leaf(0x83, b"\x01")]
    cases["nest_good"] = frame_of(pdu(data=[nested()] + tail))
    # the dataset tag of the configuration selects the PDU element 0x87 or 0x88
    cases["nest_in_87"] = frame_of(pdu(data=tail, holder=0x87))
    cases["nest_in_88"] = frame_of(pdu(data=tail, holder=0x88))
    # a structure of one byte that holds only the identifier of its element,
    # followed by a boolean (0x83, a long-form length octet) or by an element
    # whose identifier 0x04 reads as a short-form length
    cases["nest_hdr_out"] = frame_of(pdu(data=[leaf(0xA2, b"\x83")] + tail))
    cases["nest_hdr_out_short"] = frame_of(pdu(data=[leaf(0xA2, b"\x83"), leaf(0x04, b"\x00")]))
    # the PDU length ends the PDU on the first FCS byte, where the walker
    # meets the header of one more element
    encoded = pdu(data=[nested()] + tail).encode(22, {})
    assert encoded[1] < 0x7F and 22 + len(encoded) >= 60
    stretched = bytes([0x61, encoded[1] + 1]) + encoded[2:]
    cases["nest_pdu_into_fcs"] = frame_of(None, raw_pdu=stretched)
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=OUT)
    args = parser.parse_args()
    os.makedirs(os.path.dirname(args.out), exist_ok=True)
    write(build(), args.out, "dv/scripts/gen_sub_frames.py")


if __name__ == "__main__":
    main()
