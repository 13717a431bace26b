"""DDR4 command encoding on one DFI phase, as in the interface specification.

API
    decode(act_n, address, bg, ba) -> command dict
        {"cmd": "ACT" | "RD" | "WR" | "PRE" | "PREA" | "REF" | "MRS" |
        "ZQCL" | "BAD", "bank": 0..15, "row", "col" (A9..A0), "mr", "value",
        "error": text or None}. Only the keys of the command are present,
        plus "error" when an address bit breaks the encoding.
    encode(command dict) -> (act_n, address, bg, ba)
        Inverse of decode, for stimulus and unit tests.
    COMMANDS
"""

COMMANDS = ("ACT", "RD", "WR", "PRE", "PREA", "REF", "MRS", "ZQCL")

_RAS_CAS_WE = {0b101: "RD", 0b100: "WR", 0b010: "PRE", 0b001: "REF", 0b000: "MRS", 0b110: "ZQCL"}
_CODES = {"RD": 0b101, "WR": 0b100, "PRE": 0b010, "PREA": 0b010, "REF": 0b001, "MRS": 0b000, "ZQCL": 0b110}


def _bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def decode(act_n, address, bg, ba):
    bank = (bg << 2) | ba
    if not act_n:
        command = {"cmd": "ACT", "bank": bank, "row": address & 0xFFFF, "error": None}
        if _bits(address, 17, 16):
            command["error"] = "ACT with A17 or A16 set"
        return command

    name = _RAS_CAS_WE.get(_bits(address, 16, 14))
    if name is None:
        return {"cmd": "BAD", "error": f"undefined RAS_n CAS_n WE_n {_bits(address, 16, 14):03b}"}

    a10 = _bits(address, 10, 10)
    if name in ("RD", "WR"):
        column = address & 0x3FF
        command = {"cmd": name, "bank": bank, "col": column, "error": None}
        if column & 0x7:
            command["error"] = "column A2..A0 not zero"
        elif a10:
            command["error"] = "A10 (auto precharge) set"
        elif not _bits(address, 12, 12):
            command["error"] = "A12 (BL8) clear"
        elif _bits(address, 17, 17) or _bits(address, 13, 13) or _bits(address, 11, 11):
            command["error"] = "unused address bit set"
        return command

    if name == "PRE":
        if a10:
            command = {"cmd": "PREA", "error": None}
            rest = address & ~((0b111 << 14) | (1 << 10))
        else:
            command = {"cmd": "PRE", "bank": bank, "error": None}
            rest = address & ~(0b111 << 14)
        if rest & 0x3FFFF:
            command["error"] = "unused address bit set"
        return command

    if name == "MRS":
        command = {"cmd": "MRS", "mr": ((bg & 1) << 2) | ba, "value": address & 0x3FFF, "error": None}
        if bg & 2:
            command["error"] = "MRS with BG1 set"
        elif _bits(address, 17, 17):
            command["error"] = "MRS with A17 set"
        elif command["mr"] == 7:
            command["error"] = "MRS to MR7"
        return command

    command = {"cmd": name, "error": None}
    rest = address & ~(0b111 << 14)
    if name == "ZQCL":
        if not a10:
            command["error"] = "ZQCL with A10 clear (ZQCS)"
        rest &= ~(1 << 10)
    if rest & 0x3FFFF:
        command["error"] = "unused address bit set"
    return command


def encode(command):
    name = command["cmd"]
    bank = command.get("bank", 0)
    bg, ba = bank >> 2, bank & 3
    if name == "ACT":
        return 0, command["row"] & 0xFFFF, bg, ba
    address = _CODES[name] << 14
    if name in ("RD", "WR"):
        address |= (command["col"] & 0x3FF) | (1 << 12)
    elif name in ("PREA", "ZQCL"):
        address |= 1 << 10
        bg, ba = 0, 0
    elif name == "MRS":
        address |= command["value"] & 0x3FFF
        bg, ba = (command["mr"] >> 2) & 1, command["mr"] & 3
    elif name == "REF":
        bg, ba = 0, 0
    return 1, address, bg, ba
