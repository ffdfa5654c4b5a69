import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))
import check_port_budgets as budgets  # noqa: E402

CASES = ROOT / "dv/tests/cases/port_budgets"
STAGING = {"rsl_slot_seq", "rsl_result_writer"}

EXPECTED = {
    "good": [],
    "missing_row": ["no row of rsl_result_writer o_direct_room, which drives rsl_slot_seq i_direct_room"],
    "wrong_source": [
        "row of rsl_result_writer o_handoff_valid: rsl_slot_seq i_stage_ready is not connected to it",
        "no row of rsl_result_writer o_stage_ready, which drives rsl_slot_seq i_stage_ready, "
        "listed under the row of rsl_result_writer o_handoff_valid",
    ],
    "extra_row": ["row of rsl_slot_seq o_busy: rsl_result_writer i_stage_valid is not connected to it"],
    "unknown_port": [
        "row of rsl_result_writer o_stage_grant: no such output port of a unit",
        "row of rsl_result_writer o_stage_grant: rsl_slot_seq i_stage_grant is no input port of a unit",
    ],
    "pin_sink": ["row of rsl_slot_seq o_time: rsl_result_writer i_rst_n is driven by the block's pin i_rst_n "
                 "and keeps the pin delay"],
    "late_arrival": ["row of rsl_result_writer o_stage_ready: arrival 2500 ps and wire 130 ps leave its sinks "
                     "no time of the 2604 ps period"],
}


@pytest.fixture(scope="module")
def wiring(tmp_path_factory):
    return budgets.read_wiring(tmp_path_factory.mktemp("wiring"))


def test_wiring_of_rsl_top(wiring):
    connections, ports = wiring
    assert connections[("rsl_result_writer", "i_stage_valid")] == {("rsl_slot_seq", "o_stage_valid")}
    # Through the decoder core's ports, and from the fields of one struct
    assert connections[("rsl_host", "i_hist_valid")] == {("rsl_rate_recover", "o_hist_valid")}
    for field in ("i_a", "i_e", "i_kind", "i_slot_ctx"):
        assert connections[("rsl_code_construct", field)] == {("rsl_rate_recover", "o_construct_job")}
    assert connections[("rsl_llr_gather", "i_stream_tvalid")] == {("pin", "i_demod0_tvalid"),
                                                                  ("pin", "i_demod1_tvalid")}
    assert connections[("rsl_sc_engine", "i_rst_n")] == {("pin", "i_rst_n")}
    assert ports["rsl_result_writer"]["o_stage_ready"] == "output"


@pytest.mark.parametrize("case", sorted(EXPECTED))
def test_staging_table(wiring, case):
    connections, ports = wiring
    staging = {sink: {source for source in sources if source[0] in STAGING | {"pin"}}
               for sink, sources in connections.items() if sink[0] in STAGING}
    period, rows = budgets.read_table(CASES / f"{case}.sdc")
    assert sorted(budgets.check_table(period, rows, staging, ports)) == sorted(EXPECTED[case])


def test_host_pin_paths(wiring, tmp_path):
    connections, _ = wiring
    paths = budgets.unit_paths("rsl_host", tmp_path)
    assert paths["o_apb_prdata"] == budgets.ALLOWED["rsl_host"]["o_apb_prdata"]
    assert budgets.check_allowed("rsl_host", paths, 2604, [], connections) == []

    # The payload valid is due before the R channel's pins arrive, while the
    # payload ready leaves o_axi_rready until its pin is due
    rows = [(700, 130, ("rsl_host", "o_pay_valid"), [("rsl_uci_enc", "i_pay_valid")]),
            (1000, 130, ("rsl_uci_enc", "o_pay_ready"), [("rsl_host", "i_pay_ready")])]
    assert budgets.check_allowed("rsl_host", paths, 2604, rows, connections) == [
        "rsl_host o_pay_valid is due at 700 ps, no later than i_axi_rid arrives at 781.2 ps",
        "rsl_host o_pay_valid is due at 700 ps, no later than i_axi_rvalid arrives at 781.2 ps",
    ]
    rows[1] = (1700, 130, ("rsl_uci_enc", "o_pay_ready"), [("rsl_host", "i_pay_ready")])
    assert budgets.check_allowed("rsl_host", paths, 2604, rows[1:], connections) == [
        "rsl_host o_axi_rready is due at 1822.8 ps, no later than i_pay_ready arrives at 1830 ps"]


def test_every_case_is_tested():
    assert sorted(path.stem for path in CASES.glob("*.sdc")) == sorted(EXPECTED)


def test_paths_through_bits_and_loops():
    # Bit 0 of the gate comes from a source, bit 1 from a register, and
    # the compare loops through its own output
    module = {"cells": {
        "and": {"type": "$and", "port_directions": {"A": "input", "B": "input", "Y": "output"},
                "connections": {"A": [2, 11], "B": [10, 12], "Y": [20, 21]}},
        "flop": {"type": "$dff", "port_directions": {"CLK": "input", "D": "input", "Q": "output"},
                 "connections": {"CLK": [1], "D": [4], "Q": [11]}},
        "loop": {"type": "$lt", "port_directions": {"A": "input", "B": "input", "Y": "output"},
                 "connections": {"A": [5, 30], "B": ["0", "1"], "Y": [30]}},
        "join": {"type": "$or", "port_directions": {"A": "input", "B": "input", "Y": "output"},
                 "connections": {"A": [20], "B": [30], "Y": [31]}},
    }}
    sources = {2: 1, 4: 2, 5: 4}
    assert budgets.reaching(module, sources, [20, 21, 31]) == {20: 1, 21: 0, 31: 5}
