import random

import cmb_model as cm
from cmb_model import Repair


def build(t):
    rng = random.Random(5)
    hist, remapped = 5, 9
    stream = 1 << t.cfg.stream(hist)
    width = t.cfg.hist_width
    busy = (3, 6, 10)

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

    # both streams hold live history, so the repairs of the passes stay pending
    t.live(stream | 1 << t.cfg.stream(remapped))

    for row in range(32, 48):
        t.poke(hist, row, rng.getrandbits(width + 1))
    t.eng_write(remapped, 40, rng.getrandbits(width))
    t.traffic(hist, seed=3, read_pct=50, write_pct=50, lo=48, hi=63)
    for m in busy:
        t.traffic(m, seed=m, read_pct=50, write_pct=50)

    # first pass over each under traffic, both repairable
    t.tt_start(32, 63, target=hist, tracked=[hist, remapped])
    fails = t.tt_wait_passes(hist, 1, 10000, traffic_rows=range(48, 64))
    fails += t.tt_wait_passes(remapped, 1, 4000)
    t.tt_stop()
    t.wait_analysis([hist, remapped])
    t.check_analysis([hist, remapped])
    t.tt_counts([hist, remapped])

    # the second pass over macro 5 adds a fail and ends unrepairable, but its lane
    # was seeded by the pending repair, so nothing is fenced and the repair stays
    t.traffic(hist, on=False)
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.tt_start(target=hist, tracked=[hist, remapped])
    fails += t.tt_wait_passes(hist, 2, 4000)
    t.wait_analysis([hist])
    t.check_analysis([hist])
    t.fence_check()
    t.check_regs([cm.ORIGIN0 + 4 * hist, cm.REPAIR0 + 4 * hist])

    # the sweep comes back to macro 5 before macro 9's third pass
    fails += t.tt_wait_passes(hist, 3, 12000)
    fails += t.tt_wait_passes(remapped, 3, 4000)
    t.wait_analysis([remapped])
    t.note(f"{len(fails)} transparent fails expected")
    t.tt_stop()
    t.tt_counts([hist, remapped, 4])
    t.check_analysis([hist, remapped])
    t.read(cm.EVENT)

    # engine reads see the contents the faults left once the fence is lifted
    t.fence_clear(stream)
    t.fence_check()
    for row in range(32, 48):
        t.eng_read(hist, row)
    t.eng_read(remapped, 40)
    for m in busy:
        t.traffic(m, on=False)
    t.idle(100)
    t.traffic_check()
