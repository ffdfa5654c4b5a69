"""Checks sw/rsl_regs.h against rsl_pkg (register map, uci descriptor, UCI limits) and the interface's register table."""

import re
import shutil
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[1]
HEADER = ROOT / "sw" / "rsl_regs.h"
PACKAGE = ROOT / "rtl" / "rsl_pkg.sv"
INTERFACE = ROOT / "doc" / "interface.rst"
FAMILIES = ("CTRL", "STATUS", "IRQ", "ERR")


def sv_number(text):
    text = text.replace("_", "").strip()
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    return int(text, 0)


@pytest.fixture(scope="module")
def package():
    text = re.sub(r"//[^\n]*", "", PACKAGE.read_text())
    values = {}
    for name, value in re.findall(
            r"localparam\s+(?:int|logic\s*\[[^\]]+\])\s+(\w+)\s*=\s*([0-9'hdbA-Fa-f_]+)\s*;", text):
        values[name] = sv_number(value)
    return values


@pytest.fixture(scope="module")
def header(tmp_path_factory):
    """Every macro of the header as the C compiler evaluates it."""
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler to read the header with"
    text = HEADER.read_text()
    names = re.findall(r"^#define\s+(RSL_\w+)\s+\S", text, re.M)
    names = [name for name in names if name != "RSL_REGS_H"]
    lines = [f'  printf("%s %llu\\n", "{name}", (unsigned long long)({name}));' for name in names]
    lines += [f'  printf("RSL_REG_REGION{r} %llu\\n", (unsigned long long)RSL_REG_REGION({r}));'
              for r in range(8)]
    work = tmp_path_factory.mktemp("regs")
    source = work / "print_regs.c"
    source.write_text('#include <stdio.h>\n#include "rsl_regs.h"\nint main(void) {\n'
                      + "\n".join(lines) + "\n  return 0;\n}\n")
    binary = work / "print_regs"
    subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-I", str(HEADER.parent), "-o",
                    str(binary), str(source)], check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    return {name: int(value) for name, value in (line.split() for line in output.splitlines())}


def struct_fields(name, package):
    """(field, lsb, width) of a packed struct of rsl_pkg, declared from the top bit down."""
    text = re.sub(r"//[^\n]*", "", PACKAGE.read_text())
    body = re.search(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*" + name + r"\s*;", text)
    assert body, f"{name} not found in rsl_pkg"
    enum_widths = {enum: int(high) + 1 for high, enum in re.findall(
        r"typedef\s+enum\s+logic\s*\[(\d+):0\]\s*\{[^}]*\}\s*(\w+)\s*;", text)}
    fields = []
    for declaration in body.group(1).split(";"):
        words = declaration.split()
        if not words:
            continue
        packed = re.search(r"\[([^:\]]+):0\]", declaration)
        if packed:
            high = eval(packed.group(1), {}, dict(package))
            width = high + 1
        elif words[0] == "logic":
            width = 1
        else:
            width = enum_widths[words[0]]
        fields.append((words[-1], width))
    layout = {}
    lsb = sum(width for _, width in fields)
    for field, width in fields:
        lsb -= width
        layout[field] = (lsb, width)
    assert lsb == 0
    return layout


def field_of(header, prefix):
    """(lsb, width) of a word/shift/mask field of the header."""
    mask = header[f"{prefix}_MASK"] >> header[f"{prefix}_SHIFT"]
    assert mask & (mask + 1) == 0, f"{prefix}_MASK is not one run of bits at its shift"
    return 32 * header[f"{prefix}_WORD"] + header[f"{prefix}_SHIFT"], mask.bit_length()


def uci_segments(a, e):
    """Code blocks of a UCI job, TS 38.212 section 6.3.1.2.1."""
    return 2 if a >= 1013 or (a >= 360 and e >= 1088) else 1


def test_uci_descriptor_matches_package(header, package):
    layout = struct_fields("uci_desc_t", package)
    assert sum(width for _, width in layout.values()) == package["DESC_W"]
    assert field_of(header, "RSL_UCI_DESC_A") == layout["a"]
    assert field_of(header, "RSL_UCI_DESC_E") == layout["e"]
    address_lsb, address_width = layout["address"]
    assert 32 * header["RSL_UCI_DESC_ADDR_LO_WORD"] == address_lsb
    assert header["RSL_UCI_DESC_ADDR_HI_WORD"] == header["RSL_UCI_DESC_ADDR_LO_WORD"] + 1
    assert header["RSL_UCI_DESC_ADDR_HI_SHIFT"] == 0
    assert 32 + header["RSL_UCI_DESC_ADDR_HI_MASK"].bit_length() == address_width
    assert header["RSL_UCI_DESC_ADDR_HI_MASK"] & (header["RSL_UCI_DESC_ADDR_HI_MASK"] + 1) == 0
    assert layout["a"] == (64, 11) and layout["e"] == (80, 15) and layout["address"] == (128, 40)


def test_uci_limits_match_package(header, package):
    for name in ("A_MIN", "A_MAX", "E_MAX", "SEGMENT_A", "SEGMENT_E", "SEGMENT_A_ALWAYS"):
        assert header[f"RSL_UCI_{name}"] == package[f"UCI_{name}"], name
    assert header["RSL_UCI_TWO_SEGMENT_E_MAX"] == 2 * package["UCI_E_MAX"] + 1
    assert header["RSL_UCI_A_MAX"] < 1 << package["UCI_A_W"]
    assert header["RSL_UCI_TWO_SEGMENT_E_MAX"] < 1 << package["UCI_JOB_E_W"]
    assert header["RSL_UCI_ADDR_ALIGN"] == 16
    assert (header["RSL_UCI_A_MIN"], header["RSL_UCI_A_MAX"]) == (12, 1706)
    assert header["RSL_UCI_TWO_SEGMENT_E_MAX"] == 16385


def test_uci_segments(tmp_path):
    """rsl_uci_segments over every A of the field, at E around each limit."""
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler to read the header with"
    source = tmp_path / "segments.c"
    source.write_text('#include <stdio.h>\n#include "rsl_regs.h"\n'
                      "static const unsigned e_values[] = {0u, 1u, 1087u, 1088u, 1089u, 8192u,"
                      " 8193u, 16385u, 32767u};\n"
                      "int main(void) {\n"
                      "  for (unsigned a = 0; a < 2048u; a++)\n"
                      "    for (unsigned k = 0; k < sizeof e_values / sizeof e_values[0]; k++)\n"
                      '      printf("%u %u %u\\n", a, e_values[k], rsl_uci_segments(a, e_values[k]));\n'
                      "  return 0;\n}\n")
    binary = tmp_path / "segments"
    subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-I", str(HEADER.parent), "-o",
                    str(binary), str(source)], check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    rows = [tuple(int(value) for value in line.split()) for line in output.splitlines()]
    assert len(rows) == 2048 * 9
    wrong = [(a, e, count) for a, e, count in rows if count != uci_segments(a, e)]
    assert not wrong, f"segment count differs at (A, E, count) {wrong[:5]}"
    assert {count for _, _, count in rows} == {1, 2}


def test_offsets_match_package(header, package):
    package_regs = {name[4:]: value for name, value in package.items() if name.startswith("REG_")}
    header_regs = {name[8:]: value for name, value in header.items() if name.startswith("RSL_REG_")}
    assert package_regs, "no REG_ offsets found in rsl_pkg"
    assert set(package_regs) <= set(header_regs), "offsets missing from the header"
    for name, value in header_regs.items():
        if re.fullmatch(r"REGION[1-7]", name):
            assert value == package["REG_REGION0"] + 4 * int(name[-1])
            continue
        assert name in package_regs, f"RSL_REG_{name} is not in rsl_pkg"
        assert value == package_regs[name], f"RSL_REG_{name}"


def test_bits_match_package(header, package):
    checked = 0
    for name, bit in package.items():
        family = name.split("_", 1)[0]
        if family not in FAMILIES or name.endswith("_BITS"):
            continue
        assert header.get(f"RSL_{name}") == 1 << bit, f"RSL_{name} against {name} = {bit}"
        checked += 1
    assert checked >= 15
    assert header["RSL_IRQ_ALL"] == (1 << package["IRQ_BITS"]) - 1
    assert header["RSL_ERR_ALL"] == (1 << package["ERR_BITS"]) - 1
    assert header["RSL_ID_VALUE"] == package["RSL_ID_VALUE"]


def test_offsets_match_interface(header):
    """Each row of the register table, ranges spread over their names in steps of 4."""
    text = INTERFACE.read_text()
    table = text[text.index("Registers\n---------"):]
    rows = re.findall(r"\* - (0x[0-9A-Fa-f]{3}[^\n]*)\n\s+- ([^\n]*(?:\n\s{7}[^\n*-][^\n]*)*)", table)
    assert len(rows) >= 10, "register table not found"
    checked = 0
    for offsets_text, names_text in rows:
        names = [n for n in re.findall(r"``(\w+)``", names_text)]
        if "+ 4r" in offsets_text:
            base = int(offsets_text.split()[0], 16)
            assert header["RSL_REG_REGION0"] == base
            assert header["RSL_REG_REGION7"] == base + 28
            checked += 1
            continue
        bounds = [int(v, 16) for v in re.findall(r"0x[0-9A-Fa-f]+", offsets_text)]
        if " to " in offsets_text:
            offsets = list(range(bounds[0], bounds[1] + 4, 4))
        else:
            offsets = bounds
        assert len(offsets) == len(names), f"row {offsets_text}: {names}"
        for offset, name in zip(offsets, names):
            assert header.get(f"RSL_REG_{name}") == offset, f"{name} at {offset:#05x}"
            checked += 1
    assert checked == len([n for n in header if re.fullmatch(r"RSL_REG_\w+", n)
                           and not re.fullmatch(r"RSL_REG_REGION\d", n)]) + 1


def test_ctrl_reset_matches_interface(header):
    table = INTERFACE.read_text()
    table = table[table.index("Registers\n---------"):]
    match = re.search(r"\* - 0x004\n\s+- ``CTRL``\n\s+- RW\n\s+- (0x[0-9A-Fa-f_]+|0)\n", table)
    assert match, "CTRL row not found"
    assert int(match.group(1).replace("_", ""), 0) == header["RSL_CTRL_RESET_VALUE"]
    assert header["RSL_CTRL_RESET_VALUE"] == header["RSL_CTRL_FAST_NODES"]
    assert not header["RSL_CTRL_RESET_VALUE"] & header["RSL_CTRL_ADAPTIVE_LIST"]


def test_ctrl_bits_in_interface(header):
    """Every CTRL bit of the header is named at its position in the CTRL row."""
    table = INTERFACE.read_text()
    table = table[table.index("Registers\n---------"):]
    row = re.search(r"\* - 0x004\n((?:\s+- [^\n]*\n(?:\s{7}[^\n*-][^\n]*\n)*){4})", table)
    assert row, "CTRL row not found"
    fields = " ".join(row.group(1).split())
    ctrl = {name[9:]: value for name, value in header.items()
            if name.startswith("RSL_CTRL_") and name != "RSL_CTRL_RESET_VALUE"}
    assert len(ctrl) >= 5
    for name, value in ctrl.items():
        bit = value.bit_length() - 1
        assert value == 1 << bit
        assert re.search(rf"\b{bit} ``{name}``", fields), f"CTRL bit {bit} {name}"
