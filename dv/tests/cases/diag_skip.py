import cmb_model as cm


def build(t):
    t.stuck(0, 2, 5, 1)
    t.stuck(0, 6, 30, 0)
    t.stuck(2, 2, 7, 1)
    t.stuck(2, 2, 9, 1)
    t.coupling(2, 8, 3, 4, 3, 0, 0)
    t.start(post_en=0)

    # a stop-on-fail run that completes gives the count; the run to completion is
    # last, because its repair hides the faults from later logical runs
    result = t.run([0, 2], stop=True, skip=0xFFFF, lo=0, hi=9)
    total = len(result.fails)

    # stop on fail: the skip count walks through every fail in order
    for skip in range(total + 1):
        t.run([0, 2], stop=True, skip=skip, lo=0, hi=9)

    # the same with a custom program and in physical space, from known contents
    t.rows_known([0, 2], 0, 9)
    result = t.run([0, 2], prog="up(w1) up(r1,w0) down(r0)", stop=True, skip=0, lo=0, hi=9)
    t.rows_known([0, 2], 0, 9)
    t.run([0, 2], prog="up(w1) up(r1,w0) down(r0)", stop=True, skip=2, lo=0, hi=9,
          phys=True)

    # run to completion: first fail and the exact counts
    t.run([0, 2], lo=0, hi=9)
    t.check_regs([cm.STATUS])
