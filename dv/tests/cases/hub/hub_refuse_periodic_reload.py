import copy

import cmb_hub_model as hm
import cmb_hub_stim as st

CONFIG = "small"
MAX_CYCLES = 400_000

PERIOD = 24
OFFSETS = range(-12, 2)
FIELD = 0x8030_0000 | 1 << 19 | 0x13 << 8


def build(t):
    hub = hm.Hub(t.cfg)
    prepare, stop = t.periodic_passes(hub, 0b01, PERIOD)
    t.field(hub, 0, 3, FIELD, 0b001)

    # The first engine bus select of the periodic collect is the event. A RELOAD
    # placed before it holds the collect off, by the load and then by the period
    # counter, which stands still while the store loads, and the collect then
    # finds the reloaded store. A RELOAD in the held cycle goes first too, and one
    # after it is refused.
    prepare()
    t.learn("bus", 1, 2_000)
    t.poll(hm.EVENT, hm.EV_COLLECT_DONE, hm.EV_COLLECT_DONE, 5_000)
    stop()
    idle = copy.deepcopy(hub)
    hub.collect(periodic=True)
    hub.write(hm.COLLECT_PERIOD, 0)
    hub.write(hm.EVENT, hm.EV_COLLECT_DONE)
    t.check_hub(hub)

    for offset in range(OFFSETS[0] - 1, OFFSETS[-1] + 1):
        prepare()
        t.place(offset)
        t.read_keep(hm.STATUS, offset + 50, st.ST_READY, st.ST_READY)
        t.poll(hm.EVENT, hm.EV_COLLECT_DONE, hm.EV_COLLECT_DONE, 5_000)
        stop()

    for offset in OFFSETS:
        t.note(f"RELOAD at offset {offset} of the periodic collect")
        prepare()
        t.place(offset)
        t.cond(offset + 49, st.ST_BUSY, st.ST_BUSY)
        t.cond(offset + 50, st.ST_PERIODIC, 0, op="or")
        t.cond(offset + 50, st.ST_BUSY, st.ST_BUSY, op="and")
        models = t.access_either(idle, hm.CTRL, hm.RELOAD, taken_if=False)
        t.poll(hm.EVENT, hm.EV_COLLECT_DONE, hm.EV_COLLECT_DONE, 5_000)
        stop()
        for model in models:
            model.collect(periodic=True)
            model.write(hm.COLLECT_PERIOD, 0)
            model.write(hm.EVENT, hm.EV_COLLECT_DONE)
        t.check_hub_either(*models)
    t.cond_both()
