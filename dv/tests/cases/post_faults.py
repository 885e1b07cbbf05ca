import cmb_model as cm


def build(t):
    t.stuck(2, 2000, 40, 1)
    t.transition(9, 17, 3, 1)
    t.alias(17, 4, 900)
    t.coupling(23, 100, 1, 99, 1, 0, 0)
    t.straps(post_en=1, budget=0)
    t.reset()

    # refused while the fuse load and POST run
    t.write(cm.PROG0, 0x8)
    t.write(cm.MASK, 1)
    t.write(cm.CTRL, cm.START)
    t.read(cm.STATUS, care=~cm.ST_FUSE_BUSY)
    t.read(cm.MASK)
    t.boot()
    t.check_regs([cm.STATUS, cm.EVENT, cm.MACRO_FAIL, cm.RUN_FAILS, cm.CAP_INFO, cm.BUDGET])
    for m in range(t.cfg.num_macros):
        t.read(cm.FAIL_CNT0 + 4 * m)
    t.write(cm.PROG0, 0x8)
    t.read(cm.PROG0)

    # a software run clears only its own macros
    t.run([2, 9], lo=0, hi=31)
    t.read(cm.FAIL_CNT0 + 4 * 17)
