"""Reference of the redundancy analyzer: March C- fail records of stuck-at
maps, the lane and allocation procedure, and an exhaustive repair solver."""

import copy
import os
import random
import sys
from dataclasses import dataclass, field

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cmb_model import CFG_DEFAULT, MARCH_CM, Repair  # noqa: E402

FAIL_STORE = 8

VERDICT_NONE, VERDICT_CLEAN, VERDICT_REPAIR, VERDICT_UNREPAIRABLE = range(4)
VERDICT_NAMES = ("none", "clean", "repairable", "unrepairable")

KINDS = ("hist", "hash", "huff")


def kind_shape(kind, cfg=CFG_DEFAULT):
    return getattr(cfg, kind + "_depth"), getattr(cfg, kind + "_width")


def macros_of(kind, cfg=CFG_DEFAULT):
    first = cfg.first(kind)
    return list(range(first, first + getattr(cfg, "num_" + kind)))


# spare defect record, cmb_defect_t

@dataclass
class Defects:
    row_bad: list = field(default_factory=lambda: [0, 0])
    row_many: list = field(default_factory=lambda: [0, 0])
    row_col: list = field(default_factory=lambda: [0, 0])
    col_bad: list = field(default_factory=lambda: [0, 0])
    col_row: list = field(default_factory=lambda: [0, 0])
    col_many: int = 0

    def word(self):
        value = self.col_many << 42
        for k in (0, 1):
            value |= self.col_bad[k] << (40 + k) | self.col_row[k] << (18 + 11 * k)
            value |= self.row_many[k] << (16 + k) | self.row_bad[k] << (14 + k)
            value |= self.row_col[k] << (7 * k)
        return value

    @classmethod
    def from_word(cls, word):
        d = cls()
        d.col_many = word >> 42 & 1
        for k in (0, 1):
            d.col_bad[k] = word >> (40 + k) & 1
            d.col_row[k] = word >> (18 + 11 * k) & 0x7FF
            d.row_many[k] = word >> (16 + k) & 1
            d.row_bad[k] = word >> (14 + k) & 1
            d.row_col[k] = word >> (7 * k) & 0x7F
        return d

    def set_spare_row(self, k, cols):
        cols = sorted(set(cols))
        self.row_bad[k] = int(bool(cols))
        self.row_many[k] = int(len(cols) > 1)
        self.row_col[k] = cols[0] if cols else 0

    def set_spare_col(self, rows):
        rows = sorted(set(rows))
        for i in (0, 1):
            self.col_bad[i] = int(i < len(rows))
            self.col_row[i] = rows[i] if i < len(rows) else 0
        self.col_many = int(len(rows) > 2)

    def row_known(self, k):
        """Recorded bad columns of spare row k and whether there are more."""
        if not self.row_bad[k] and not self.row_many[k]:
            return set(), False
        return {self.row_col[k]}, bool(self.row_many[k])

    def text(self):
        parts = []
        for k in (0, 1):
            if self.row_bad[k] or self.row_many[k]:
                parts.append(f"spare row {k} col {self.row_col[k]}"
                             + (" and more" if self.row_many[k] else ""))
        rows = [self.col_row[i] for i in (0, 1) if self.col_bad[i]]
        if rows or self.col_many:
            parts.append("spare col rows " + ",".join(map(str, rows))
                         + (" and more" if self.col_many else ""))
        return "; ".join(parts) or "none"


def repair_text(state):
    parts = []
    if state.row0_valid:
        parts.append(f"s0={state.row0}")
    if state.row1_valid:
        parts.append(f"s1={state.row1}")
    if state.col_valid:
        parts.append(f"col={state.col}")
    return "{" + " ".join(parts) + "}"


def canonical(state):
    """Fuse word with the fields of invalid entries cleared."""
    return make_state(tuple(row if valid else None for valid, row in
                            ((state.row0_valid, state.row0), (state.row1_valid, state.row1))),
                      state.col if state.col_valid else None).word()


def entries(state):
    """Spare row and logical row of each valid remap entry."""
    found = []
    if state.row0_valid:
        found.append((0, state.row0))
    if state.row1_valid:
        found.append((1, state.row1))
    return found


def make_state(slots, col):
    state = Repair()
    if slots[0] is not None:
        state.row0_valid, state.row0 = 1, slots[0]
    if slots[1] is not None:
        state.row1_valid, state.row1 = 1, slots[1]
    if col is not None:
        state.col_valid, state.col = 1, col
    return state


# fault map of one macro

@dataclass
class FaultMap:
    index: int
    kind: str
    depth: int
    width: int
    repair: Repair = field(default_factory=Repair)
    defects: Defects = field(default_factory=Defects)
    cells: dict = field(default_factory=dict)       # (row, physical bit): stuck value
    spare: list = field(default_factory=lambda: [{}, {}])
    faults: list = field(default_factory=list)
    macro: int = -1

    def stick(self, row, bit, value):
        self.cells[(row, bit)] = value

    def unused(self, state=None):
        state = self.repair if state is None else state
        return state.col if state.col_valid else self.width


@dataclass(frozen=True)
class Rec:
    seq: int
    elem: int
    opi: int
    row: int
    col: int
    multi: bool


def march_records(fm, span=None):
    """Fail records of March C- in logical space, in issue order. span is the
    number of rows of the run (the deepest macro of the run)."""
    span = fm.depth if span is None else span
    unused = fm.unused()
    words = {}
    for (row, bit), value in fm.cells.items():
        if fm.repair.spare_of(row) is None:
            words.setdefault(row, {})[bit] = value
    for k, row in entries(fm.repair):
        words[row] = fm.spare[k]

    # with stuck-at cells only, a read fails exactly where a stuck value
    # differs from the solid background, whatever was written before
    records = []
    base = 0
    for e, elem in enumerate(MARCH_CM):
        nops = len(elem.ops)
        for i, (write, pol) in enumerate(elem.ops):
            if write:
                continue
            for row, cells in words.items():
                bad = sorted(b for b, v in cells.items() if b != unused and v != pol)
                if bad:
                    pos = span - 1 - row if elem.down else row
                    records.append(Rec(base + pos * nops + i, e, i, row, bad[0], len(bad) > 1))
        base += span * nops
    records.sort(key=lambda r: r.seq)
    return records


# failing cells named by the records

@dataclass
class FailCells:
    macro: dict             # row: failing columns of the macro row
    multi_rows: set         # macro rows with a multi-bit record
    spare_cols: list        # failing columns seen in each spare row
    spare_multi: list


def fail_cells(fm, records):
    served = {row: k for k, row in entries(fm.repair)}
    cells = FailCells({}, set(), [set(), set()], [False, False])
    for rec in records:
        k = served.get(rec.row)
        if k is None:
            cells.macro.setdefault(rec.row, set()).add(rec.col)
            if rec.multi:
                cells.multi_rows.add(rec.row)
        else:
            cells.spare_cols[k].add(rec.col)
            cells.spare_multi[k] = cells.spare_multi[k] or rec.multi
    return cells


def spare_row_usable(fm, cells, k, unused):
    known, many = fm.defects.row_known(k)
    if many or cells.spare_multi[k]:
        return False
    return all(c == unused for c in known | cells.spare_cols[k])


def covers(fm, cells, state):
    unused = fm.unused(state)
    serving = {row: k for k, row in entries(state)}
    for row, cols in cells.macro.items():
        if row in serving:
            continue
        if row in cells.multi_rows or any(c != unused for c in cols):
            return False
    for k, _ in entries(state):
        if not spare_row_usable(fm, cells, k, unused):
            return False
    if unused != fm.width:
        d = fm.defects
        if d.col_many:
            return False
        for i in (0, 1):
            if d.col_bad[i] and d.col_row[i] not in serving:
                return False
    return True


def state_cost(fm, cells, state):
    """New spares of a state reached from the run's repair state under the
    rules of the analyzer, or None when the state is not reachable."""
    run = fm.repair
    if run.col_valid:
        if not state.col_valid or state.col != run.col:
            return None
        cost = 0
    else:
        if state.col_valid and state.col > fm.width:
            return None
        cost = state.col_valid
    unused = fm.unused(state)
    before = dict(entries(run))
    after = dict(entries(state))
    if len(set(after.values())) != len(after):
        return None
    if any(row >= fm.depth for row in after.values()):
        return None

    # existing entries stay, or move when their spare row is no longer usable
    for k, row in before.items():
        if after.get(k) == row:
            continue
        other = 1 - k
        if after.get(other) == row and other not in before \
                and not spare_row_usable(fm, cells, k, unused):
            cost += 1
        else:
            return None

    # new entries only on spare rows that held none
    for k, row in after.items():
        if row in before.values():
            continue
        if k in before:
            return None
        cost += 1
    return cost


# exhaustive solver

@dataclass
class Solution:
    cost: int
    state: Repair


def solve(fm, records, rows=None):
    """Cheapest reachable repair state that covers the fails, or None.

    Without rows, new entries are drawn from the rows that must be served
    for the column state tried. Any other new entry can be removed without
    uncovering a fail and saves a spare, so the minimum is the same as over
    every row. rows gives the candidate rows explicitly (every row of a
    small macro in the self-tests)."""
    cells = fail_cells(fm, records)
    width = fm.width
    run = fm.repair
    existing = [row for _, row in entries(run)]
    columns = [run.col] if run.col_valid else [None] + list(range(width + 1))
    best = None
    for col in columns:
        unused = width if col is None else col
        if rows is None:
            needed = {row for row, cols in cells.macro.items()
                      if row in cells.multi_rows or any(c != unused for c in cols)}
            if unused != width:
                needed |= {fm.defects.col_row[i] for i in (0, 1) if fm.defects.col_bad[i]}
            if len(needed - set(existing)) > 2:
                continue
            candidates = sorted(set(existing) | needed)
        else:
            candidates = sorted(set(existing) | set(rows))
        for s0 in candidates + [None]:
            for s1 in candidates + [None]:
                if s0 is not None and s0 == s1:
                    continue
                state = make_state((s0, s1), col)
                cost = state_cost(fm, cells, state)
                if cost is None or (best is not None and cost >= best.cost):
                    continue
                if covers(fm, cells, state):
                    best = Solution(cost, state)
    return best


# lane and allocator of the analyzer, as the specification gives them

class Lane:
    def __init__(self, store=FAIL_STORE):
        self.store = store
        self.entries = set()    # (row, col)
        self.must_rows = set()
        self.must_cols = set()
        self.overflow = False
        self.failed = False

    def push(self, row, col, multi):
        self.failed = True
        if row in self.must_rows:
            return

        # a must-repair column absorbs a single-bit fail only: the other bad
        # cells of a multi-bit word lie outside it, so its row must be repaired
        if col in self.must_cols:
            if multi:
                self._must_row(row)
            return
        if (row, col) in self.entries:
            if multi:
                self._must_row(row)
            return
        if multi or any(r == row for r, _ in self.entries):
            self._must_row(row)
            return
        if len({r for r, c in self.entries if c == col}) >= 2:
            self._must_col(col)
            return
        if len(self.entries) >= self.store:
            self.overflow = True
            return
        self.entries.add((row, col))

    # entries of a line that becomes must-repair are released, and more lines
    # than spares of that kind overflow
    def _must_row(self, row):
        self.must_rows.add(row)
        self.entries = {e for e in self.entries if e[0] != row}
        if len(self.must_rows) > 2:
            self.overflow = True

    def _must_col(self, col):
        self.must_cols.add(col)
        self.entries = {e for e in self.entries if e[1] != col}
        if len(self.must_cols) > 1:
            self.overflow = True


@dataclass
class Result:
    verdict: int
    overflow: bool = False
    new_spares: int = 0
    proposal: Repair = None
    defects: Defects = None


def lane_of(records, store=FAIL_STORE):
    lane = Lane(store)
    for rec in records:
        lane.push(rec.row, rec.col, rec.multi)
    return lane


def fit_rows(fm, lane, col, new_col):
    """Row entries for one column state, or None."""
    width = fm.width
    unused = width if col is None else col
    if any(c != unused for c in lane.must_cols):
        return None
    run = fm.repair
    served = {row: k for k, row in entries(run)}

    usable = []
    for k in (0, 1):
        known, many = fm.defects.row_known(k)
        ok = not many and all(c == unused for c in known)
        for (row, c) in lane.entries:
            if served.get(row) == k and c != unused:
                ok = False
        if any(served.get(row) == k for row in lane.must_rows):
            ok = False
        usable.append(ok)

    needed = {row for (row, c) in lane.entries if row not in served and c != unused}
    needed |= {row for row in lane.must_rows if row not in served}
    if unused != width:
        d = fm.defects
        if d.col_many:
            return None
        needed |= {d.col_row[i] for i in (0, 1) if d.col_bad[i] and d.col_row[i] not in served}

    slots = [None, None]
    cost = int(new_col)
    held = {k for k, _ in entries(run)}
    for k, row in entries(run):
        if usable[k]:
            slots[k] = row
    for k, row in entries(run):
        if usable[k]:
            continue
        other = 1 - k
        if other in held or not usable[other]:
            return None
        slots[other] = row
        cost += 1
    for row in sorted(needed):
        free = [k for k in (0, 1) if slots[k] is None and k not in held and usable[k]]
        if not free or row >= fm.depth:
            return None
        slots[free[0]] = row
        cost += 1
    return cost, make_state(slots, col)


def allocate(fm, lane, records=None):
    """Allocation as the specification gives it. With the run's records, the
    spare-row columns tried include the spare-row fails of the run."""
    if not lane.failed:
        return Result(VERDICT_CLEAN, False, 0, copy.copy(fm.repair))
    if lane.overflow:
        return Result(VERDICT_UNREPAIRABLE, True)
    run = fm.repair
    if run.col_valid:
        options = [(run.col, False)]
    else:
        residual = {c for _, c in lane.entries} | lane.must_cols
        d = fm.defects if records is None else defects_after(fm, records)
        spare = {d.row_col[k] for k in (0, 1) if d.row_bad[k] and not d.row_many[k]}
        options = ([(None, False)] + [(c, True) for c in sorted(residual)]
                   + [(c, True) for c in sorted(spare - residual)])
    best = None
    for col, new_col in options:
        found = fit_rows(fm, lane, col, new_col)
        if found is not None and (best is None or found[0] < best[0]):
            best = found
    if best is None:
        return Result(VERDICT_UNREPAIRABLE)
    return Result(VERDICT_REPAIR, False, best[0], best[1])


def defects_after(fm, records):
    """Spare defect record after the run: spare-row fails add to it."""
    d = copy.deepcopy(fm.defects)
    served = {row: k for k, row in entries(fm.repair)}
    for k in (0, 1):
        seen = [r for r in records if served.get(r.row) == k]
        if not seen:
            continue
        known, many = d.row_known(k)
        cols = known | {r.col for r in seen}
        many = many or any(r.multi for r in seen) or len(cols) > 1
        if not d.row_bad[k]:
            d.row_col[k] = min(r.col for r in seen)
        d.row_bad[k] = 1
        d.row_many[k] = int(many)
    return d


def reference(fm, records):
    result = allocate(fm, lane_of(records), records)
    result.defects = defects_after(fm, records)
    return result


# random fault maps

FAULT_WEIGHTS = {
    "cell": 34,
    "word": 12,
    "cluster": 8,
    "row": 7,
    "column": 4,
    "segment": 8,
    "spare_row": 11,
    "spare_col": 6,
    "hidden": 4,
    "scatter": 2,
}

CLASS_WEIGHTS = {"hist": 2, "hash": 1, "huff": 1}


class MapGen:
    """Random stuck-at fault maps. Faults gather on a few hot rows and
    columns of each map, as real defects do, so that many maps sit near the
    limit of two spare rows and one spare column."""

    def __init__(self, seed):
        self.rng = random.Random(seed)

    def fault_count(self):
        rng = self.rng
        if rng.random() < 0.04:
            return 0
        count = 1
        while count < 7 and rng.random() < 0.5:
            count += 1
        return count

    def make(self, index, kind=None):
        rng = self.rng
        if kind is None:
            kind = rng.choices(list(CLASS_WEIGHTS), list(CLASS_WEIGHTS.values()))[0]
        depth, width = kind_shape(kind)
        fm = FaultMap(index, kind, depth, width)

        # fuse repairs from an earlier test
        if rng.random() < 0.35:
            rows = rng.sample(range(depth), 2)
            fm.repair = make_state(tuple(r if rng.random() < 0.6 else None for r in rows),
                                   rng.randrange(width + 1) if rng.random() < 0.4 else None)

        self.hot_rows = rng.sample(range(depth), 3)
        self.hot_cols = rng.sample(range(width), 2)
        self.spare_known = [set(), set()]
        self.col_known = set()
        for _ in range(self.fault_count()):
            name = rng.choices(list(FAULT_WEIGHTS), list(FAULT_WEIGHTS.values()))[0]
            getattr(self, "add_" + name)(fm)
        for k in (0, 1):
            fm.defects.set_spare_row(k, self.spare_known[k])
        fm.defects.set_spare_col(self.col_known)
        return fm

    def row(self, fm):
        rng = self.rng
        roll = rng.random()
        if roll < 0.3:
            return rng.choice(self.hot_rows)
        if roll < 0.36 and entries(fm.repair):
            return rng.choice(entries(fm.repair))[1]
        return rng.randrange(fm.depth)

    def col(self, fm):
        rng = self.rng
        roll = rng.random()
        if roll < 0.3:
            return rng.choice(self.hot_cols)
        if roll < 0.35:
            return fm.width
        if roll < 0.4 and fm.repair.col_valid:
            return fm.repair.col
        return rng.randrange(fm.width)

    def value(self):
        return self.rng.randrange(2)

    def add_cell(self, fm):
        row, col, v = self.row(fm), self.col(fm), self.value()
        fm.stick(row, col, v)
        fm.faults.append(f"cell ({row},{col})={v}")

    def add_word(self, fm):
        rng = self.rng
        row = self.row(fm)
        cols = rng.sample(range(fm.width + 1), rng.randint(2, 4))
        for c in cols:
            fm.stick(row, c, self.value())
        fm.faults.append(f"word row {row} cols {','.join(map(str, sorted(cols)))}")

    def add_cluster(self, fm):
        rng = self.rng
        nrows, ncols = rng.randint(2, 3), rng.randint(1, 3)
        row = rng.randrange(fm.depth - nrows + 1)
        col = rng.randrange(fm.width + 2 - ncols)
        v = self.value()
        for r in range(row, row + nrows):
            for c in range(col, col + ncols):
                fm.stick(r, c, v)
        fm.faults.append(f"cluster rows {row}-{row + nrows - 1} cols {col}-{col + ncols - 1}={v}")

    def add_row(self, fm):
        row = self.row(fm)
        uniform = self.rng.random() < 0.5
        v = self.value()
        for c in range(fm.width + 1):
            fm.stick(row, c, v if uniform else self.value())
        fm.faults.append(f"row {row}" + (f"={v}" if uniform else " mixed"))

    def add_column(self, fm):
        col = self.col(fm)
        v = self.value()
        for r in range(fm.depth):
            fm.stick(r, col, v)
        fm.faults.append(f"column {col}={v}")

    def add_segment(self, fm):
        rng = self.rng
        col = self.col(fm)
        length = rng.randint(3, 16)
        row = rng.randrange(fm.depth - length + 1)
        v = self.value()
        for r in range(row, row + length):
            fm.stick(r, col, v)
        fm.faults.append(f"segment col {col} rows {row}-{row + length - 1}={v}")

    def add_spare_row(self, fm):
        rng = self.rng
        k = rng.randrange(2)
        cols = [self.col(fm) for _ in range(1 if rng.random() < 0.8 else 2)]
        for c in cols:
            fm.spare[k][c] = self.value()
        recorded = rng.random() < 0.5
        if recorded:
            self.spare_known[k] |= set(cols)
        fm.faults.append(f"spare row {k} cols {','.join(map(str, cols))}"
                         + (" recorded" if recorded else ""))

    def add_spare_col(self, fm):
        rng = self.rng
        rows = [self.row(fm) for _ in range(rng.choice((1, 1, 2, 3)))]
        for r in rows:
            fm.stick(r, fm.width, self.value())
        recorded = rng.random() < 0.8
        if recorded:
            self.col_known |= set(rows)
        fm.faults.append(f"spare col rows {','.join(map(str, rows))}"
                         + (" recorded" if recorded else ""))

    def add_hidden(self, fm):
        if not entries(fm.repair):
            self.add_cell(fm)
            return
        row = self.rng.choice(entries(fm.repair))[1]
        col, v = self.col(fm), self.value()
        fm.stick(row, col, v)
        fm.faults.append(f"remapped cell ({row},{col})={v}")

    def add_scatter(self, fm):
        rng = self.rng
        count = rng.randint(9, 12)
        for _ in range(count):
            fm.stick(rng.randrange(fm.depth), rng.randrange(fm.width), self.value())
        fm.faults.append(f"scatter of {count} cells")


def random_maps(count, seed):
    gen = MapGen(seed)
    return [gen.make(i) for i in range(count)]
