import cmb_hub_model as hm

MAX_CYCLES = 400_000
SETTLE = 40
SWEEP = range(4, 30)
READS = 1 + 2 * hm.MACROS


def build(t):
    cfg = t.cfg
    hub = hm.Hub(cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)
    t.write(hm.COLLECT_MASK, 1)
    hub.write(hm.COLLECT_MASK, 1)
    t.eng_waits(0, 40)
    t.tap_tms_reset()
    t.hubnet_select()
    t.bridge_open()
    t.bridge_first_launch(False, hm.ID)
    t.tck_idle(SETTLE)
    t.bridge_result(hm.ID, hm.ID_VALUE)

    # An APB COLLECT walks over a bridge ABORT one cycle a step. Whichever is served
    # first, the other is taken under the ordinary rules and neither is refused:
    # after the COLLECT the ABORT ends the collect after engine 0's STATUS read, and
    # before it the ABORT is ignored and the collect runs through. When the two meet
    # in one cycle the APB access goes first.
    for delay in SWEEP:
        t.write(hm.EVENT, hm.EVENT_MASK)
        hub.write(hm.EVENT, hm.EVENT_MASK)
        t.eng_log_clear(0)
        t.apb_after_shift(delay, True, hm.CTRL, hm.COLLECT)
        t.bridge_launch(True, hm.CTRL, hm.ABORT)
        t.bg_wait()
        t.poll(hm.STATUS, hm.ST_BUSY, 0, 5_000)
        t.order_check(0, 1, READS)
        t.tck_idle(SETTLE)
        t.bridge_result(hm.CTRL, hm.ID_VALUE, 0)
        hub.collect()
        t.read(hm.EVENT, hm.EV_COLLECT_DONE)
    t.meet_min(1)
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.check_hub(hub)
