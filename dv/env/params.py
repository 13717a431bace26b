"""Parameter sets for the top-level tests.

API
    load(name_or_path) -> Params
        Load a set from dv/tests/cases/<name>.json or from a path.
    reset_params() -> Params
        The register reset values of the interface specification, with the
        full power-up waits.
    Params
        Attribute access by the specification's names: p.CL, p.tRCD,
        p.T_RESET_CYC, p.tphy_wrlat, ... and p.mr (list of 7), p.part (list
        of 8 bank masks), p.name. p.copy(**changes) returns a changed copy
        (keyword names as above, plus mr= and part=). p.register_writes()
        lists (register name, value) in programming order from the reset
        state, emptying every changed partition before the masks are written.
    SetName, SETS
        The three sets of the tests as an enum, so that parametrized cocotb
        tests carry short names (set_name=jedec, cl22, short).
    TIMING_NAMES, DFI_NAMES, RESET_PART
"""

import copy as _copy
import enum
import json
import os

# Timing registers in index order, TIMING[i] at 0x040 + 4 i
TIMING_NAMES = [
    "CL",
    "CWL",
    "tRCD",
    "tRP",
    "tRAS",
    "tRC",
    "tRRD_S",
    "tRRD_L",
    "tFAW",
    "tCCD_S",
    "tCCD_L",
    "tWTR_S",
    "tWTR_L",
    "tWR",
    "tRTP",
    "tRTW",
    "tMRD",
    "tMOD",
    "tRFC",
    "tREFI",
    "tXPR",
    "tZQinit",
    "tDLLK",
    "T_RESET_CYC",
    "T_CKE_CYC",
]

TIMING_BITS = [8] * 18 + [11, 16, 11, 11, 11, 20, 20]

TIMING_RESET = [
    21, 16, 21, 21, 47, 68, 4, 8, 31, 4, 8, 4, 11, 22, 11, 11, 8, 24,
    514, 11440, 528, 1024, 1024, 73340, 183350,
]

DFI_NAMES = ["tphy_wrlat", "tphy_wrdata", "trddata_en", "tphy_rdlat"]
DFI_REGS = ["TPHY_WRLAT", "TPHY_WRDATA", "TRDDATA_EN", "TPHY_RDLAT"]
DFI_RESET = [14, 2, 19, 8]

MR_RESET = [0x0F74, 0x0001, 0x0028, 0x0000, 0x0000, 0x0400, 0x1000]

# Requestor r owns bank group r mod 4, bank addresses 2 (r div 4) and 2 (r div 4) + 1
RESET_PART = [
    (0b11 << (4 * (r % 4) + 2 * (r // 4))) for r in range(8)
]

CASES_DIR = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "tests", "cases")


def _number(value):
    if isinstance(value, str):
        return int(value, 0)
    return int(value)


class Params:
    def __init__(self, name, timing, dfi, mr, part, description=""):
        self.name = name
        self.description = description
        self.timing = dict(timing)
        self.dfi = dict(dfi)
        self.mr = list(mr)
        self.part = list(part)
        self._check()

    def _check(self):
        for name, bits in zip(TIMING_NAMES, TIMING_BITS):
            value = self.timing[name]
            if not 0 <= value < (1 << bits):
                raise ValueError(f"{self.name}: {name} = {value} does not fit {bits} bits")
        if self.timing["tRRD_S"] < 4 or self.timing["tCCD_S"] < 4:
            raise ValueError(f"{self.name}: tRRD_S and tCCD_S must be at least 4")
        if self.dfi["tphy_wrlat"] < 8 or self.dfi["trddata_en"] < 8:
            raise ValueError(f"{self.name}: tphy_wrlat and trddata_en must be at least 8")
        if len(self.mr) != 7 or len(self.part) != 8:
            raise ValueError(f"{self.name}: need 7 mode registers and 8 partition masks")

    def __getattr__(self, name):
        if name.startswith("_") or name in ("timing", "dfi"):
            raise AttributeError(name)
        if name in self.timing:
            return self.timing[name]
        if name in self.dfi:
            return self.dfi[name]
        raise AttributeError(name)

    def copy(self, **changes):
        other = _copy.deepcopy(self)
        for key, value in changes.items():
            if key in other.timing:
                other.timing[key] = value
            elif key in other.dfi:
                other.dfi[key] = value
            elif key in ("mr", "part", "name", "description"):
                setattr(other, key, _copy.deepcopy(value))
            else:
                raise KeyError(key)
        other._check()
        return other

    @property
    def bank_count(self):
        return [bin(mask).count("1") for mask in self.part]

    def register_writes(self):
        writes = [(f"TIMING[{i}]", self.timing[name]) for i, name in enumerate(TIMING_NAMES)]
        writes += [(reg, self.dfi[name]) for reg, name in zip(DFI_REGS, DFI_NAMES)]
        writes += [(f"MR[{m}]", value) for m, value in enumerate(self.mr)]

        # Empty the changed partitions first, because a mask that takes a bank another requestor still owns is refused.
        writes += [(f"PART[{r}]", 0) for r, mask in enumerate(self.part) if mask != RESET_PART[r]]
        writes += [(f"PART[{r}]", mask) for r, mask in enumerate(self.part)]
        return writes

    def to_dict(self):
        return {
            "name": self.name,
            "description": self.description,
            "timing": dict(self.timing),
            "dfi": dict(self.dfi),
            "mr": [f"0x{value:04X}" for value in self.mr],
            "part": [f"0x{mask:04X}" for mask in self.part],
        }

    def __repr__(self):
        return f"Params({self.name})"


def reset_params():
    return Params(
        "reset",
        dict(zip(TIMING_NAMES, TIMING_RESET)),
        dict(zip(DFI_NAMES, DFI_RESET)),
        MR_RESET,
        RESET_PART,
        "Register reset values",
    )


def load(name_or_path):
    if isinstance(name_or_path, SetName):
        name_or_path = name_or_path.value
    path = name_or_path
    if not os.path.exists(path):
        path = os.path.join(CASES_DIR, name_or_path if name_or_path.endswith(".json") else name_or_path + ".json")
    with open(path, encoding="utf-8") as handle:
        data = json.load(handle)

    timing = {name: _number(data["timing"][name]) for name in TIMING_NAMES}
    dfi = {name: _number(data["dfi"][name]) for name in DFI_NAMES}
    mr = [_number(value) for value in data["mr"]]
    part = data.get("part", "reset")
    part = list(RESET_PART) if part == "reset" else [_number(mask) for mask in part]
    return Params(data["name"], timing, dfi, mr, part, data.get("description", ""))


ALL_SETS = ["ddr4_2933_jedec", "ddr4_2933_cl22", "short_timing"]


class SetName(enum.Enum):
    jedec = "ddr4_2933_jedec"
    cl22 = "ddr4_2933_cl22"
    short = "short_timing"


SETS = list(SetName)
