import cmb_model as cm
import cmb_stim as cs


def build(t):
    t.stuck(5, 3, 17, 0)
    t.stuck(5, 6, 2, 1)
    t.start(post_en=0)
    t.tap_idcode()

    # register access over the bridge
    t.tap_access(cm.ID)
    t.tap_access(cm.SKIP, 0x1234, write=True)
    t.tap_access(cm.SKIP)
    t.read(cm.SKIP)
    t.tap_access(0x064)
    t.tap_access(cm.STATUS, 1, write=True)
    t.read(cm.EVENT)

    # a run set up, started and collected over the TAP
    for addr, value in ((cm.RUN_CFG, cm.BUILTIN), (cm.MASK, 1 << 5), (cm.SKIP, 0),
                        (cm.ADDR_LO, 0), (cm.ADDR_HI, 9), (cm.EVENT, 0x7F)):
        t.tap_access(addr, value, write=True)
    t.tap_access(cm.CTRL, cm.START, write=True)
    t.model.finish_run()
    t.tap_poll_status(cs.TS_RUN_BUSY)
    t.tap_diag()
    t.tap_access(cm.RUN_FAILS)
    t.tap_access(cm.CAP_INFO)
    t.tap_access(cm.FAIL_CNT0 + 4 * 5)
    t.check_results()

    # a run started over APB, its capture read over the TAP
    t.run([5], stop=True, skip=1, lo=0, hi=9, check=False)
    t.tap_status()
    t.tap_diag()
    t.tap_access(cm.CAP_READ0)

    # a start from the TAP while a run is active is refused
    t.configure([5], lo=0, hi=2047)
    t.launch()
    t.tap_access(cm.CTRL, cm.START, write=True)
    t.tap_access(cm.MASK, 3, write=True)
    t.wait_run()
    t.check_results()
    t.tap_status()
