import random

import cmb_model as cm
from cmb_model import Repair


def build(t):
    rng = random.Random(5)
    hist, remapped = 5, 9
    width = t.cfg.hist_width

    # one fault of each kind in rows 32 to 47; rows 48 to 63 carry engine traffic
    t.stuck(hist, 33, 7, 1)
    t.stuck(hist, 34, width - 1, 0)
    t.transition(hist, 36, 10, 1)
    t.transition(hist, 38, 20, 0)
    t.coupling(hist, 40, 1, 40, 2, 0, 0)
    t.coupling(hist, 43, 3, 42, 3, 1, 2)
    t.coupling(hist, 44, 60, 45, 61, 0, 1)
    t.stuck(hist, 46, width, 1)
    t.alias(hist, 47, 41)

    # a remapped row with a column entry: the spare row is tested, the macro row is not
    t.fuse(remapped, Repair(1, 40, 0, 0, 1, 30).word())
    t.stuck(remapped, 40, 3, 1)
    t.start(post_en=0)
    t.spare_defect(remapped, 0, 5, 1)

    for row in range(32, 48):
        t.poke(hist, row, rng.getrandbits(width + 1))
    t.eng_write(remapped, 40, rng.getrandbits(width))
    t.traffic(hist, seed=3, read_pct=50, write_pct=50, lo=48, hi=63)
    for m in (4, 6, 10):
        t.traffic(m, seed=m, read_pct=50, write_pct=50)

    # three passes over each, counted exactly
    t.tt_start(32, 63, target=hist, tracked=[hist, remapped])
    fails = t.tt_wait_passes(hist, 3, 30000, traffic_rows=range(48, 64))
    fails += t.tt_wait_passes(remapped, 3, 8000)
    t.note(f"{len(fails)} transparent fails expected in three passes")
    t.tt_stop()
    t.tt_counts([hist, remapped, 4])
    t.read(cm.EVENT)

    # engine reads see the contents the faults left
    t.traffic(hist, on=False)
    for row in range(32, 48):
        t.eng_read(hist, row)
    t.eng_read(remapped, 40)
    t.idle(100)
    t.traffic_check()
