import cmb_model as cm

TRAFFIC = (0, 5, 9, 16, 22)
REGS = [cm.RUN_CFG, cm.MASK, cm.SKIP, cm.ADDR_LO, cm.ADDR_HI, cm.CMP_MASK0, cm.CMP_MASK1,
        cm.CMP_MASK2, cm.IRQ_EN, cm.BUDGET, cm.TT_HI, cm.PROG0]


def build(t):
    t.stuck(3, 100, 9, 0)
    t.stuck(12, 700, 64, 1)
    t.start(post_en=0, release=False)
    t.write(cm.BUDGET, 5)
    t.write(cm.PROG0, 0x1234)
    t.release()
    t.write(cm.TT_HI, 1500)
    for seed, m in enumerate(TRAFFIC):
        t.traffic(m, seed=seed + 30, read_pct=45, write_pct=45)
    t.tap_setup(True, True, False)

    # trst_ni while a run, APB reads and the engine traffic go on
    for delay in (3000, 21000, 47000):
        t.configure([3, 12], lo=0, hi=2047, phys=True, cmp_mask=0xF << 60)
        t.launch()
        t.apb_background(cm.MASK)
        t.idle(300)
        t.tap_write_trst(cm.TT_LO, 0x40, delay)
        t.tap_trst()

        # a TAP access straight after the release of trst_ni
        t.tap_access(cm.ADDR_HI)
        t.tap_status()
        t.apb_background(on=False)
        t.read_either(cm.TT_LO, 0, 0x40)
        t.write(cm.TT_LO, 0, err=0)

        # the run ends as it would have, and the register file is untouched
        t.wait_run()
        t.check_results()
        t.check_regs(REGS)
        t.tap_diag()

    for m in TRAFFIC:
        t.traffic(m, on=False)
    t.idle(8)
    t.traffic_check()
    t.check_regs([cm.STATUS, cm.EVENT, cm.PROTO_ERR])
