import copy

import cmb_hub_model as hm
import cmb_hub_stim as st

CONFIG = "small"
MAX_CYCLES = 200_000

PERIOD = 24
OFFSETS = range(-6, 1)


def build(t):
    hub = hm.Hub(t.cfg)
    t.fuse_latency(4)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)

    # Engine 0 holds no field repair, so a periodic collect of it changes nothing
    # but COLLECT_DONE, which is cleared before the checks. The reference is the
    # write of COLLECT_PERIOD, and the event the first engine bus select.
    def prepare():
        t.reset()
        hub.power_on()
        t.wait_ready(3_000)
        for addr, value in ((hm.EVENT, hm.EVENT_MASK), (hm.COLLECT_MASK, 0b01),
                            (hm.COLLECT_PERIOD, PERIOD)):
            t.write(addr, value)
            hub.write(addr, value)
        t.reference()

    def stop():
        t.write(hm.COLLECT_PERIOD, 0)
        t.wait_idle(5_000)
        t.write(hm.EVENT, hm.EV_COLLECT_DONE)

    prepare()
    t.learn("bus", 1, 2_000)
    stop()
    hub.write(hm.COLLECT_PERIOD, 0)
    idle = copy.deepcopy(hub)
    t.check_hub(hub)

    # STATUS at every offset, and at the one before the first
    for offset in range(OFFSETS[0] - 1, OFFSETS[-1] + 1):
        prepare()
        t.place(offset)
        t.read_keep(hm.STATUS, offset + 50, st.ST_READY, st.ST_READY)
        stop()

    # A command or window write is taken while STATUS shows no collect and in the
    # one cycle in which STATUS first shows the due collect with BUSY and PERIODIC,
    # and refused from the cycle after. The condition is the refusal.
    for offset in OFFSETS:
        for label, addr, data in (("PROGRAM", hm.CTRL, hm.PROGRAM),
                                  ("COLLECT", hm.CTRL, hm.COLLECT),
                                  ("window write", hm.STORE(0, 7), st.WINDOW_WORD)):
            t.note(f"{label} at offset {offset} of the periodic collect")
            prepare()
            t.place(offset)
            t.cond(offset + 49, st.ST_BUSY, st.ST_BUSY)
            t.cond(offset + 50, st.ST_PERIODIC, 0, op="or")
            t.cond(offset + 50, st.ST_BUSY, st.ST_BUSY, op="and")
            models = t.access_either(idle, addr, data, taken_if=False)
            stop()
            for model in models:
                model.write(hm.EVENT, hm.EV_COLLECT_DONE)
            t.check_hub_either(*models)
    t.cond_both()
