import cmb_model as cm


def build(t):
    t.stuck(4, 3, 9, 1)
    t.start(post_en=0, release=False)

    # reset values
    t.check_regs([cm.TT_CTRL, cm.TT_LO, cm.TT_HI, cm.TT_STATUS])
    t.tt_counts()

    # read back, TARGET_GO reads zero, no sweep before mem_ready_o
    t.write(cm.TT_LO, 0)
    t.write(cm.TT_HI, 7)
    t.write(cm.TT_CTRL, cm.TT_SWEEP | 0x1F << 4 | cm.TT_TARGET_GO | 0xFFFFE000)
    t.read(cm.TT_CTRL)
    t.idle(300)
    t.check_regs([cm.TT_STATUS, cm.EVENT])
    t.tt_counts([0, 4, 15])
    t.write(cm.TT_CTRL, 0x0A0)
    t.read(cm.TT_CTRL)

    # range rules
    t.write(cm.TT_HI, 2047)
    t.write(cm.TT_LO, 100)
    t.write(cm.TT_HI, 50)
    t.write(cm.TT_HI, 100)
    t.write(cm.TT_LO, 101)
    t.write(cm.TT_LO, 2047)
    t.write(cm.TT_HI, 99)
    t.check_regs([cm.TT_LO, cm.TT_HI])
    t.write(cm.TT_LO, 0)
    t.write(cm.TT_HI, 0)
    t.write(cm.TT_LO, 1)
    t.check_regs([cm.TT_LO, cm.TT_HI, cm.EVENT])
    t.write(cm.EVENT, cm.EVENT_BITS)

    # read-only and unmapped offsets of the analyzer and tester blocks
    for addr in (cm.TT_STATUS, cm.TT_COUNT0, cm.TT_COUNT0 + 60, cm.ANA0, cm.ANA0 + 92,
                 cm.PROPOSAL0, cm.PROPOSAL0 + 92):
        t.write(addr, 0xFFFFFFFF)
    for addr in (0x260, 0x27C, 0x2E0, 0x2FC, 0x310, 0x33C, 0x390, 0x3FC):
        t.read(addr)
        t.write(addr, 0)
    t.check_regs([cm.EVENT, cm.TT_STATUS, cm.TT_COUNT0])
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.release()

    # one pass over a macro with a stuck cell: TT_FAIL and TT_PASS
    t.write(cm.IRQ_EN, 0)
    t.tt_start(0, 7, target=4, tracked=[4])
    t.tt_wait_passes(4, 1, 2000)
    t.tt_stop()
    t.tt_counts([4])
    t.check_regs([cm.EVENT, cm.TT_STATUS])
    t.write(cm.IRQ_EN, cm.EV_TT_PASS)
    t.check_irq()
    t.write(cm.EVENT, cm.EV_TT_PASS)
    t.check_irq()
    t.write(cm.IRQ_EN, cm.EV_TT_FAIL)
    t.check_irq()
    t.write(cm.EVENT, cm.EV_TT_FAIL)
    t.check_irq()
    t.check_regs([cm.EVENT, cm.IRQ_EN])

    # a new range waits for the next pass
    t.tt_start(0, 2047, target=6, tracked=[6])
    t.idle(400)
    t.write(cm.TT_HI, 7)
    t.read_field(cm.TT_STATUS, 4, 5, 6, 6)
    t.read_field(cm.TT_STATUS, 16, 11, 8, 2047)
    t.read(cm.TT_HI)
    t.poll(cm.TT_STATUS, 0x1F << 4, 7 << 4, 14000)
    t.read_field(cm.TT_STATUS, 16, 11, 0, 7)
    t.read_field(cm.TT_STATUS, 0, 1, 1, 1)
    t.tt_wait_passes(6, 1, 10)
    t.tt_stop()
    t.tt_counts([4, 6])
