import random

import cmb_model as cm

WINDOWS = 24


def build(t):
    t.start(post_en=0)
    t.write(cm.ECC_THRESH, 1)
    t.tt_follow()
    t.tt_start(lo=0, hi=7)

    # software runs on one history macro each, with the block's own TARGET_GO to
    # the macro from 40 cycles before its grant to 6 after
    pick = random.Random(7)
    for _ in range(WINDOWS):
        m = pick.randrange(t.cfg.num_hist)
        t.hold_window_run(m, pick.randint(-40, 6))
        t.idle(400)
    t.tt_stop()
    t.tt_follow(False)
    t.check_regs([cm.STATUS, cm.EVENT])
