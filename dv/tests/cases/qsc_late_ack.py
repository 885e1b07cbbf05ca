import cmb_model as cm


def build(t):
    # an acknowledge that rises before any request after reset is waited out
    t.straps(post_en=0)
    t.reset()
    t.emit("ackpre", 60)
    t.boot()
    t.release()
    t.qsc_clear()
    t.configure([3, 16], lo=0, hi=63)
    t.launch()
    t.wait_run(extra=80)
    t.check_results()
    t.qsc_requests(1, 1)

    # a late acknowledge after the time-out releases the grant unused
    t.write(cm.QSC_TIMEOUT, 200)
    t.qsc_hold(True)
    t.configure([6, 7], lo=0, hi=63)
    t.launch()
    t.wait_run()
    t.check_results([6, 7])
    t.emit("qscunused")
    t.qsc_delay(9)
    t.qsc_hold(False)

    # the next request waits for that acknowledge to fall
    t.qsc_delay(4)
    t.run([6, 7], lo=0, hi=63)
    t.qsc_requests(3, 3)
    t.emit("qscfree", 200)

    # rst_ni while a request is up, then the acknowledge on its way arrives
    t.qsc_hold(True)
    t.configure([10], lo=0, hi=63)
    t.launch()
    t.idle(40)
    t.reset()
    t.emit("ackpre", 20)
    t.qsc_hold(False)
    t.boot()
    t.release()
    t.qsc_clear()
    t.run([10, 20], lo=0, hi=63, check=False)
    t.check_results()
    t.qsc_requests(1, 1)
    t.check_regs([cm.QSC_TIMEOUT, cm.EVENT])
