import cmb_model as cm


def build(t):
    t.start(post_en=0)

    # a capture from a stop-on-fail run, which the runs below keep
    t.stuck(9, 40, 3, 1)
    t.run([9], stop=True, lo=0, hi=63)

    # the scheduler never acknowledges: the request times out, nothing is launched
    t.write(cm.QSC_TIMEOUT, 300)
    t.read(cm.QSC_TIMEOUT)
    t.qsc_clear()
    t.qsc_hold(True)
    t.configure([2, 3, 16], lo=0, hi=31)
    t.write(cm.IRQ_EN, cm.EV_RUN_DONE)
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.write(cm.CTRL, cm.START, err=0)
    t.wait_run()
    t.check_results([2, 3, 16])
    t.check_regs([cm.DROPPED])

    # the request stays up until the acknowledge, whose grant is released unused
    t.qsc_requests(1, 1)
    t.emit("qscunused")
    t.qsc_hold(False)
    t.emit("qscfree", 200)
    t.qsc_requests(1, 1)

    # ABORT before the grant
    t.qsc_hold(True)
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.write(cm.CTRL, cm.START, err=0)
    t.idle(20)
    t.write(cm.CTRL, cm.ABORT, err=0)
    t.wait_idle(40)
    t.check_results([2, 3, 16])
    t.emit("qscunused")
    t.qsc_hold(False)
    t.emit("qscfree", 200)
    t.qsc_requests(2, 2)

    # the next run gets its window
    t.run([2, 3, 16], lo=0, hi=31)
    t.qsc_requests(3, 3)
    t.emit("qscfree", 200)
