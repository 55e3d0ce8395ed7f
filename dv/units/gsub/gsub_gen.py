#!/usr/bin/env python3
# =============================================================================
# gsub_gen.py : GOOSE test frames and expected walk results
# =============================================================================
"""Builds the GOOSE frames of the tbr_gsub tests with scapy, walks each one
with a reference walker written from the unit specification, and writes the
frames, the subscription configurations, the expected results and an index of
frame groups into dv/tests/cases/. Every output file is generated: change this
script and run it again instead of editing them.

    python3 dv/units/gsub/gsub_gen.py
"""

import os
import random
import struct
import zlib

from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
OUT = os.path.join(ROOT, "dv", "tests", "cases")

GOOD, MALFORMED, CUT = 0, 1, 2
OUTCOME_NAME = {GOOD: "good", MALFORMED: "malformed", CUT: "cut"}

# =============================================================================
# BER encoding
# =============================================================================


def enc_len(length, form=None):
    """Length octets: minimal by default, 'L1'..'L4' long form with that many
    octets, 'indef' the indefinite form, 'L5' a five-octet long form."""
    if form is None:
        if length < 0x80:
            return bytes([length])
        octets = (length.bit_length() + 7) // 8
        return bytes([0x80 | octets]) + length.to_bytes(octets, "big")
    if form == "indef":
        return b"\x80"
    count = int(form[1:])
    return bytes([0x80 | count]) + length.to_bytes(count, "big")


def tlv(tag, value, form=None):
    return bytes([tag]) + enc_len(len(value), form) + value


def ber_uint(value, width=None):
    """Non-negative INTEGER contents, minimal unless a width is forced."""
    if width is None:
        width = max(1, (value.bit_length() + 8) // 8)
    return value.to_bytes(width, "big")


def boolean(value):
    return tlv(0x83, b"\xff" if value else b"\x00")


def structure(elements, form=None):
    return tlv(0xA2, b"".join(elements), form)


def bitstring(bits=0x0000):
    return tlv(0x84, b"\x06" + bits.to_bytes(2, "big"))


def integer(value):
    return tlv(0x85, value.to_bytes(4, "big", signed=True))


def utctime(stamp=0x5F5E1000_00000018):
    return tlv(0x91, stamp.to_bytes(8, "big"))


def goose_pdu(st, sq, tal, all_data, *, pdu_tag=0x61, data_tag=0xAB, forms=None,
              widths=None, fields=None, extra=b"", gocb="TBRIED1LD0/LLN0$GO$gcb1",
              datset="TBRIED1LD0/LLN0$DS1", goid="TBR_GO1"):
    """A goosePdu. forms maps 'pdu', 'data', 'gocb', 'tal', 'st', 'sq' to a
    length form; widths forces INTEGER widths; fields replaces the element list
    (a list of (name, bytes)) when given."""
    forms = forms or {}
    widths = widths or {}
    data_bytes = b"".join(all_data)
    elems = [
        ("gocb", tlv(0x80, gocb.encode(), forms.get("gocb"))),
        ("tal", tlv(0x81, ber_uint(tal, widths.get("tal")), forms.get("tal"))),
        ("datset", tlv(0x82, datset.encode())),
        ("goid", tlv(0x83, goid.encode())),
        ("t", tlv(0x84, bytes(8))),
        ("st", tlv(0x85, ber_uint(st, widths.get("st")), forms.get("st"))),
        ("sq", tlv(0x86, ber_uint(sq, widths.get("sq")), forms.get("sq"))),
        ("sim", tlv(0x87, b"\x00")),
        ("confrev", tlv(0x88, b"\x01")),
        ("ndscom", tlv(0x89, b"\x00")),
        ("nds", tlv(0x8A, ber_uint(len(all_data)))),
        ("data", tlv(data_tag, data_bytes, forms.get("data"))),
    ]
    if fields is not None:
        elems = fields(dict(elems), elems)
    body = b"".join(e for _, e in elems) + extra
    return tlv(pdu_tag, body, forms.get("pdu"))


def build_frame(pdu, *, vlan=None, prp=None, etype=0x88B8, appid=0x3001, cut=None,
                dst="01:0c:cd:01:00:10", src="00:1b:2c:3d:4e:5f"):
    """Ethernet frame from scapy with the FCS appended: vlan is (vid, pcp),
    prp a sequence number for a redundancy trailer, cut the byte count kept
    before the FCS is computed."""
    header = struct.pack(">HHHH", appid, 8 + len(pdu), 0, 0)
    if vlan is not None:
        pkt = Ether(dst=dst, src=src, type=0x8100) / Dot1Q(vlan=vlan[0], prio=vlan[1], type=etype)
    else:
        pkt = Ether(dst=dst, src=src, type=etype)
    payload = header + pdu
    if prp is not None:
        body_len = len(payload)
        minimum = 46 - (4 if vlan else 0) - 6
        if body_len < minimum:
            payload += bytes(minimum - body_len)
        lsdu = len(payload) + 6
        payload += struct.pack(">HHH", prp & 0xFFFF, (0xA << 12) | lsdu, 0x88FB)
    raw = bytes(pkt / Raw(load=payload))
    if len(raw) < 60:
        raw += bytes(60 - len(raw))
    if cut is not None:
        raw = raw[:cut]
    return raw + struct.pack("<I", zlib.crc32(raw) & 0xFFFFFFFF)


# =============================================================================
# Configurations
# =============================================================================


def pos(element, inner=None):
    if inner is None:
        return element & 0xFF
    return 0x8000 | ((inner & 0x7F) << 8) | (element & 0xFF)


CONFIGS = {}


def config(cid, members, *, enable=True, pdu_tag=0x61, data_tag=0xAB):
    CONFIGS[cid] = {"enable": enable, "pdu_tag": pdu_tag, "data_tag": data_tag,
                    "members": list(members)}


(C_BASIC, C_NESTED, C_FULL, C_SPARSE, C_ALTTAG, C_NONE, C_SEQ, C_MISORDER, C_OFF, C_NEST0,
 C_TAG87, C_TAG88) = range(12)

config(C_BASIC, [pos(i) for i in range(8)])
config(C_NESTED, [pos(0), pos(1, 0), pos(1, 2), pos(2, 0), pos(2, 1), pos(3), pos(5, 1),
                  pos(6), pos(7, 3)])
config(C_FULL, [pos(i) for i in range(32)])
config(C_SPARSE, [pos(3), pos(10), pos(100), pos(130, 1), pos(200), pos(255)])
config(C_ALTTAG, [pos(0), pos(2)], pdu_tag=0x62, data_tag=0xAC)
config(C_NONE, [])
config(C_SEQ, [pos(i) for i in range(4)])
config(C_MISORDER, [pos(5), pos(2)])
config(C_OFF, [pos(0)], enable=False)
config(C_NEST0, [pos(0, 0)])
config(C_TAG87, [pos(0, 0)], data_tag=0x87)
config(C_TAG88, [pos(0, 0)], data_tag=0x88)


def nested_data(bits):
    """Dataset matching C_NESTED, members from the low bits of bits."""
    b = [(bits >> i) & 1 for i in range(9)]
    return [
        boolean(b[0]),
        structure([boolean(b[1]), bitstring(), boolean(b[2]), utctime()]),
        structure([boolean(b[3]), boolean(b[4])]),
        boolean(b[5]),
        integer(-5),
        structure([structure([boolean(1)]), boolean(b[6])]),
        boolean(b[7]),
        structure([bitstring(), utctime(), integer(7), boolean(b[8]), boolean(0)]),
    ]


def flat_data(bits, count):
    return [boolean((bits >> i) & 1) for i in range(count)]


def sparse_data(bits):
    elems = []
    want = {3: 0, 10: 1, 100: 2, 200: 4, 255: 5}
    for idx in range(260):
        if idx in want:
            elems.append(boolean((bits >> want[idx]) & 1))
        elif idx == 130:
            elems.append(structure([integer(idx), boolean((bits >> 3) & 1)]))
        elif idx % 7 == 0:
            elems.append(bitstring(idx))
        else:
            elems.append(boolean(idx & 1))
    return elems


# =============================================================================
# Reference walker, written from the specification
# =============================================================================


class Malformed(Exception):
    pass


class Cut(Exception):
    pass


def walk(frame, cfg):
    """Outcome, stNum, sqNum, TAL and dataset bits of a frame (FCS included)
    for a subscribed, enabled configuration."""
    n = len(frame)

    def byte(i):
        if i >= n:
            raise Cut()
        return frame[i]

    def length(i, end=None):
        """Length octets from i, each before the parent's end when one is
        given: a header that does not fit puts the element's end beyond it."""
        def octet(k):
            if end is not None and k >= end:
                raise Malformed()
            return byte(k)
        first = octet(i)
        i += 1
        if first < 0x80:
            return first, i
        if first == 0x80 or first > 0x84:
            raise Malformed()
        value = 0
        for _ in range(first & 0x7F):
            value = (value << 8) | octet(i)
            i += 1
        return value, i

    members = cfg["members"]
    count = len(members)
    state = {"j": 0, "bits": 0}

    def member():
        if state["j"] >= count:
            return None
        m = members[state["j"]]
        return {"element": m & 0xFF, "nested": bool(m & 0x8000), "inner": (m >> 8) & 0x7F}

    def header(i, parent_end):
        tag = byte(i)
        if tag & 0x1F == 0x1F:
            raise Malformed()
        size, i = length(i + 1, parent_end)
        if i + size > parent_end:
            raise Malformed()
        return tag, size, i

    def take_bool(tag, size, i):
        if tag != 0x83 or size != 1:
            raise Malformed()
        if byte(i):
            state["bits"] |= 1 << state["j"]
        state["j"] += 1

    def walk_structure(i, end, top):
        idx = 0
        while True:
            if i == end:
                m = member()
                if m and m["nested"] and m["element"] == top:
                    raise Malformed()
                return
            tag, size, i = header(i, end)
            e, idx = idx, min(idx + 1, 255)
            m = member()
            if m and m["nested"] and m["element"] == top and m["inner"] == e:
                take_bool(tag, size, i)
            elif m and m["nested"] and m["element"] == top and m["inner"] < e:
                raise Malformed()
            i += size

    def walk_dataset(i, end):
        idx = 0
        while True:
            if i == end:
                if member():
                    raise Malformed()
                return
            tag, size, i = header(i, end)
            e, idx = idx, min(idx + 1, 511)
            m = member()
            if m and m["element"] == e:
                if not m["nested"]:
                    take_bool(tag, size, i)
                elif tag & 0x20:
                    walk_structure(i, i + size, e)
                else:
                    raise Malformed()
            elif m and m["element"] < e:
                raise Malformed()
            i += size

    # Ethernet and GOOSE header
    etype = (frame[12] << 8) | frame[13]
    start = 22
    if etype == 0x8100:
        etype = (frame[16] << 8) | frame[17]
        start = 26
    if etype != 0x88B8:
        return (MALFORMED, 0, 0, 0, 0)

    try:
        if byte(start) != cfg["pdu_tag"]:
            return (MALFORMED, 0, 0, 0, 0)
        size, i = length(start + 1)
    except Malformed:
        return (MALFORMED, 0, 0, 0, 0)
    except Cut:
        return (CUT, 0, 0, 0, 0)
    pdu_end = i + size
    if pdu_end > n - 4:
        return (CUT, 0, 0, 0, 0)

    values = {}
    try:
        data_seen = False
        while i != pdu_end:
            tag, size, i = header(i, pdu_end)
            if tag in (0x81, 0x85, 0x86):
                if tag in values or size == 0 or size > 5:
                    raise Malformed()
                first = byte(i)
                if (size == 5 and first != 0) or (size < 5 and first & 0x80):
                    raise Malformed()
                value = 0
                for k in range(size):
                    value = (value << 8) | byte(i + k)
                values[tag] = value & 0xFFFFFFFF
            elif tag == cfg["data_tag"] and not data_seen:
                walk_dataset(i, i + size)
                data_seen = True
            i += size
        if len(values) != 3 or member():
            raise Malformed()
    except Malformed:
        return (MALFORMED, 0, 0, 0, 0)
    except Cut:
        return (CUT, 0, 0, 0, 0)
    return (GOOD, values[0x85], values[0x86], values[0x81], state["bits"])


# =============================================================================
# Frame table
# =============================================================================

FRAMES = []
GROUPS = []


def add(frame, cid, *, sub_valid=True, note=""):
    cfg = CONFIGS[cid]
    subscribed = sub_valid and cfg["enable"]
    result = walk(frame, cfg) if subscribed else (GOOD, 0, 0, 0, 0)
    FRAMES.append({"bytes": frame, "cfg": cid, "sub_valid": sub_valid,
                   "subscribed": subscribed, "result": result, "note": note})
    return len(FRAMES) - 1


def group(name):
    GROUPS.append((name, len(FRAMES)))


def basic(st, sq, tal, bits, **kw):
    frame_kw = {k: kw.pop(k) for k in ("vlan", "prp", "etype", "cut") if k in kw}
    return build_frame(goose_pdu(st, sq, tal, flat_data(bits, 8), **kw), **frame_kw)


def build(rng):
    # ---- walker coverage ----------------------------------------------------
    group("WALK")
    for k in range(6):
        add(basic(k + 1, k, 2000 + k, rng.getrandbits(8)), C_BASIC, note="basic")
    add(basic(7, 3, 100, 0xA5, vlan=(5, 4)), C_BASIC, note="vlan")
    add(basic(7, 4, 100, 0x5A, prp=1234), C_BASIC, note="prp trailer")
    add(basic(7, 5, 100, 0x3C, vlan=(100, 6), prp=77), C_BASIC, note="vlan and prp")
    add(basic(0xFFFFFFFF, 0xFFFFFFFF, 2097151, 0xFF), C_BASIC, note="5-byte integers")
    add(basic(0x80000000, 0x7FFFFFFF, 0xFFFFFFFF, 0x01), C_BASIC, note="tal above clamp")
    add(basic(0, 0, 0, 0x80), C_BASIC, note="zero values")
    add(basic(3, 2, 1000, 0x11, widths={"st": 5, "sq": 5, "tal": 5}), C_BASIC,
        note="leading zero byte on every counter")
    add(basic(3, 2, 1000, 0x11, widths={"st": 4, "sq": 2}), C_BASIC, note="non-minimal integers")

    # long-form lengths of one to four octets at every level
    for form in ("L1", "L2", "L3", "L4"):
        add(basic(9, 1, 500, 0x96, forms={"pdu": form}), C_BASIC, note="pdu length " + form)
        add(basic(9, 2, 500, 0x69, forms={"data": form}), C_BASIC, note="data length " + form)
        add(basic(9, 3, 500, 0x0F, forms={"gocb": form, "st": form}), C_BASIC,
            note="field lengths " + form)
    long_bool = [tlv(0x83, b"\x01", "L4")] + flat_data(0xFE, 8)[1:]
    add(build_frame(goose_pdu(9, 4, 500, long_bool)), C_BASIC, note="member length L4")

    # nested members
    for bits in (0x000, 0x1FF, 0x0AA, 0x155, 0x123):
        add(build_frame(goose_pdu(20, bits, 3000, nested_data(bits))), C_NESTED, note="nested")
    add(build_frame(goose_pdu(21, 0, 3000, nested_data(0x1FF), forms={"data": "L3"}), vlan=(1, 1)),
        C_NESTED, note="nested, long data length")

    # 32 members, sparse members in a long dataset, other tags, no members
    for bits in (0xFFFFFFFF, 0x00000000, 0xDEADBEEF):
        add(build_frame(goose_pdu(30, 1, 800, flat_data(bits, 32))), C_FULL, note="32 members")
    for bits in (0x3F, 0x15, 0x2A):
        add(build_frame(goose_pdu(31, 1, 800, sparse_data(bits))), C_SPARSE, note="sparse")
    add(build_frame(goose_pdu(32, 1, 800, [boolean(1), boolean(0), boolean(1)], pdu_tag=0x62,
                              data_tag=0xAC)), C_ALTTAG, note="other tags")
    add(build_frame(goose_pdu(32, 1, 800, [boolean(1)], data_tag=0xAC)), C_BASIC,
        note="default config, other dataset tag: members missing")
    add(build_frame(goose_pdu(33, 1, 800, flat_data(0x3, 2))), C_NONE, note="no members")
    add(basic(34, 1, 800, 0xF0, extra=tlv(0xAB, flat_data(0, 8)[0]) + tlv(0x8C, b"\x01\x02")),
        C_BASIC, note="second dataset and unknown element after it")

    def reorder(d, e):
        return [(k, v) for k, v in e if k != "tal"] + [("tal", d["tal"])]
    add(basic(35, 1, 800, 0x81, fields=reorder), C_BASIC, note="tal last")

    # malformed
    def mal(note, frame, cid=C_BASIC):
        idx = add(frame, cid, note=note)
        assert FRAMES[idx]["result"][0] == MALFORMED, note

    mal("pdu length indefinite", basic(1, 1, 1, 0, forms={"pdu": "indef"}))
    mal("pdu length five octets", basic(1, 1, 1, 0, forms={"pdu": "L5"}))
    mal("data length indefinite", basic(1, 1, 1, 0, forms={"data": "indef"}))
    mal("field length five octets", basic(1, 1, 1, 0, forms={"gocb": "L5"}))
    mal("wrong pdu tag", basic(1, 1, 1, 0, pdu_tag=0x60))
    mal("not goose", basic(1, 1, 1, 0, etype=0x88B9))
    mal("not goose, vlan", basic(1, 1, 1, 0, etype=0x0800, vlan=(2, 0)))
    mal("stnum six bytes", basic(1, 1, 1, 0, widths={"st": 6}))
    mal("sqnum five bytes, first not zero", build_frame(goose_pdu(1, 1, 1, flat_data(0, 8),
        fields=lambda d, e: [(k, v if k != "sq" else tlv(0x86, b"\x01\x00\x00\x00\x00")) for k, v in e])))
    mal("negative tal", build_frame(goose_pdu(1, 1, 1, flat_data(0, 8),
        fields=lambda d, e: [(k, v if k != "tal" else tlv(0x81, b"\xff\xff")) for k, v in e])))
    mal("negative four-byte stnum", build_frame(goose_pdu(1, 1, 1, flat_data(0, 8),
        fields=lambda d, e: [(k, v if k != "st" else tlv(0x85, b"\x80\x00\x00\x01")) for k, v in e])))
    mal("empty sqnum", build_frame(goose_pdu(1, 1, 1, flat_data(0, 8),
        fields=lambda d, e: [(k, v if k != "sq" else tlv(0x86, b"")) for k, v in e])))
    mal("second stnum", build_frame(goose_pdu(1, 1, 1, flat_data(0, 8),
        fields=lambda d, e: e + [("st2", tlv(0x85, b"\x02"))])))
    mal("missing sqnum", build_frame(goose_pdu(1, 1, 1, flat_data(0, 8),
        fields=lambda d, e: [(k, v) for k, v in e if k != "sq"])))
    mal("missing tal", build_frame(goose_pdu(1, 1, 1, flat_data(0, 8),
        fields=lambda d, e: [(k, v) for k, v in e if k != "tal"])))
    mal("member not boolean", build_frame(goose_pdu(1, 1, 1,
        [integer(1)] + flat_data(0, 8)[1:])))
    mal("member boolean of two bytes", build_frame(goose_pdu(1, 1, 1,
        flat_data(0, 3) + [tlv(0x83, b"\x00\x01")] + flat_data(0, 4))))
    mal("member is a structure", build_frame(goose_pdu(1, 1, 1,
        flat_data(0, 2) + [structure([boolean(1)])] + flat_data(0, 5))))
    mal("dataset too short", build_frame(goose_pdu(1, 1, 1, flat_data(0xFF, 7))))
    mal("no dataset", build_frame(goose_pdu(1, 1, 1, flat_data(0, 8),
        fields=lambda d, e: [(k, v) for k, v in e if k != "data"])))
    mal("element overruns dataset", build_frame(goose_pdu(1, 1, 1,
        flat_data(0, 7) + [b"\x83\x05\x00"])))
    mal("element overruns pdu", build_frame(goose_pdu(1, 1, 1, flat_data(0, 8),
        extra=b"\x8c\x7f\x00")))
    mal("high tag number", build_frame(goose_pdu(1, 1, 1, flat_data(0, 8),
        extra=b"\x9f\x21\x01\x00")))
    nd = nested_data(0x1FF)
    nd[1] = boolean(1)
    mal("nested member in a primitive element", build_frame(goose_pdu(1, 1, 1, nd)), C_NESTED)
    nd = nested_data(0x1FF)
    nd[7] = structure([bitstring(), utctime()])
    mal("nested member missing in its structure", build_frame(goose_pdu(1, 1, 1, nd)), C_NESTED)
    nd = nested_data(0x1FF)
    nd[2] = structure([boolean(1), integer(3)])
    mal("nested member not boolean", build_frame(goose_pdu(1, 1, 1, nd)), C_NESTED)
    mal("members out of order", basic(1, 1, 1, 0xFF), C_MISORDER)

    # cut off: frames truncated with a fresh FCS, and a PDU longer than the frame
    for keep in (24, 30, 45, 80, 120):
        idx = add(basic(40, 1, 900, 0x77, cut=keep), C_BASIC, note="cut at %d" % keep)
        assert FRAMES[idx]["result"][0] == CUT, keep
    idx = add(build_frame(goose_pdu(40, 2, 900, flat_data(0x77, 8), extra=bytes(3))[:-3]),
              C_BASIC, note="pdu length beyond frame")
    assert FRAMES[idx]["result"][0] == CUT

    # not walked
    add(basic(50, 1, 900, 0xFF), C_OFF, note="subscription disabled")
    add(basic(51, 1, 900, 0xFF), C_BASIC, sub_valid=False, note="no subscription")

    # ---- element headers at the end of their parent (C_NEST0, C_TAG87/88) ----
    # Each case is followed by a good frame of its configuration.
    group("HEADER")

    def expect(note, frame, cid, outcome):
        idx = add(frame, cid, note=note)
        assert FRAMES[idx]["result"][0] == outcome, note

    def first_fcs(make, want):
        """make(k) for the first k whose first FCS byte passes want."""
        for k in range(4096):
            frame = make(k)
            if want(frame[-4]):
                return frame
        raise AssertionError("no frame with the FCS byte wanted")

    sq = iter(range(1, 100))

    def nest0_good():
        expect("nested member, good", build_frame(goose_pdu(80, next(sq), 700,
               [structure([boolean(1)]), boolean(0)])), C_NEST0, GOOD)

    nest0_good()
    for note, head in (("structure holds only a tag", b"\xa2\x01\x83"),
                       ("length octet count outside the structure", b"\xa2\x02\x83\x81"),
                       ("second length octet outside the structure", b"\xa2\x03\x83\x82\x00")):
        expect(note, build_frame(goose_pdu(80, 0, 700, [head, boolean(1)])), C_NEST0, MALFORMED)
        nest0_good()
    expect("tag is the last byte of the dataset", build_frame(goose_pdu(80, 0, 700,
           [structure([boolean(1)]), b"\x83"])), C_NEST0, MALFORMED)
    nest0_good()
    expect("tag is the last byte of the pdu, long length form in the fcs",
           first_fcs(lambda k: build_frame(goose_pdu(81, k, 700, [structure([boolean(1)])],
                                                     extra=b"\x8c")),
                     lambda fcs: fcs == 0x84), C_NEST0, MALFORMED)
    nest0_good()
    expect("pdu ends one byte into the fcs, last tag on the first fcs byte",
           first_fcs(lambda k: build_frame(goose_pdu(82, k, 700, [structure([boolean(1)])],
                                                     extra=b"\x00")[:-1]),
                     lambda fcs: fcs & 0x1F != 0x1F), C_NEST0, CUT)
    nest0_good()

    # the dataset tag selects sim (0x87) or confRev (0x88), one-byte elements
    for cid, tag, name in ((C_TAG87, 0x87, "sim"), (C_TAG88, 0x88, "confrev")):
        expect("dataset tag %02x selects a one-byte element" % tag,
               build_frame(goose_pdu(83, 0, 700, [structure([boolean(1)])])), cid, MALFORMED)
        expect("dataset tag %02x, good" % tag,
               build_frame(goose_pdu(83, 1, 700, [structure([boolean(1)])], data_tag=tag,
                                     fields=lambda d, e, n=name: [(k, v) for k, v in e if k != n])),
               cid, GOOD)

    # ---- supervision sequence for one subscription (C_SEQ) ---------------------
    group("SEQ")
    M = 0xFFFFFFFF
    script = [
        (1, 0, "first"), (1, 1, "next copy"), (1, 2, "next copy"), (1, 2, "exact repeat"),
        (2, 0, "new state"), (2, 1, "next"), (2, 3, "sq gap"), (2, 4, "next"),
        (4, 0, "st gap"), (4, 1, "next"), (3, 7, "st backwards"), (5, 0, "new state"),
        (5, M - 1, "sq jump"), (5, M, "next"), (5, 0, "sq wrap to 0"), (5, M, "sq backwards"),
        (5, 1, "sq wrap to 1"), (5, 2, "next"), (M - 1, 0, "st jump"), (M, 0, "new state"),
        (0, 0, "st wrap to 0"), (0, 1, "next"), (M, 5, "st backwards"), (1, 0, "st wrap to 1"),
        (1, 1, "next"), (2, 1, "new state without sq 0"), (3, 0, "new state"), (3, 0, "repeat"),
    ]
    for k, (st, sq, note) in enumerate(script):
        add(build_frame(goose_pdu(st, sq, 1000 + k, flat_data(st * 3 + sq, 4))), C_SEQ, note=note)

    # ---- line-rate traffic: 16 streams of 8 frames (C_SEQ) ---------------------
    group("STREAM")
    for stream in range(16):
        st = 100 * stream + 1
        for k in range(8):
            if k in (3, 6):
                st += 1
                sq = 0
            else:
                sq = k
            bits = rng.getrandbits(4)
            tal = 1 + (stream % 3)
            add(build_frame(goose_pdu(st, sq, tal, flat_data(bits, 4)),
                            vlan=(stream, 4) if stream & 1 else None,
                            prp=(stream << 8) + k if stream & 2 else None),
                C_SEQ, note="stream %d copy %d" % (stream, k))

    # ---- time allowed to live (C_SEQ) ------------------------------------------
    group("TAL")
    for k, tal in enumerate((1, 2, 3, 0, 1, 1, 32, 32, 1, 1)):
        add(build_frame(goose_pdu(60, k, tal, flat_data(k + 1, 4))), C_SEQ, note="tal %d" % tal)

    # ---- new states with changing data, for the event queue (C_SEQ) -----------
    group("EVENTS")
    for k in range(48):
        add(build_frame(goose_pdu(70 + k, 0, 5, flat_data(k % 16, 4))), C_SEQ,
            note="event %d" % k)

    # ---- mixed pool for random traffic: one frame per (config, shape) ---------
    group("POOL")
    for k in range(40):
        st, sq = rng.randrange(1, 6), rng.randrange(0, 4)
        bits = rng.getrandbits(32)
        cid = rng.choice([C_BASIC, C_NESTED, C_FULL, C_SEQ])
        if cid == C_NESTED:
            data = nested_data(bits)
        elif cid == C_FULL:
            data = flat_data(bits, 32)
        else:
            data = flat_data(bits, 8 if cid == C_BASIC else 4)
        shape = rng.randrange(8)
        forms = {"pdu": rng.choice([None, "L1", "L2", "L4"]), "data": rng.choice([None, "L2", "L3"])}
        frame_kw = {"vlan": (k, 3) if shape & 1 else None, "prp": k if shape & 2 else None}
        if shape == 6:
            frame_kw["cut"] = rng.randrange(30, 70)
        if shape == 7:
            forms["gocb"] = "indef"
        add(build_frame(goose_pdu(st, sq, rng.choice([1, 2, 3]), data, forms=forms), **frame_kw),
            cid, note="pool %d" % k)
    group("END")


# =============================================================================
# Output
# =============================================================================

HEADER = "// Generated by dv/units/gsub/gsub_gen.py; do not edit.\n"


def write_outputs():
    os.makedirs(OUT, exist_ok=True)
    offset = 0
    with open(os.path.join(OUT, "gsub_bytes.hex"), "w") as fb, \
         open(os.path.join(OUT, "gsub_frames.hex"), "w") as fi:
        fb.write(HEADER)
        fi.write(HEADER)
        for idx, f in enumerate(FRAMES):
            outcome, st, sq, tal, bits = f["result"]
            flags = (1 if f["sub_valid"] else 0) | (2 if f["subscribed"] else 0)
            words = [len(f["bytes"]), (f["cfg"] << 24) | (outcome << 16) | (flags << 8),
                     st, sq, tal, bits, offset, idx]
            fi.write("".join("%08x" % w for w in words) + "  // %d %s: %s\n"
                     % (idx, OUTCOME_NAME[outcome], f["note"]))
            for b in f["bytes"]:
                fb.write("%02x\n" % b)
            offset += len(f["bytes"])
    with open(os.path.join(OUT, "gsub_configs.hex"), "w") as fc:
        fc.write(HEADER)
        for cid in sorted(CONFIGS):
            cfg = CONFIGS[cid]
            members = cfg["members"] + [0] * (32 - len(cfg["members"]))
            word0 = ((1 if cfg["enable"] else 0) << 24) | (len(cfg["members"]) << 16) | \
                    (cfg["data_tag"] << 8) | cfg["pdu_tag"]
            words = [word0] + [(members[2 * k + 1] << 16) | members[2 * k] for k in range(16)]
            fc.write("".join("%08x" % w for w in words) + "  // config %d\n" % cid)
    with open(os.path.join(OUT, "gsub_cases.svh"), "w") as fs:
        fs.write(HEADER)
        fs.write("localparam int GSUB_FRAME_N = %d;\n" % len(FRAMES))
        fs.write("localparam int GSUB_BYTE_N = %d;\n" % offset)
        fs.write("localparam int GSUB_CONFIG_N = %d;\n" % len(CONFIGS))
        for name, start in GROUPS:
            fs.write("localparam int GSUB_G_%s = %d;\n" % (name, start))
        for name, value in (("BASIC", C_BASIC), ("NESTED", C_NESTED), ("FULL", C_FULL),
                            ("SPARSE", C_SPARSE), ("ALTTAG", C_ALTTAG), ("NONE", C_NONE),
                            ("SEQ", C_SEQ), ("MISORDER", C_MISORDER), ("OFF", C_OFF),
                            ("NEST0", C_NEST0), ("TAG87", C_TAG87), ("TAG88", C_TAG88)):
            fs.write("localparam int GSUB_C_%s = %d;\n" % (name, value))


def main():
    build(random.Random(61850))
    write_outputs()
    counts = {}
    for f in FRAMES:
        counts[OUTCOME_NAME[f["result"][0]]] = counts.get(OUTCOME_NAME[f["result"][0]], 0) + 1
    print("%d frames, %d configurations: %s" % (len(FRAMES), len(CONFIGS), counts))


if __name__ == "__main__":
    main()
