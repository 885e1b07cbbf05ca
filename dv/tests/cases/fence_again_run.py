import cmb_model as cm


def build(t):
    hist = 6
    stream = 1 << t.cfg.stream(hist)
    busy = (0, 9, 15, 18, 21)

    # multi-bit fails in three rows make every analyzed run of macro 6 unrepairable
    for row in (20, 30, 40):
        t.stuck(hist, row, 50, 1)
        t.stuck(hist, row, 51, 1)
    t.start(post_en=0)
    for seed, m in enumerate(busy):
        t.traffic(m, seed=seed + 70, read_pct=45, write_pct=45)
    t.write(cm.EVENT, cm.EVENT_BITS)

    # the first run fences stream 3
    t.run([hist], lo=0, hi=63)
    t.wait_analysis([hist])
    t.check_analysis([hist])
    t.fence_check()
    t.check_regs([cm.EVENT])

    # cleared by software, the fence comes back with the next run
    for _ in range(2):
        t.fence_clear(stream)
        t.write(cm.MCE, 1)
        t.write(cm.EVENT, cm.EV_FENCE)
        t.fence_check()
        t.check_regs([cm.EVENT])
        t.run([hist], lo=0, hi=63)
        t.wait_analysis([hist])
        t.check_analysis([hist])
        t.fence_check()
        t.check_regs([cm.EVENT])

    # a verdict on the stream fenced already raises mce_o and the event without a retry
    t.write(cm.MCE, 1)
    t.write(cm.EVENT, cm.EV_FENCE)
    t.fence_check()
    t.run([hist], lo=0, hi=63)
    t.wait_analysis([hist])
    t.fence_check()
    t.check_regs([cm.EVENT])

    # the sibling of the fenced macro drops engine accesses
    t.write(cm.PROTO_ERR, 0xFFFFFF)
    t.eng_read(hist + 1, 3)
    t.eng_write(hist + 1, 3, 0x77)
    t.read(cm.PROTO_ERR)
    for m in busy:
        t.traffic(m, on=False)
    t.idle(100)
    t.traffic_check()
