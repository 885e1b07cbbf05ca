import cmb_model as cm

OFFSETS = range(1, 13)


def program(t):
    t.configure([20], lo=0, hi=3)


def accepted(t):
    t.wait_run_polled()
    t.check_results()


def refused(t):
    t.poll(cm.STATUS, cm.ST_WAIT_RELEASE, cm.ST_WAIT_RELEASE, 200)
    t.check_regs([cm.STATUS, cm.EVENT])


def build(t):
    t.straps(post_en=0)
    # the fuse box answers in the fourth cycle of each request
    t.fuse_latency(3, 3)
    last_fuse = t.event("fuse", t.cfg.num_macros - 1)

    # a START and, after a new reset, a STATUS read at each offset from the last
    # fuse request, with the run programmed during the fuse load
    pairs = []
    for offset in OFFSETS:
        t.reset()
        program(t)
        write = t.write_at(last_fuse, offset, cm.CTRL, cm.START, either=cm.Model.boot)
        t.answers(write, accepted, refused)

        t.reset()
        program(t)
        read = t.read_at(last_fuse, offset, cm.STATUS, either=cm.Model.boot)
        t.boot()
        pairs.append((offset, read, write))
    t.agree(pairs)
