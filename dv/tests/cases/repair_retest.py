import cmb_model as cm


def build(t):
    hist, lost = 7, 9
    t.start(post_en=0)

    # the run sees row 50 only, the retest finds row 900: a second round
    t.stuck(hist, 50, 2, 1)
    t.stuck(hist, 900, 60, 0)
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.run([hist], lo=0, hi=100)
    t.check_analysis([hist])
    t.check_regs([cm.REPAIR0 + 4 * hist, cm.ORIGIN0 + 4 * hist, cm.FAIL_CNT0 + 4 * hist,
                  cm.MACRO_FAIL, cm.EVENT])
    t.fence_check()
    for row in (50, 900, 901):
        t.eng_write(hist, row, 0x3C_C3C3_3C3C_C3C3_3C3C ^ row)
        t.eng_read(hist, row)

    # the retest of macro 9 fails in three rows with one spare row left
    for row, bit in ((10, 1), (200, 11), (300, 22), (400, 33)):
        t.stuck(lost, row, bit, 1)
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.run([lost], lo=0, hi=50)
    t.check_analysis([lost])
    t.check_regs([cm.REPAIR0 + 4 * lost, cm.ORIGIN0 + 4 * lost, cm.EVENT])
    t.fence_check()
    t.write(cm.PROTO_ERR, 0xFFFFFF)
    t.eng_read(lost - 1, 5)
    t.check_regs([cm.PROTO_ERR])
