import random

import cmb_model as cm
from cmb_model import Repair


def build(t):
    rng = random.Random(12)
    plain, shifted = 6, 13
    width = t.cfg.hist_width
    column = 40

    # stuck cells of the column that carries no data: physical bit W without a
    # column entry, the replaced column behind one
    for row, value in ((3, 1), (9, 0), (10, 1), (22, 1)):
        t.stuck(plain, row, width, value)
    t.fuse(shifted, Repair(0, 0, 0, 0, 1, column).word())
    for row, value in ((4, 0), (9, 1), (17, 1)):
        t.stuck(shifted, row, column, value)
    t.start(post_en=0)

    for m in (plain, shifted):
        for row in range(32):
            t.eng_write(m, row, rng.getrandbits(width))

    # exact passes over both macros: no check fails, results untouched
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.tt_start(0, 31, target=plain, tracked=[plain, shifted])
    t.tt_wait_passes(plain, 2, 12000)
    t.tt_wait_passes(shifted, 2, 12000)
    t.tt_stop()
    t.tt_counts([plain, shifted])
    t.check_analysis([plain, shifted], notes=False)
    t.read_field(cm.EVENT, 7, 1, 0, 0)
    t.fence_check()

    # the engine reads its data back, the copy into bit W unseen
    for m in (plain, shifted):
        for row in range(32):
            t.eng_read(m, row)

    # a March run in logical space agrees, in physical space it finds the cells
    t.run([plain, shifted], lo=0, hi=31)
    t.check_analysis([plain, shifted])
    t.run([plain, shifted], lo=0, hi=31, phys=True)
