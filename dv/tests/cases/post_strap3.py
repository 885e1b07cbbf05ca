import cmb_model as cm


def build(t):
    t.straps(post_en=1, budget=3)
    t.reset()
    t.boot()
    t.check_waves()
    t.check_regs([cm.BUDGET, cm.STATUS, cm.EVENT, cm.MACRO_FAIL])
