import cmb_model as cm


def build(t):
    t.straps(post_en=0)
    t.reset()
    t.boot()
    t.check_regs([cm.STATUS, cm.EVENT])
    t.write(cm.IRQ_EN, cm.EV_PROTO_ERR)

    # engine accesses are dropped before the release
    t.eng_write(0, 3, 0x12_3456_789A_BCDE_F012)
    t.eng_read(0, 3)
    t.eng_read(t.cfg.first("hash") + 1, 9)
    t.eng_write(t.cfg.first("huff") + 3, 1, 0xF_0000_0001)
    t.check_regs([cm.PROTO_ERR, cm.EVENT])
    t.check_irq()

    # software runs in the waiting state
    t.run([0, 16, 20], lo=0, hi=15)
    t.check_regs([cm.STATUS])

    # the release
    t.release()
    t.check_regs([cm.STATUS, cm.EVENT])
    t.eng_write(0, 3, 0x12_3456_789A_BCDE_F012)
    t.eng_read(0, 3)
    t.eng_write(t.cfg.first("huff") + 3, 1, 0xF_0000_0001)
    t.eng_read(t.cfg.first("huff") + 3, 1)
    t.write(cm.PROTO_ERR, 1)
    t.check_regs([cm.PROTO_ERR])
    t.write(cm.PROTO_ERR, 0xFFFFFF)
    t.write(cm.EVENT, cm.EV_PROTO_ERR)
    t.check_regs([cm.PROTO_ERR, cm.EVENT])
    t.check_irq()
