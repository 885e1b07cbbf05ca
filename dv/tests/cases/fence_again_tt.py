import cmb_model as cm


def build(t):
    multi = 11
    stream = 1 << t.cfg.stream(multi)
    busy = (0, 7, 14, 17, 22)

    # multi-bit fails in three rows make every pass over macro 11 unrepairable
    for row in (4, 9, 13):
        t.stuck(multi, row, 30, 1)
        t.stuck(multi, row, 31, 0)
    t.start(post_en=0)
    for seed, m in enumerate(busy):
        t.traffic(m, seed=seed + 60, read_pct=45, write_pct=45)
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.write(cm.IRQ_EN, cm.EV_FENCE)

    # the first pass fences stream 5
    t.tt_start(0, 15, target=multi, tracked=[multi])
    t.tt_wait_passes(multi, 1, 2000)
    t.wait_analysis([multi])
    t.check_analysis([multi])
    t.fence_check()
    t.check_regs([cm.EVENT])
    t.check_irq()
    t.tt_stop()

    # software clears the fence, mce_o and the event
    for again in (2, 3):
        t.fence_clear(stream)
        t.write(cm.MCE, 1)
        t.write(cm.EVENT, cm.EV_FENCE)
        t.fence_check()
        t.check_regs([cm.EVENT])
        t.check_irq()

        # the next pass over the macro fences the stream again with a new retry
        t.tt_start(target=multi, tracked=[multi])
        t.tt_wait_passes(multi, again, 2000)
        t.wait_analysis([multi])
        t.check_analysis([multi])
        t.fence_check()
        t.check_regs([cm.EVENT])
        t.check_irq()
        t.tt_stop()
        t.tt_counts([multi])

    # the fenced stream drops engine accesses
    t.write(cm.PROTO_ERR, 0xFFFFFF)
    t.eng_read(multi, 4)
    t.eng_read(multi - 1, 4)
    t.read(cm.PROTO_ERR)
    for m in busy:
        t.traffic(m, on=False)
    t.idle(100)
    t.traffic_check()
