import random

import cmb_model as cm

def build(t):
    t.start(post_en=0)
    t.write(cm.ECC_THRESH, 1)
    t.tt_follow()
    t.tt_start(lo=0, hi=7)

    # software runs on one history macro each, with the block's own TARGET_GO to
    # the macro at every offset from 40 cycles before its grant to 6 after
    pick = random.Random(7)
    for offset in range(-40, 7):
        m = pick.randrange(t.cfg.num_hist)
        t.hold_window_run(m, offset)
        t.idle(400)
    t.tt_stop()
    t.tt_follow(False)
    t.check_regs([cm.STATUS, cm.EVENT])
