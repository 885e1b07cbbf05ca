import cmb_model as cm


def build(t):
    hist = 9
    stream = 1 << t.cfg.stream(hist)

    # POST fences stream 4
    for row in (50, 60, 70):
        t.stuck(hist, row, 1, 1)
        t.stuck(hist, row, 2, 1)
    t.straps(post_en=1, budget=8)
    t.reset()
    t.boot()
    t.fence_check()

    # rst_ni clears the fence and mce
    t.straps(post_en=0)
    t.reset()
    t.boot()
    t.fence_check()
    t.check_regs([cm.EVENT])

    # software restores the saved fence before RELEASE
    t.fence_set(stream)
    t.fence_check()
    t.release()
    t.fence_check()
    t.check_regs([cm.STATUS, cm.EVENT, cm.FENCE])

    # the stream stays fenced, the others are served
    t.write(cm.PROTO_ERR, 0xFFFFFF)
    t.eng_read(hist - 1, 3)
    t.eng_read(hist, 3)
    t.eng_write(hist + 1, 3, 0xAB_CDEF)
    t.eng_read(hist + 1, 3)
    t.read(cm.PROTO_ERR)
    for seed, m in enumerate([hist - 1, hist + 1, 17, 22]):
        t.traffic(m, seed=seed + 20, read_pct=40, write_pct=40)
    t.idle(1500)
    for m in [hist - 1, hist + 1, 17, 22]:
        t.traffic(m, on=False)
    t.traffic_check()
    t.check_regs([cm.PROTO_ERR, cm.MCE])

    # a new verdict on the restored stream raises mce_o but no retry
    t.run([hist], lo=0, hi=127)
    t.wait_analysis([hist])
    t.fence_check()
    t.check_regs([cm.EVENT])

    # POST after the next reset finds the macro again
    t.straps(post_en=1, budget=8)
    t.reset()
    t.boot()
    t.fence_check()

    # without a restore the stream is served after RELEASE
    t.start(post_en=0)
    t.fence_check()
    t.eng_write(hist, 3, 0x1234)
    t.eng_read(hist, 3)
