import cmb_model as cm
from cmb_model import Repair, parse_prog


def build(t):
    huff, hist = 20, 3
    prog = parse_prog("up(w1) down(r1)")
    saved = Repair(1, 100, 0, 0, 1, 12).word()

    # POST running: a program write and a START over the TAP are refused
    t.straps(post_en=1, budget=8)
    t.reset()
    t.idle(100)
    t.tap_setup(True, True, False)
    t.tap_access(cm.PROG0 + 4 * 2, prog[0].word(), write=True)
    t.tap_access(cm.CTRL, cm.START, write=True)
    t.boot()
    t.check_regs([cm.PROG0 + 4 * 2, cm.STATUS])

    # waiting for RELEASE: a REPAIR entry the fuse load would drop is refused,
    # a valid one is taken
    t.straps(post_en=0)
    t.reset()
    t.boot()
    t.tap_access(cm.REPAIR0 + 4 * huff, Repair(1, 600, 0, 0, 0, 0).word(), write=True)
    t.tap_access(cm.REPAIR0 + 4 * huff, Repair(0, 0, 1, 7, 1, 37).word(), write=True)
    t.tap_access(cm.REPAIR0 + 4 * huff, saved & ~(1 << 7 | 0x7F), write=True)
    t.tap_access(cm.REPAIR0 + 4 * huff)
    t.check_regs([cm.REPAIR0 + 4 * huff, cm.ORIGIN0 + 4 * huff])

    # a run active: START, program, REPAIR, mask and run register writes over the TAP
    t.configure([hist], lo=0, hi=2047)
    t.launch()
    t.tap_access(cm.CTRL, cm.START, write=True)
    t.tap_access(cm.CTRL, cm.START | cm.LOCK, write=True)
    for i, elem in enumerate(prog):
        t.tap_access(cm.PROG0 + 4 * i, elem.word(), write=True)
    t.tap_access(cm.REPAIR0 + 4 * hist, saved, write=True)
    t.tap_access(cm.MASK, 1, write=True)
    t.tap_access(cm.RUN_CFG, 1, write=True)
    t.tap_access(cm.SKIP, 3, write=True)
    t.read(cm.STATUS)
    t.wait_run()
    t.check_results()
    t.check_regs([cm.PROG0, cm.PROG0 + 4, cm.REPAIR0 + 4 * hist, cm.CTRL, cm.MASK, cm.RUN_CFG,
                  cm.SKIP])

    # the same writes are taken once the run has ended
    for i, elem in enumerate(prog):
        t.tap_access(cm.PROG0 + 4 * i, elem.word(), write=True)
    t.tap_access(cm.REPAIR0 + 4 * hist, saved, write=True)
    t.check_regs([cm.PROG0, cm.PROG0 + 4, cm.REPAIR0 + 4 * hist, cm.ORIGIN0 + 4 * hist])

    # after RELEASE every REPAIR write is refused
    t.release()
    t.tap_access(cm.REPAIR0 + 4 * hist, 0, write=True)
    t.tap_access(cm.REPAIR0 + 4 * 16, saved, write=True)
    t.check_regs([cm.REPAIR0 + 4 * hist, cm.REPAIR0 + 4 * 16, cm.STATUS])

    # transparent ranges: TT_LO above TT_HI and TT_HI below TT_LO
    t.tap_access(cm.TT_HI, 50, write=True)
    t.tap_access(cm.TT_LO, 60, write=True)
    t.tap_access(cm.TT_LO, 30, write=True)
    t.tap_access(cm.TT_HI, 20, write=True)
    t.tap_access(cm.TT_HI, 2047, write=True)
    t.tap_access(cm.TT_LO, 2047, write=True)
    t.tap_access(cm.TT_HI, 2046, write=True)
    t.tap_access(cm.TT_LO)
    t.tap_access(cm.TT_HI)
    t.check_regs([cm.TT_LO, cm.TT_HI, cm.EVENT])

    # a run started over the TAP after the refusals reads back as usual
    t.run([hist], lo=0, hi=15)
    t.tap_status()
