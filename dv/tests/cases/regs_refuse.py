import cmb_model as cm


def build(t):
    t.start(post_en=0)
    t.write(cm.IRQ_EN, cm.EV_CMD_REJECT)
    t.check_irq()

    # unmapped offsets, read-only registers and partial strobes
    for addr in (0x064, 0x07C, 0x0C0, 0x0FC, 0x160, 0x17C, 0x1E0, 0xFFC):
        t.read(addr)
        t.write(addr, 0xFFFFFFFF)
    t.read(cm.EVENT)
    t.check_irq()
    t.write(cm.EVENT, cm.EV_CMD_REJECT)
    t.check_irq()
    for addr in (cm.ID, cm.STATUS, cm.RUN_FAILS, cm.CAP_INFO, cm.CAP_EXP0, cm.CAP_EXP2,
                 cm.CAP_READ1, cm.MACRO_FAIL, cm.FUSE_ERR, cm.FAIL_CNT0, cm.FAIL_CNT0 + 92,
                 cm.REPAIR0, cm.REPAIR0 + 92):
        t.write(addr, 0xFFFFFFFF)
        t.read(addr)
    for strb in (0x0, 0x1, 0x7, 0x8, 0xE):
        t.write(cm.SKIP, 0x5555 + strb, strb=strb)
    t.read(cm.SKIP)
    t.read(cm.EVENT)

    # START refusals; a refused CTRL write does not set LOCK either
    t.write(cm.MASK, 0)
    t.write(cm.CTRL, cm.START | cm.LOCK)
    t.read(cm.CTRL)
    t.write(cm.MASK, 1 << t.cfg.first("huff"))
    t.write(cm.RUN_CFG, cm.BUILTIN)
    t.write(cm.ADDR_LO, 512)
    t.write(cm.CTRL, cm.START)
    t.write(cm.ADDR_LO, 9)
    t.write(cm.ADDR_HI, 8)
    t.write(cm.CTRL, cm.START)
    t.read(cm.STATUS)

    # physical space reaches two rows further
    t.run(1 << t.cfg.first("huff"), lo=512, hi=4095, phys=True)

    # writes during a run
    t.write(cm.EVENT, 0x7F)
    t.configure([0], lo=0, hi=2047)
    t.launch()
    for addr in (cm.PROG0, cm.PROG0 + 60, cm.RUN_CFG, cm.MASK, cm.SKIP, cm.ADDR_LO,
                 cm.ADDR_HI, cm.CMP_MASK0, cm.CMP_MASK1, cm.CMP_MASK2):
        t.write(addr, 0x3)
    t.write(cm.CTRL, cm.START)
    t.write(cm.CTRL, cm.START | cm.LOCK)
    t.write(cm.BUDGET, 2)
    t.write(cm.IRQ_EN, cm.EV_RUN_DONE | cm.EV_POST_FAIL)
    t.write(cm.CTRL, cm.LOCK)
    t.read(cm.STATUS)
    t.read(cm.CTRL)
    t.wait_run()
    t.check_results()
    for addr in (cm.PROG0, cm.RUN_CFG, cm.MASK, cm.SKIP, cm.ADDR_LO, cm.ADDR_HI, cm.CMP_MASK0,
                 cm.CMP_MASK1, cm.CMP_MASK2, cm.BUDGET, cm.IRQ_EN, cm.CTRL):
        t.read(addr)

    # ABORT without a run and RELEASE while not waiting are ignored
    t.write(cm.EVENT, 0x7F)
    t.write(cm.CTRL, cm.ABORT)
    t.write(cm.CTRL, cm.RELEASE)
    t.check_regs([cm.EVENT, cm.STATUS])

    # ABORT of a run
    t.configure([0, 16], lo=0, hi=2047)
    t.launch()
    t.idle(300)
    t.write(cm.CTRL, cm.ABORT)
    t.wait_idle(200)
    t.check_results()
    t.run([0, 16], lo=0, hi=15)
