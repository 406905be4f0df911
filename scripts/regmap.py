#!/usr/bin/env python3
# =============================================================================
# regmap.py : register header generator
# =============================================================================
"""Generate include/rdg_regs.h and dv/units/regs/rdg_regs_map.svh.

Both outputs are written from doc/registers.csv. With --check nothing is
written, and the exit status is 1 when a committed output differs from a
fresh generation.
"""

import argparse
import csv
import pathlib
import sys
import textwrap

ROOT = pathlib.Path(__file__).resolve().parent.parent
SOURCE = ROOT / "doc" / "registers.csv"
HEADER = ROOT / "include" / "rdg_regs.h"
SV_MAP = ROOT / "dv" / "units" / "regs" / "rdg_regs_map.svh"

ACCESS_TYPES = ("RO", "RW", "W1C", "W1P")
SHADOW_CODES = {"": 0, "acq": 1, "frame": 2}
LOCK_CODES = ("", "ring", "desc")
RULE = "=" * 77


# -----------------------------------------------------------------------------
# Description
# -----------------------------------------------------------------------------
class Field:
    def __init__(self, row):
        self.name = row["field"]
        self.msb = int(row["msb"])
        self.lsb = int(row["lsb"])
        self.access = row["access"]
        self.reset_text = row["reset"]
        self.description = row["description"]
        if self.access not in ACCESS_TYPES:
            raise ValueError(f"{self.name}: unknown access {self.access}")
        if not 0 <= self.lsb <= self.msb <= 31:
            raise ValueError(f"{self.name}: bad bit range")

    @property
    def mask(self):
        return ((1 << (self.msb - self.lsb + 1)) - 1) << self.lsb

    @property
    def from_build(self):
        return self.reset_text == "build"

    @property
    def reset(self):
        if self.from_build:
            return 0
        value = int(self.reset_text, 0)
        if value >> (self.msb - self.lsb + 1):
            raise ValueError(f"{self.name}: reset does not fit")
        return value << self.lsb


class Register:
    def __init__(self, row):
        self.name = row["register"]
        self.offset = int(row["offset"], 16)
        self.count = int(row["count"])
        self.shadow = row["shadow"]
        self.lock = row["lock"]
        self.fields = []
        if self.offset % 4:
            raise ValueError(f"{self.name}: offset not word aligned")
        if self.shadow not in SHADOW_CODES:
            raise ValueError(f"{self.name}: unknown shadow {self.shadow}")
        if self.lock not in LOCK_CODES:
            raise ValueError(f"{self.name}: unknown lock {self.lock}")

    def add(self, field):
        if any(f.mask & field.mask for f in self.fields):
            raise ValueError(f"{self.name}.{field.name}: fields overlap")
        self.fields.append(field)

    def mask_of(self, access):
        value = 0
        for field in self.fields:
            if field.access == access:
                value |= field.mask
        return value

    @property
    def reset(self):
        value = 0
        for field in self.fields:
            value |= field.reset
        return value

    @property
    def from_build(self):
        return any(f.from_build for f in self.fields)

    def words(self):
        """Yield (word name, byte offset) for every 32-bit word."""
        if self.count == 1:
            yield self.name, self.offset
        else:
            for index in range(self.count):
                yield f"{self.name}{index}", self.offset + 4 * index


def load():
    registers = {}
    with open(SOURCE, newline="") as handle:
        for row in csv.DictReader(handle):
            name = row["register"]
            if name not in registers:
                registers[name] = Register(row)
            registers[name].add(Field(row))
    used = {}
    for register in registers.values():
        for word, offset in register.words():
            if offset in used or offset >= 4096:
                raise ValueError(f"{word}: offset 0x{offset:03X} clashes")
            used[offset] = word
    return list(registers.values())


# -----------------------------------------------------------------------------
# C header
# -----------------------------------------------------------------------------
def define(name, value):
    return f"#define {name:<40} {value}"


ACCESS_WORDS = {
    "RO": "read only",
    "RW": "read-write",
    "W1C": "write 1 to clear",
    "W1P": "write 1 to pulse",
}
SHADOW_WORDS = {
    "acq": "shadowed at each acquisition start",
    "frame": "shadowed at each frame start",
}
LOCK_WORDS = {
    "ring": "written only while STATUS.RING_LOCKED is 0",
    "desc": "written only while STATUS.SEQ_BUSY is 0 and DESC_HEAD equals DESC_TAIL",
}


def names(items):
    items = list(items)
    if len(items) == 1:
        return items[0]
    return ", ".join(items[:-1]) + " and " + items[-1]


def register_note(register):
    """Access, shadowing and lock of a register, as one comment line."""
    groups = {}
    for field in register.fields:
        groups.setdefault(field.access, []).append(field.name)
    if len(groups) == 1:
        notes = [ACCESS_WORDS[register.fields[0].access]]
    else:
        notes = [f"{names(fields)} {ACCESS_WORDS[access]}" for access, fields in groups.items()]
    if register.shadow:
        notes.append(SHADOW_WORDS[register.shadow])
    if register.lock:
        notes.append(LOCK_WORDS[register.lock])
    text = f"{register.name}, {names(notes)}"
    lines = textwrap.wrap(text, width=74)
    if len(lines) == 1:
        return [f"/* {lines[0]} */"]
    return [f"/* {lines[0]}"] + [f" * {line}" for line in lines[1:-1]] + [f" * {lines[-1]} */"]


def c_header(registers):
    lines = [
        f"/* {RULE[3:]}",
        " * rdg_regs.h : Ridgeline-FKM register offsets and fields",
        f" * {RULE[3:]} */",
        "",
        "/* Generated by scripts/regmap.py from doc/registers.csv. Do not edit. */",
        "",
        "#ifndef RDG_REGS_H",
        "#define RDG_REGS_H",
        "",
    ]
    for register in registers:
        prefix = f"RDG_{register.name}"
        lines += register_note(register)
        if register.count == 1:
            lines.append(define(f"{prefix}_OFFSET", f"0x{register.offset:03X}u"))
        else:
            lines.append(define(f"{prefix}_OFFSET(k)",
                                f"(0x{register.offset:03X}u + 4u * (k))"))
            lines.append(define(f"{prefix}_COUNT", f"{register.count}u"))
        if register.from_build:
            lines.append("/* The reset value depends on the build. */")
        else:
            lines.append(define(f"{prefix}_RESET", f"0x{register.reset:08X}u"))
        for field in register.fields:
            lines.append(define(f"{prefix}_{field.name}_SHIFT", f"{field.lsb}u"))
            lines.append(define(f"{prefix}_{field.name}_MASK",
                                f"0x{field.mask:08X}u"))
        lines.append("")
    lines.append("#endif /* RDG_REGS_H */")
    return "\n".join(lines) + "\n"


# -----------------------------------------------------------------------------
# SystemVerilog include
# -----------------------------------------------------------------------------
def sv_param(name, value):
    return f"localparam int unsigned {name:<36} = {value};"


def sv_table(name, kind, values):
    lines = [f"localparam {kind} {name}[RDG_NUM_WORDS] = '{{"]
    lines += [f"    {value}," for value in values]
    lines[-1] = lines[-1].rstrip(",")
    lines.append("};")
    return lines


def sv_map(registers):
    lines = [
        f"// {RULE[3:]}",
        "// rdg_regs_map.svh : register map constants for the testbench",
        f"// {RULE[3:]}",
        "",
        "// Generated by scripts/regmap.py from doc/registers.csv. Do not edit.",
        "",
        "`ifndef RDG_REGS_MAP_SVH",
        "`define RDG_REGS_MAP_SVH",
        "",
        "// " + "-" * 75,
        "// Offsets and fields",
        "// " + "-" * 75,
    ]
    for register in registers:
        prefix = f"RDG_{register.name}"
        lines.append(sv_param(f"{prefix}_OFFSET", f"32'h{register.offset:03X}"))
        if register.count > 1:
            lines.append(sv_param(f"{prefix}_COUNT", register.count))
        for field in register.fields:
            lines.append(sv_param(f"{prefix}_{field.name}_SHIFT", field.lsb))
            lines.append(sv_param(f"{prefix}_{field.name}_MASK",
                                  f"32'h{field.mask:08X}"))
    words = []
    for register in registers:
        for word, offset in register.words():
            words.append((word, offset, register))
    lines += [
        "",
        "// " + "-" * 75,
        "// Table of every register word",
        "// " + "-" * 75,
        sv_param("RDG_NUM_WORDS", len(words)),
        "",
    ]
    columns = (
        ("RDG_WORD_OFFSET", lambda o, r: f"32'h{o:03X}"),
        ("RDG_WORD_RESET", lambda o, r: f"32'h{r.reset:08X}"),
        ("RDG_WORD_RO_MASK", lambda o, r: f"32'h{r.mask_of('RO'):08X}"),
        ("RDG_WORD_RW_MASK", lambda o, r: f"32'h{r.mask_of('RW'):08X}"),
        ("RDG_WORD_W1C_MASK", lambda o, r: f"32'h{r.mask_of('W1C'):08X}"),
        ("RDG_WORD_W1P_MASK", lambda o, r: f"32'h{r.mask_of('W1P'):08X}"),
        ("RDG_WORD_SHADOW", lambda o, r: f"{SHADOW_CODES[r.shadow]}"),
        ("RDG_WORD_RING_LOCK", lambda o, r: f"{int(r.lock == 'ring')}"),
        ("RDG_WORD_DESC_LOCK", lambda o, r: f"{int(r.lock == 'desc')}"),
        ("RDG_WORD_FROM_BUILD", lambda o, r: f"{int(r.from_build)}"),
    )
    for name, value in columns:
        lines += sv_table(name, "int unsigned",
                          [value(offset, register) for _, offset, register in words])
        lines.append("")
    lines.append("function automatic string rdg_word_name(int unsigned index);")
    lines.append("  case (index)")
    for index, (word, _, _) in enumerate(words):
        lines.append(f"    {index}: return \"{word}\";")
    lines.append("    default: return \"?\";")
    lines.append("  endcase")
    lines.append("endfunction")
    lines.append("")
    lines.append("`endif  // RDG_REGS_MAP_SVH")
    return "\n".join(lines) + "\n"


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="compare the committed outputs with a fresh generation")
    args = parser.parse_args()
    registers = load()
    outputs = {HEADER: c_header(registers), SV_MAP: sv_map(registers)}
    stale = []
    for path, text in outputs.items():
        if args.check:
            if not path.exists() or path.read_text() != text:
                stale.append(path.relative_to(ROOT))
        else:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(text)
    if stale:
        for path in stale:
            print(f"regmap: {path} differs from doc/registers.csv", file=sys.stderr)
        return 1
    if args.check:
        print("regmap: generated files are up to date")
    return 0


if __name__ == "__main__":
    sys.exit(main())
