import numpy as np
import pytest

from dv.model.fer import (ADAPTIVE, ADAPTIVE_FAST, COMBINED_FIXED, COMBINED_FLOAT, FIRST_PASS, FIXED, FLOAT_ADAPTIVE,
                          WRONG_PASSES, WRONG_TRIALS, chunk_counts, combine_counts, crossing, main, wilson)


def test_crossing_interpolates_in_log_domain():
    # one decade per dB through 1e-2 at 0.5 dB
    snrs = (0.0, 1.0, 2.0)
    rates = (10 ** -1.5, 10 ** -2.5, 10 ** -3.5)
    assert abs(crossing(snrs, rates) - 0.5) < 1e-9
    assert np.isnan(crossing(snrs, (0.5, 0.3, 0.2)))


def test_wilson_interval():
    low, high = wilson(20, 2000)
    assert low < 0.01 < high
    assert abs(low - 0.0065) < 5e-4 and abs(high - 0.0154) < 5e-4
    assert wilson(0, 20000)[0] == 0.0 and wilson(0, 20000)[1] < 2e-4


def test_adaptive_columns_leave_the_others_alone():
    task = (39, 432, -4.5, 200, (7, 4, 39, 0, 0), False, False)
    plain = chunk_counts(task + (False,))
    both = chunk_counts(task + (True,))
    assert np.array_equal(plain[:ADAPTIVE], both[:ADAPTIVE]) and not plain[ADAPTIVE:].any()
    # nearly every frame at this point passes in its first pass, and first passes decide no more than all
    for which in (ADAPTIVE, ADAPTIVE_FAST, FLOAT_ADAPTIVE):
        assert 150 <= both[FIRST_PASS[which]] <= 200
    assert abs(int(both[ADAPTIVE]) - int(both[FIXED])) <= 3


def test_combine_counts_columns():
    single = combine_counts((1, -7.0, 100, (3, 1)))
    assert single[WRONG_TRIALS] == 0 and single[WRONG_PASSES] == 0
    combined = combine_counts((4, -10.0, 100, (3, 4)))
    assert combined[WRONG_TRIALS] == 300
    assert combined[COMBINED_FIXED] == combined[COMBINED_FLOAT] == combined[WRONG_PASSES] == 0
    # four bursts at a point where one burst alone fails nearly always
    assert combine_counts((1, -13.0, 100, (3, 1)))[COMBINED_FIXED] > 90


def test_combining_runs_only_the_chosen_burst_counts(capsys):
    main(["--configs", "none", "--combine", "--bursts", "4", "--frames", "100"])
    out = capsys.readouterr().out
    assert "\n4 bursts, right hypothesis" in out and "1 burst, " not in out and "2 bursts, " not in out
    assert "gain over one burst" not in out
    assert "wrong hypotheses that passed the CRC and the SFN-bit check: 0 of 1200" in out
    assert "gap PBCH, 4 bursts combined" in out and "gap PBCH, 2 bursts" not in out
    with pytest.raises(SystemExit):
        main(["--configs", "none", "--combine", "--bursts", "3"])
