import copy

import cmb_hub_model as hm
import cmb_hub_stim as st

CONFIG = "small"
MAX_CYCLES = 200_000

PERIOD = 24
OFFSETS = range(-8, 2)
SLOT = 50
AFTER = 4
RUNNING = st.ST_READY | st.ST_BUSY | st.CMD_COLLECT << st.ST_CMD_SHIFT | st.ST_PERIODIC


def build(t):
    # Engine 0 holds no field repair, so a periodic collect of it changes nothing
    # but COLLECT_DONE, which stop() clears. The event is the first engine bus
    # select after the write of COLLECT_PERIOD.
    hub = hm.Hub(t.cfg)
    prepare, stop = t.periodic_passes(hub, 0b01, PERIOD)
    prepare()
    t.learn("bus", 1, 2_000)
    stop(hub)
    idle = copy.deepcopy(hub)
    t.check_hub(idle)

    # STATUS at every offset and at the two after the last
    for offset in range(OFFSETS[0], OFFSETS[-1] + 3):
        prepare()
        t.place(offset)
        t.read_keep(hm.STATUS, SLOT + offset, st.ST_READY, st.ST_READY)
        stop()

    # The collect goes on when STATUS shows it due at most two cycles after the
    # write, and is dropped otherwise. The second read comes two cycles before the
    # period has run again from the write, so a dropped collect must not show
    # there either, and must fall due later.
    for offset in OFFSETS:
        t.note(f"COLLECT_PERIOD write at offset {offset} of the periodic collect")
        prepare()
        t.place(offset)
        t.write(hm.COLLECT_PERIOD, PERIOD)
        t.cond(SLOT + offset + 2, st.ST_BUSY | st.ST_PERIODIC, st.ST_BUSY | st.ST_PERIODIC)
        for at in (AFTER, offset + PERIOD - 2):
            t.place(at)
            t.read_cond(hm.STATUS, RUNNING, st.ones(32), idle.status(), st.ones(32))
        t.poll(hm.STATUS, st.ST_BUSY | st.ST_PERIODIC, st.ST_BUSY | st.ST_PERIODIC, 2_000)
        stop()
        t.check_hub(idle)
    t.cond_both()
