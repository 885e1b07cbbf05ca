import cmb_model as cm

RANDOM_INIT = True
SEED = 23


def build(t):
    t.stuck(11, 1500, 60, 0)
    t.straps(post_en=1, budget=0)
    t.reset()
    t.boot()
    t.check_regs([cm.STATUS, cm.EVENT, cm.MACRO_FAIL, cm.FAIL_CNT0 + 44, cm.BUDGET])
    t.run([11], lo=1490, hi=1510)
