import cmb_model as cm

TIMEOUT = 300
DROP = 1400


def build(t):
    t.start(post_en=0)
    t.write(cm.QSC_TIMEOUT, TIMEOUT)
    t.qsc_clear()

    # the acknowledge stays high long after the request of this run falls
    t.qsc_drop_delay(DROP)
    t.run([6], lo=0, hi=63)

    # a run started meanwhile ends as after a time-out when the wait runs out
    t.configure([8], lo=0, hi=63)
    t.model.qsc_withhold = True
    t.launch()
    t.wait_run()
    t.model.qsc_withhold = False
    t.check_results([8])
    t.check_regs([cm.DROPPED])

    # the time-out event is set once, and the block goes on waiting
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.idle(TIMEOUT + 100)
    t.read(cm.EVENT)
    t.qsc_requests(1, 1)

    # once the acknowledge has fallen the next run gets its window
    t.qsc_drop_delay(0)
    t.emit("qscfree", DROP)
    t.run([8], lo=0, hi=63)
    t.qsc_requests(2, 2)
    t.emit("qscfree", 200)
    t.check_regs([cm.EVENT])
