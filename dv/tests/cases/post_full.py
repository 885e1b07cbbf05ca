import cmb_model as cm


def build(t):
    t.straps(post_en=1, budget=8)
    t.reset()
    t.boot(report=True)
    t.check_regs([cm.STATUS, cm.EVENT, cm.BUDGET, cm.MACRO_FAIL])
    for m in range(t.cfg.num_macros):
        t.read(cm.FAIL_CNT0 + 4 * m)
