import re
from dataclasses import dataclass, field
from pathlib import Path

from cocotb.triggers import Lock

REPO = Path(__file__).resolve().parents[2]
HEADER = REPO / "doc" / "gmd_regs.h"
PREFIX = "GMD_"

SECTION = re.compile(r"^\s*/\*\s*(.*?)\s*\*/\s*$")
DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)(\(\s*\w+\s*\))?\s+(.+?)\s*$")
COMMENT = re.compile(r"/\*.*?\*/")
INT_SUFFIX = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b")
EXPRESSION = re.compile(r"[\s0-9a-fA-FxX()+\-*<>&|~]*")

# The function-like field macros take a stream or chain slot index. Indices whose field falls
# outside the 32-bit register are dropped, so CHAINS gets slots 0 and 1 only.
INDEX_RANGE = range(8)
REGISTER_BITS = 32


@dataclass
class Field:
    name: str
    shift: int
    width: int

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.shift

    def get(self, word):
        return (int(word) >> self.shift) & ((1 << self.width) - 1)

    def put(self, word, value):
        value = int(value)
        if value < 0 or value >> self.width:
            raise ValueError(f"{self.name}: {value} does not fit in {self.width} bits")
        return (int(word) & ~self.mask) | (value << self.shift)


@dataclass
class Register:
    name: str
    address: int
    reset: int = None
    fields: dict = field(default_factory=dict)


def evaluate(text, argument=None):
    """Integer value of a constant C expression, with the macro argument bound if given."""
    text = INT_SUFFIX.sub(r"\1", text)
    if argument is not None:
        name, value = argument
        text = re.sub(rf"\b{name}\b", str(value), text)
    if not EXPRESSION.fullmatch(text):
        raise ValueError(f"not a constant expression: {text}")
    return int(eval(text, {"__builtins__": {}}, {}))


def parse_header(text):
    """Object-like values, function-like bodies and the section each macro sits in."""
    values, functions, sections = {}, {}, {}
    section = ""
    for line in text.splitlines():
        title = SECTION.match(line)
        if title:
            section = title.group(1)
            continue
        match = DEFINE.match(COMMENT.sub("", line))
        if not match:
            continue
        name, parameter, body = match.groups()
        sections[name] = section
        if parameter:
            functions[name] = (parameter.strip("() "), body)
        elif re.fullmatch(r"\w+_H", name) and not body.strip():
            continue
        else:
            values[name] = evaluate(body)
    return values, functions, sections


class RegisterMap:
    """Registers from the ADDRESSES section, fields from SHIFT and MASK pairs or bit masks."""

    def __init__(self, text):
        self.values, functions, sections = parse_header(text)
        self.registers = {}
        for name, value in self.values.items():
            if sections[name] == "ADDRESSES":
                short = name[len(PREFIX):]
                self.registers[short] = Register(short, value, self.values.get(name + "_RESET"))
        if not self.registers:
            raise ValueError("the header has no ADDRESSES section")

        for name, value in self.values.items():
            if name.endswith("_MASK"):
                self._add_field(name[: -len("_MASK")], value, self.values.get(
                    name[: -len("_MASK")] + "_SHIFT"))
        for name, (parameter, body) in functions.items():
            if not name.endswith("_MASK"):
                continue
            base = name[: -len("_MASK")]
            shift_macro = functions.get(base + "_SHIFT")
            for index in INDEX_RANGE:
                mask = evaluate(body, (parameter, index))
                if mask >> REGISTER_BITS:
                    continue
                shift = evaluate(shift_macro[1], (shift_macro[0], index)) if shift_macro else None
                self._add_field(f"{base}{index}", mask, shift)

        # Single-bit flags without a shift macro, such as the STATUS bits, belong to every
        # register that their section title names.
        for name, value in self.values.items():
            owner = self._owner(name)
            if (owner is None or name.endswith(("_SHIFT", "_MASK", "_RESET"))
                    or sections[name] == "ADDRESSES" or value <= 0 or value & (value - 1)):
                continue
            titled = set(re.findall(r"\w+", sections[name])) & set(self.registers)
            if owner not in titled:
                continue
            short = name[len(PREFIX) + len(owner) + 1:]
            for register in titled:
                self.registers[register].fields.setdefault(
                    short, Field(short, value.bit_length() - 1, 1))

    def _owner(self, name):
        best = None
        for register in self.registers:
            if name.startswith(PREFIX + register + "_"):
                if best is None or len(register) > len(best):
                    best = register
        return best

    def _add_field(self, base, mask, shift):
        owner = self._owner(base)
        if owner is None or mask == 0:
            return
        low = (mask & -mask).bit_length() - 1
        if shift is not None and shift != low:
            raise ValueError(f"{base}: shift {shift} disagrees with mask {mask:#x}")
        width = (mask >> low).bit_length()
        if (mask >> low) != (1 << width) - 1:
            raise ValueError(f"{base}: mask {mask:#x} is not contiguous")
        short = base[len(PREFIX) + len(owner) + 1:]
        self.registers[owner].fields[short] = Field(short, low, width)

    def reg(self, name):
        try:
            return self.registers[name.upper()]
        except KeyError:
            raise KeyError(f"register {name} is not in the header") from None

    def field(self, register, name):
        try:
            return self.reg(register).fields[name.upper()]
        except KeyError:
            raise KeyError(f"field {register}.{name} is not in the header") from None

    def const(self, name):
        """A plain constant of the header, named with or without the prefix."""
        for key in (name, PREFIX + name):
            if key in self.values:
                return self.values[key]
        raise KeyError(f"constant {name} is not in the header")

    def pack(self, register, **values):
        word = 0
        for name, value in values.items():
            word = self.field(register, name).put(word, value)
        return word

    def unpack(self, register, word):
        return {name: item.get(word) for name, item in self.reg(register).fields.items()}


def descriptor_words(regmap, desc):
    """DESC0 to DESC2 of a descriptor, packed by the header's fields."""
    desc0 = regmap.pack("DESC0", PKT_ID=desc.pkt_id, MODE=desc.mode, COUNTER_HYP=desc.counter_hyp,
                        KEEP=desc.keep, PRIOR=desc.prior, REPASS=desc.repass,
                        PAIR=getattr(desc, "pair", 0), STREAMS=desc.num_streams,
                        ANTENNAS=desc.num_rx, LLR_SCALE=desc.llr_scale)
    desc1 = regmap.pack("DESC1", SOURCE_ID=desc.source_id,
                        **{f"QAM{s}": code for s, code in enumerate(desc.qam)})
    desc2 = regmap.pack("DESC2", SUBCARRIERS=desc.num_sc, SYMBOLS=desc.num_sym)
    return desc0, desc1, desc2


def load(path=HEADER):
    return RegisterMap(Path(path).read_text())


class Registers:
    """Register and field access over an APB master, one transfer at a time.

    The lock matters because the APB master hands a read result to whichever waiting reader
    looks first, so two coroutines reading at once can lose a result and spin forever.
    """

    def __init__(self, apb, regmap):
        self.apb = apb
        self.map = regmap
        self.lock = Lock()

    def address(self, register):
        return self.map.reg(register).address

    async def write(self, register, value=None, **fields):
        word = self.map.pack(register, **fields) if value is None else int(value)
        async with self.lock:
            await self.apb.write(self.address(register), word)

    async def read(self, register):
        async with self.lock:
            data = await self.apb.read(self.address(register))
        return int.from_bytes(data, "little") if isinstance(data, (bytes, bytearray)) else int(data)

    async def fields(self, register):
        return self.map.unpack(register, await self.read(register))
