import cmb_model as cm
from cmb_stim import ANALYSIS_LATENCY

OFFSETS = range(-4, 5)


def prepare(t, release):
    t.reset()
    t.configure([20], lo=0, hi=3)
    t.boot()
    if release:
        t.release()
    t.launch()


def accepted(t):
    t.wait_run_polled(extra=ANALYSIS_LATENCY)
    t.check_results()


def refused(t):
    t.poll(cm.STATUS, cm.ST_RUN_BUSY, 0, 200)
    t.check_results()


def build(t):
    t.straps(post_en=0)
    t.fuse_latency(3, 3)
    run_done = t.event("irq")

    # while waiting for RELEASE, and after it with the run in a quiesce window
    for release in (False, True):
        # a first run gives the cycle of its RUN_DONE interrupt after the release
        prepare(t, release)
        t.wait_run()
        t.check_results()

        # a second START and, after a new reset, a STATUS read at each offset from it
        pairs = []
        for offset in OFFSETS:
            prepare(t, release)
            write = t.write_at(run_done, offset, cm.CTRL, cm.START, either=cm.Model.finish_run)
            t.answers(write, accepted, refused)

            prepare(t, release)
            read = t.read_at(run_done, offset, cm.STATUS, either=cm.Model.finish_run)
            t.wait_run_polled()
            t.check_results()
            pairs.append((offset, read, write))
        t.agree(pairs)
