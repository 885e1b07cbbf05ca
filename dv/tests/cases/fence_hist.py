import cmb_model as cm


def build(t):
    hist, sibling = 5, 4
    stream = 1 << t.cfg.stream(hist)

    # three must-repair rows make macro 5 unrepairable in POST
    for row in (50, 60, 70):
        t.stuck(hist, row, 1, 1)
        t.stuck(hist, row, 2, 1)
    t.straps(post_en=1, budget=8)
    t.reset()
    t.boot()
    t.fence_check()
    t.check_regs([cm.EVENT, cm.ANA0 + 4 * hist])
    t.write(cm.IRQ_EN, cm.EV_FENCE)
    t.check_irq()

    # both macros of the stream drop engine accesses
    t.write(cm.PROTO_ERR, 0xFFFFFF)
    t.eng_write(sibling, 10, 0x12_3456_789A)
    t.eng_read(sibling, 10)
    t.eng_read(hist, 11)
    t.eng_read(hist - 2, 11)
    t.check_regs([cm.PROTO_ERR, cm.EVENT])

    # traffic on the fenced stream reads zero, the other streams are served
    t.write(cm.PROTO_ERR, 0xFFFFFF)
    busy = [0, 3, 6, 9, 14, 16, 19, 21]
    for seed, m in enumerate(busy):
        t.traffic(m, seed=seed + 40, read_pct=40, write_pct=40)
    t.traffic(sibling, seed=7, read_pct=40, write_pct=40)
    t.idle(2000)
    for m in busy + [sibling]:
        t.traffic(m, on=False)
    t.idle(8)
    t.read(cm.PROTO_ERR)
    t.traffic_check()

    # the sweep passes over the fenced macros
    t.tt_start(0, 15, tracked=[6])
    t.read_never(cm.TT_STATUS, 0x1F1, 1 | hist << 4, 150)
    t.read_never(cm.TT_STATUS, 0x1F1, 1 | sibling << 4, 150)
    t.tt_wait_passes(6, 2, 6000)
    t.tt_stop()
    t.tt_counts([sibling, hist, 6])

    # MCE clears mce_o and leaves the fence
    t.write(cm.MCE, 0)
    t.fence_check()
    t.write(cm.MCE, 0xFFFFFFFF)
    t.fence_check()
    t.write(cm.EVENT, cm.EV_FENCE)
    t.check_irq()
    t.write(cm.FENCE, 0, err=1)
    t.check_regs([cm.FENCE, cm.FENCE_SET, cm.FENCE_CLR, cm.MCE])

    # FENCE_SET on a fenced stream changes nothing
    t.fence_set(stream | 1 << 6)
    t.fence_check()
    t.eng_read(12, 0)

    # FENCE_CLR lifts the fence, a write made while fenced has left no trace
    t.fence_clear(stream)
    t.fence_check()
    t.eng_read(sibling, 10)
    t.eng_write(sibling, 10, 0xFE_DCBA_9876)
    t.eng_read(sibling, 10)
    t.eng_write(hist, 12, 0x55)
    t.eng_read(hist, 12)

    # FENCE_SET fences without job_retry_o, mce_o or the event
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.fence_set(stream | 1 << 7)
    t.fence_check()
    t.check_regs([cm.EVENT, cm.MCE])
    t.check_irq()
    t.eng_write(sibling, 10, 0x1)
    t.eng_read(sibling, 10)
    t.eng_read(15, 0)
    t.eng_read(13, 0)
    t.fence_set(0)
    t.fence_clear(0)
    t.fence_check()
    t.fence_clear(0xFF)
    t.fence_check()
    t.eng_read(sibling, 10)
    t.eng_read(hist, 12)
    t.check_regs([cm.PROTO_ERR, cm.EVENT])
