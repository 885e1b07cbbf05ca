import cmb_model as cm
from cmb_model import parse_prog


def build(t):
    hist, hash_, huff = 1, 17, 19
    t.stuck(hist, 40, 3, 1)
    t.stuck(hist, 41, 5, 0)
    t.start(post_en=0)

    # software holds LOCK for its skip-count reruns
    t.write(cm.CTRL, cm.LOCK, err=0)
    t.read(cm.CTRL)
    t.qsc_clear()
    t.write(cm.SLICE_PERIOD, 3000)
    t.run([hist], stop=True, skip=0, lo=0, hi=63, lock=True)
    t.idle(4000)
    t.run([hist], stop=True, skip=1, lo=0, hi=63, lock=True)
    t.snap(cm.CAP_INFO)
    t.snap(cm.CAP_READ0)

    # a partial program in the store, no LAST
    partial = [e.word() & ~(1 << 13) for e in parse_prog("up(w1) up(r1,w0) down(r0)")]
    for i, word in enumerate(partial):
        t.write(cm.PROG0 + 4 * i, word, err=0)

    # slices stay deferred while LOCK is set
    t.stuck(hash_, 9, 2, 1)
    t.idle(6000)
    t.qsc_requests(2, 2)

    # a write of SLICE_PERIOD, zero included, leaves the due slice due; the slice
    # of the tables runs March C- once LOCK clears, and finds the fault
    t.write(cm.SLICE_PERIOD, 0)
    t.write(cm.CTRL, 0, err=0)
    t.emit("qscwait", 3, 200)
    t.qsc_log([(1, False), (1, False), (0, True)])
    t.window(0, True)
    t.check_analysis(range(16, 24))
    t.check_regs([cm.REPAIR0 + 4 * hash_, cm.ORIGIN0 + 4 * hash_])

    # software's capture, run status and program are untouched
    t.same(cm.CAP_INFO)
    t.same(cm.CAP_READ0)
    t.check_regs([cm.STATUS, cm.RUN_FAILS, cm.CAP_INFO, cm.CAP_EXP0, cm.CAP_READ0])
    t.check_regs([cm.PROG0 + 4 * i for i in range(4)])

    # an ECC trigger waits for LOCK to clear as well
    t.write(cm.CTRL, cm.LOCK, err=0)
    t.qsc_clear()
    t.ecc_ue(huff)
    t.idle(3000)
    t.qsc_requests(0, 0)
    t.write(cm.CTRL, 0, err=0)
    t.window(0, True)
    t.qsc_log([(0, True)])
    t.check_regs([cm.STATUS, cm.CAP_INFO, cm.EVENT])

    # LOCK defers only requests not yet raised: a table test already requested runs
    t.qsc_clear()
    t.qsc_hold(True)
    t.ecc_ue(huff)
    t.emit("qscwait", 1, 200)
    t.write(cm.CTRL, cm.LOCK, err=0)
    t.qsc_hold(False)
    t.window(0, True)
    t.qsc_log([(0, True)])
    t.write(cm.CTRL, 0, err=0)
    t.check_regs([cm.CTRL, cm.EVENT])
