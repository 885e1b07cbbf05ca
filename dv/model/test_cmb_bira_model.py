"""Hand-worked checks of the redundancy analysis reference. Runs under pytest or alone."""

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cmb_bira_model as bm  # noqa: E402
import cmb_model as cm  # noqa: E402
from cmb_bira_model import Defects, FaultMap, Rec, make_state  # noqa: E402


def new_map(kind, repair=None, depth=None, width=None):
    d, w = bm.kind_shape(kind)
    fm = FaultMap(0, kind, depth or d, width or w)
    if repair is not None:
        fm.repair = repair
    return fm


def analyze(fm):
    records = bm.march_records(fm)
    return records, bm.reference(fm, records), bm.solve(fm, records)


def check_proposal(fm, records, result):
    """A repairable reference result must be a reachable covering state."""
    cells = bm.fail_cells(fm, records)
    assert bm.covers(fm, cells, result.proposal)
    assert bm.state_cost(fm, cells, result.proposal) == result.new_spares


def test_defect_word_layout():
    d = Defects()
    d.row_col[1] = 0x55
    assert d.word() == 0x55 << 7
    d = Defects()
    d.set_spare_row(0, [9, 3])
    assert d.word() == 1 << 16 | 1 << 14 | 3
    d = Defects()
    d.set_spare_col([2047, 5, 9])
    assert d.word() == 1 << 42 | 3 << 40 | 9 << 29 | 5 << 18
    word = random.Random(3).getrandbits(43)
    assert Defects.from_word(word).word() == word


def test_row_in_two_columns_beyond_column_spare():
    # stuck-at-1 in column 3 fails the r0 reads, stuck-at-0 in column 9 the r1 reads
    fm = new_map("huff")
    fm.stick(5, 3, 1)
    fm.stick(5, 9, 0)
    records, ref, sol = analyze(fm)
    assert records == [Rec(522, 1, 0, 5, 3, False), Rec(1546, 2, 0, 5, 9, False),
                       Rec(3572, 3, 0, 5, 3, False), Rec(4596, 4, 0, 5, 9, False),
                       Rec(4613, 5, 0, 5, 3, False)]
    lane = bm.lane_of(records)
    assert lane.must_rows == {5} and not lane.entries
    assert ref.verdict == bm.VERDICT_REPAIR and ref.new_spares == 1
    assert ref.proposal.word() == make_state((5, None), None).word()
    assert sol.cost == 1
    check_proposal(fm, records, ref)

    # both spare rows already in use: the single column cannot take two columns
    fm.repair = make_state((100, 200), None)
    records, ref, sol = analyze(fm)
    assert len(records) == 5
    assert ref.verdict == bm.VERDICT_UNREPAIRABLE and not ref.overflow
    assert sol is None


def test_fail_in_remapped_row():
    fm = new_map("hash", make_state((100, None), None))
    fm.spare[0][7] = 1
    fm.stick(100, 20, 1)    # the macro row behind the spare is never read
    records, ref, sol = analyze(fm)
    assert [(r.elem, r.row, r.col, r.multi) for r in records] == \
        [(1, 100, 7, False), (3, 100, 7, False), (5, 100, 7, False)]
    cells = bm.fail_cells(fm, records)
    assert cells.macro == {} and cells.spare_cols == [{7}, set()]

    # moving the entry and a new column 7 cost one spare each, the move is tried first
    assert ref.verdict == bm.VERDICT_REPAIR and ref.new_spares == 1
    assert ref.proposal.word() == make_state((None, 100), None).word()
    assert sol.cost == 1
    check_proposal(fm, records, ref)
    assert bm.covers(fm, cells, make_state((100, None), 7))
    assert not bm.covers(fm, cells, fm.repair)
    assert ref.defects.row_bad == [1, 0] and ref.defects.row_col[0] == 7

    # spare row 1 is known bad in column 7 too, so only the column helps
    fm.defects.set_spare_row(1, [7])
    records, ref, sol = analyze(fm)
    assert ref.proposal.word() == make_state((100, None), 7).word()
    assert ref.new_spares == 1 and sol.cost == 1

    # with both spare rows held, the entry has nowhere to move
    fm.repair = make_state((100, 300), None)
    fm.defects = Defects()
    fm.spare[0][7] = 1
    fm.spare[0][30] = 0
    records, ref, sol = analyze(fm)
    assert ref.verdict == bm.VERDICT_UNREPAIRABLE and sol is None


def test_fail_in_spare_column_with_column_entry():
    # logical bit 71 sits in physical column 72 once column 10 is replaced
    fm = new_map("hist", make_state((None, None), 10))
    fm.stick(200, 72, 0)
    records, ref, sol = analyze(fm)
    assert [(r.elem, r.opi, r.row, r.col, r.multi) for r in records] == \
        [(2, 0, 200, 72, False), (4, 0, 200, 72, False)]
    assert ref.verdict == bm.VERDICT_REPAIR and ref.new_spares == 1
    assert ref.proposal.word() == make_state((200, None), 10).word()
    assert sol.cost == 1
    check_proposal(fm, records, ref)

    # without a column entry physical column 72 is only a copy and is not read
    fm.repair = cm.Repair()
    records, ref, _ = analyze(fm)
    assert records == [] and ref.verdict == bm.VERDICT_CLEAN

    # a recorded bad cell of the spare column forbids a new column entry
    # unless its row gets a spare row
    fm = new_map("hist")
    fm.defects.set_spare_col([40])
    for row in (10, 11, 12):
        fm.stick(row, 6, 1)
    records, ref, sol = analyze(fm)
    assert ref.verdict == bm.VERDICT_REPAIR and ref.new_spares == 2
    assert ref.proposal.word() == make_state((40, None), 6).word()
    assert sol.cost == 2
    fm.defects.set_spare_col([40, 41, 42])
    records, ref, sol = analyze(fm)
    assert ref.verdict == bm.VERDICT_UNREPAIRABLE and sol is None


def test_three_scattered_cells():
    fm = new_map("hist")
    for row, col in ((10, 5), (700, 40), (1500, 66)):
        fm.stick(row, col, 1)
    records, ref, sol = analyze(fm)
    assert len(records) == 9
    assert [r.seq for r in records[:3]] == [2048 + 20, 2048 + 1400, 2048 + 3000]
    assert [(r.elem, r.row) for r in records[3:6]] == [(3, 1500), (3, 700), (3, 10)]
    lane = bm.lane_of(records)
    assert lane.entries == {(10, 5), (700, 40), (1500, 66)} and not lane.overflow

    # no row pair covers three rows, every column works, the lowest is kept
    assert ref.verdict == bm.VERDICT_REPAIR and ref.new_spares == 3
    assert ref.proposal.word() == make_state((700, 1500), 5).word()
    assert sol.cost == 3
    check_proposal(fm, records, ref)

    # a fourth cell on a fourth row and column is beyond three spares
    fm.stick(1800, 12, 0)
    _, ref, sol = analyze(fm)
    assert ref.verdict == bm.VERDICT_UNREPAIRABLE and not ref.overflow and sol is None


def test_overflow():
    fm = new_map("huff")
    for i in range(9):
        fm.stick(20 + 40 * i, 2 + 3 * i, 1)
    records, ref, sol = analyze(fm)
    assert len(records) == 27
    assert ref.verdict == bm.VERDICT_UNREPAIRABLE and ref.overflow
    assert sol is None

    # eight distinct entries fit the store
    del fm.cells[(20 + 40 * 8, 26)]
    records, ref, _ = analyze(fm)
    assert ref.verdict == bm.VERDICT_UNREPAIRABLE and not ref.overflow


def test_lane_rules():
    lane = bm.Lane()
    for row, col, multi in ((4, 1, False), (4, 1, False), (7, 1, False), (9, 2, True),
                            (9, 30, False), (11, 1, False), (12, 1, False), (13, 5, False)):
        lane.push(row, col, multi)
    assert lane.must_rows == {9} and lane.must_cols == {1}
    assert lane.entries == {(13, 5)}

    # a multi-bit fail in a must-repair column still needs its row
    lane.push(20, 1, True)
    assert lane.must_rows == {9, 20}
    lane.push(21, 1, False)
    assert lane.must_rows == {9, 20} and lane.entries == {(13, 5)}


def test_reachable_states():
    fm = new_map("hash", make_state((100, None), None))
    fm.spare[0][7] = 1
    records = bm.march_records(fm)
    cells = bm.fail_cells(fm, records)
    assert bm.state_cost(fm, cells, make_state((None, 100), None)) == 1
    assert bm.state_cost(fm, cells, make_state((100, 5), 7)) == 2
    assert bm.state_cost(fm, cells, make_state((None, None), None)) is None
    assert bm.state_cost(fm, cells, make_state((None, 100), 7)) is None
    assert bm.state_cost(fm, cells, make_state((5, 100), None)) is None
    assert bm.state_cost(fm, cells, make_state((100, 100), None)) is None
    assert bm.state_cost(fm, cells, make_state((100, fm.depth), None)) is None
    assert bm.state_cost(fm, cells, make_state((100, None), fm.width + 1)) is None

    # an existing column entry never changes
    fm.repair = make_state((100, None), 3)
    assert bm.state_cost(fm, cells, make_state((100, None), 3)) == 0
    assert bm.state_cost(fm, cells, make_state((100, None), 7)) is None
    assert bm.state_cost(fm, cells, make_state((100, None), None)) is None


def test_multi_word_across_bad_column():
    fm = new_map("hash")
    for row in range(fm.depth):
        fm.stick(row, 23, 0)
    fm.stick(600, 54, 0)
    records, ref, sol = analyze(fm)
    assert sum(r.multi for r in records) == 2
    assert ref.verdict == bm.VERDICT_REPAIR and ref.new_spares == 2
    assert ref.proposal.word() == make_state((600, None), 23).word()
    assert sol.cost == 2
    check_proposal(fm, records, ref)


def test_free_spare_row_defect_outside_fail_columns():
    # spare row 1 can only serve with column 11 unused, a column with no fail,
    # which the allocator tries after the fail columns
    fm = new_map("hist")
    fm.defects.set_spare_row(1, [11])
    fm.spare[1][11] = 1
    for col in (20, 55):
        fm.stick(1294, col, 1)
    for col in range(fm.width + 1):
        fm.stick(1798, col, 0)
    records, ref, sol = analyze(fm)
    assert sol.cost == 3 and sol.state.word() == make_state((1294, 1798), 11).word()
    assert ref.verdict == bm.VERDICT_REPAIR and ref.new_spares == 3
    assert bm.canonical(ref.proposal) == bm.canonical(sol.state)


def test_march_matches_transaction_model():
    rng = random.Random(11)
    for trial in range(60):
        depth, width = (rng.choice((8, 16, 33)), rng.choice((4, 9)))
        fm = FaultMap(trial, "huff", depth, width)
        if rng.random() < 0.6:
            rows = rng.sample(range(depth), 2)
            fm.repair = make_state(tuple(r if rng.random() < 0.6 else None for r in rows),
                                   rng.randrange(width + 1) if rng.random() < 0.5 else None)
        for _ in range(rng.randint(0, 8)):
            fm.stick(rng.randrange(depth), rng.randrange(width + 1), rng.randrange(2))
        for k in (0, 1):
            for _ in range(rng.randint(0, 2)):
                fm.spare[k][rng.randrange(width + 1)] = rng.randrange(2)
        macro = cm.Macro(0, depth, width)
        macro.repair = fm.repair
        for (row, bit), value in fm.cells.items():
            macro.add_stuck(row, bit, value)
        for k in (0, 1):
            for bit, value in fm.spare[k].items():
                macro.force_spare(k, bit, value)
        span = depth + rng.choice((0, 0, 5))
        fails = cm.march_macro(macro, cm.MARCH_CM, False, 0, span - 1, 0)
        expected = [Rec(f.seq, f.elem, f.opi, f.row, f.col, f.multi) for f in fails]
        assert bm.march_records(fm, span) == expected, f"trial {trial}"


def test_march_full_size_maps():
    for fm in bm.random_maps(6, 5):
        macro = cm.Macro(0, fm.depth, fm.width)
        macro.repair = fm.repair
        for (row, bit), value in fm.cells.items():
            macro.add_stuck(row, bit, value)
        for k in (0, 1):
            for bit, value in fm.spare[k].items():
                macro.force_spare(k, bit, value)
        fails = cm.march_macro(macro, cm.MARCH_CM, False, 0, fm.depth - 1, 0)
        assert bm.march_records(fm) == [Rec(f.seq, f.elem, f.opi, f.row, f.col, f.multi)
                                         for f in fails]


def tiny_map(rng, index):
    depth, width = 8, 4
    fm = FaultMap(index, "huff", depth, width)
    if rng.random() < 0.5:
        rows = rng.sample(range(depth), 2)
        fm.repair = make_state(tuple(r if rng.random() < 0.6 else None for r in rows),
                               rng.randrange(width + 1) if rng.random() < 0.4 else None)
    for _ in range(rng.randint(0, 5)):
        fm.stick(rng.randrange(depth), rng.randrange(width + 1), rng.randrange(2))
    for k in (0, 1):
        if rng.random() < 0.3:
            fm.spare[k][rng.randrange(width + 1)] = rng.randrange(2)
        if rng.random() < 0.2:
            fm.defects.set_spare_row(k, [rng.randrange(width + 1)])
    if rng.random() < 0.2:
        fm.defects.set_spare_col(rng.sample(range(depth), rng.randint(1, 3)))
    return fm


def test_solver_against_every_row():
    rng = random.Random(7)
    repairable = 0
    for i in range(400):
        fm = tiny_map(rng, i)
        records = bm.march_records(fm)
        fast = bm.solve(fm, records)
        full = bm.solve(fm, records, rows=range(fm.depth))
        assert (fast is None) == (full is None), f"map {i}"
        if fast is not None:
            repairable += 1
            assert fast.cost == full.cost, f"map {i}"
    assert 50 < repairable < 380


def test_reference_within_solver():
    for fm in bm.random_maps(300, 9):
        records = bm.march_records(fm)
        ref = bm.reference(fm, records)
        sol = bm.solve(fm, records)
        if ref.verdict == bm.VERDICT_CLEAN:
            assert not records and sol.cost == 0
        elif ref.verdict == bm.VERDICT_REPAIR:
            check_proposal(fm, records, ref)
            assert sol is not None and sol.cost <= ref.new_spares


def test_generator_is_fixed():
    first = [fm.faults for fm in bm.random_maps(50, 1)]
    again = [fm.faults for fm in bm.random_maps(50, 1)]
    assert first == again
    assert {fm.kind for fm in bm.random_maps(50, 1)} == set(bm.KINDS)


def main():
    tests = [(name, fn) for name, fn in sorted(globals().items()) if name.startswith("test_")]
    failed = 0
    for name, fn in tests:
        try:
            fn()
            print(f"PASS {name}")
        except AssertionError as error:
            failed += 1
            print(f"FAIL {name}: {error}")
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
