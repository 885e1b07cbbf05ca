import cmb_model as cm
from cmb_model import Repair

SMALL = True


def build(t):
    t.stuck(0, 10, 3, 1)
    t.stuck(2, 4, 15, 0)
    t.fuse(1, Repair(1, 7, 0, 0, 1, 2).word())
    t.stuck(1, 7, 0, 1)
    t.straps(post_en=1, budget=0)

    # rst_ni again during the fuse load and during each POST wave
    for hold in (3, 17, 150, 400, 700, 1000):
        t.reset()
        t.idle(hold)
    t.reset()
    t.boot()
    t.check_waves()
    t.check_regs([cm.STATUS, cm.EVENT, cm.MACRO_FAIL, cm.REPAIR0 + 4, cm.BUDGET])
    for m in range(t.cfg.num_macros):
        t.read(cm.FAIL_CNT0 + 4 * m)

    # rst_ni during a software run, with a read in the first cycle after it
    t.configure([0, 3], lo=0, hi=63)
    t.launch()
    t.idle(100)
    t.reset()
    t.read(cm.ID)
    t.boot()
    t.check_regs([cm.STATUS, cm.EVENT, cm.MACRO_FAIL, cm.RUN_FAILS, cm.CAP_INFO])

    # trst_ni during POST leaves it alone
    t.reset()
    t.idle(300)
    t.tap_trst()
    t.tap_idcode()
    t.boot()
    t.check_regs([cm.STATUS, cm.EVENT, cm.MACRO_FAIL])
    t.run([0, 2], lo=0, hi=63)
