"""Checks sw/rsl_regs.h against rsl_pkg's register map and the register table of the interface."""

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
