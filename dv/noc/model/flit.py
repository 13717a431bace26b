"""Butterfly NoC flit layout"""

from collections import namedtuple

from .mesh import KIND_AR, KIND_AW, KIND_B, KIND_CREDIT, KIND_NAMES, KIND_R, KIND_W

FLIT_W = 600
PAYLOAD_W = 579
CREDIT_LSB = 579
CREDIT_W = 3
SRC_LSB = 588
DST_Y_LSB = 592
DST_X_LSB = 594
KIND_LSB = 596
VALID_BIT = 599
W_BEAT_W = 144
R_BEAT_W = 130
BEATS = 4

Flit = namedtuple("Flit", "kind dst_x dst_y src credits payload")


def encode(flit):
    value = 1 << VALID_BIT
    value |= flit.kind << KIND_LSB
    value |= flit.dst_x << DST_X_LSB
    value |= flit.dst_y << DST_Y_LSB
    value |= flit.src << SRC_LSB
    for sub, count in enumerate(flit.credits):
        value |= count << (CREDIT_LSB + CREDIT_W * sub)
    return value | flit.payload


def decode(value):
    """Flit of a register value, None when the valid bit is clear"""
    if not (value >> VALID_BIT) & 1:
        return None
    credits = tuple((value >> (CREDIT_LSB + CREDIT_W * sub)) & 0x7 for sub in range(3))
    return Flit((value >> KIND_LSB) & 0x7, (value >> DST_X_LSB) & 0x3, (value >> DST_Y_LSB) & 0x3,
                (value >> SRC_LSB) & 0xF, credits, value & ((1 << PAYLOAD_W) - 1))


# payload fields

def addr_payload(addr, ident, length, size, burst, lock=0, cache=0, prot=0, qos=0):
    return ((addr << 31) | (ident << 25) | (length << 17) | (size << 14) | (burst << 12) | (lock << 11)
            | (cache << 7) | (prot << 4) | qos)


def addr_fields(payload):
    return {
        "addr": (payload >> 31) & ((1 << 33) - 1),
        "id": (payload >> 25) & 0x3F,
        "len": (payload >> 17) & 0xFF,
        "size": (payload >> 14) & 0x7,
        "burst": (payload >> 12) & 0x3,
        "lock": (payload >> 11) & 0x1,
        "cache": (payload >> 7) & 0xF,
        "prot": (payload >> 4) & 0x7,
        "qos": payload & 0xF,
    }


def w_payload(beats, last):
    """beats: (data, strb) pairs, 1 to 4"""
    value = ((len(beats) - 1) << 1) | int(last)
    for index, (data, strb) in enumerate(beats):
        value |= ((data << 16) | strb) << (3 + W_BEAT_W * index)
    return value


def w_beats(payload):
    count = ((payload >> 1) & 0x3) + 1
    beats = []
    for index in range(count):
        beat = (payload >> (3 + W_BEAT_W * index)) & ((1 << W_BEAT_W) - 1)
        beats.append((beat >> 16, beat & 0xFFFF))
    return beats, payload & 1


def r_payload(ident, beats, last):
    """beats: (data, resp) pairs, 1 to 4"""
    value = (ident << 3) | ((len(beats) - 1) << 1) | int(last)
    for index, (data, resp) in enumerate(beats):
        value |= ((data << 2) | resp) << (9 + R_BEAT_W * index)
    return value


def r_beats(payload):
    count = ((payload >> 1) & 0x3) + 1
    beats = []
    for index in range(count):
        beat = (payload >> (9 + R_BEAT_W * index)) & ((1 << R_BEAT_W) - 1)
        beats.append((beat >> 2, beat & 0x3))
    return (payload >> 3) & 0x3F, beats, payload & 1


def b_payload(ident, resp):
    return (ident << 2) | resp


def describe(flit):
    if flit is None:
        return "empty"
    text = f"{KIND_NAMES[flit.kind]} from node {flit.src} to ({flit.dst_x},{flit.dst_y}) credits {list(flit.credits)}"
    if flit.kind in (KIND_AR, KIND_AW):
        fields = addr_fields(flit.payload)
        text += f" addr 0x{fields['addr']:x} id {fields['id']} len {fields['len']}"
    elif flit.kind == KIND_W:
        beats, last = w_beats(flit.payload)
        text += f" {len(beats)} beats last {last}"
    elif flit.kind == KIND_R:
        ident, beats, last = r_beats(flit.payload)
        text += f" id {ident} {len(beats)} beats last {last}"
    elif flit.kind == KIND_B:
        text += f" id {flit.payload >> 2} resp {flit.payload & 3}"
    elif flit.kind != KIND_CREDIT:
        text += f" kind {flit.kind}"
    return text
