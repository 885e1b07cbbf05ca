import cmb_model as cm


def build(t):
    t.start(post_en=0)

    # a multi-bit row on each class and both spare rows bad in two columns, which
    # no column entry rescues: the spare test finds them and the re-analysis
    # leaves the macro unrepairable
    for m, row in ((11, 30), (18, 500), (22, 100)):
        t.stuck(m, row, 0, 1)
        t.stuck(m, row, 3, 1)
        t.spare_defect(m, 0, 1, 1)
        t.spare_defect(m, 0, 5, 1)
        t.spare_defect(m, 1, 2, 0)
        t.spare_defect(m, 1, 6, 0)

    for m in (11, 18, 22):
        t.write(cm.EVENT, cm.EVENT_BITS)
        t.run([m], lo=0, hi=t.cfg.depth(m) - 1)
        t.check_analysis([m])
        t.check_regs([cm.REPAIR0 + 4 * m, cm.ORIGIN0 + 4 * m, cm.EVENT])
        t.fence_check()

        # the fenced collars drop engine accesses
        t.write(cm.PROTO_ERR, 0xFFFFFF)
        t.eng_read(m, 1)
        t.check_regs([cm.PROTO_ERR])

        # lift every fence for the next class
        t.write(cm.MCE, 1)
        t.fence_clear(cm.ALL_STREAMS)
        t.fence_check()
