import cmb_model as cm


def build(t):
    t.start(post_en=0)
    t.read(cm.ID)
    for addr in (cm.CTRL, cm.RUN_CFG, cm.STATUS, cm.EVENT, cm.IRQ_EN, cm.BUDGET, cm.MASK,
                 cm.SKIP, cm.ADDR_LO, cm.ADDR_HI, cm.CMP_MASK0, cm.CMP_MASK1, cm.CMP_MASK2,
                 cm.RUN_FAILS, cm.CAP_INFO, cm.MACRO_FAIL, cm.PROTO_ERR, cm.FUSE_ERR):
        t.read(addr)
    for m in range(t.cfg.num_macros):
        t.read(cm.REPAIR0 + 4 * m)

    # read back of the RW registers
    for addr, value in ((cm.RUN_CFG, 0x7), (cm.IRQ_EN, 0x55), (cm.BUDGET, 5),
                        (cm.MASK, 0x810081), (cm.SKIP, 0xBEEF), (cm.ADDR_LO, 0x123),
                        (cm.ADDR_HI, 0xABC), (cm.CMP_MASK0, 0xDEADBEEF),
                        (cm.CMP_MASK1, 0x12345678), (cm.CMP_MASK2, 0x1FF), (cm.CTRL, cm.LOCK)):
        t.write(addr, value)
        t.read(addr)
    for i in range(16):
        t.write(cm.PROG0 + 4 * i, 0x3FFF ^ (i * 0x111))
        t.read(cm.PROG0 + 4 * i)
