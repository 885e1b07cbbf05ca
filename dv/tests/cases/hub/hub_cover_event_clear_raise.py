import cmb_hub_model as hm

MAX_CYCLES = 60_000
PERIOD = 40


def build(t):
    hub = hm.Hub(t.cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)
    t.write(hm.COLLECT_MASK, 0b1)
    hub.write(hm.COLLECT_MASK, 0b1)
    t.write(hm.COLLECT_PERIOD, PERIOD)
    hub.write(hm.COLLECT_PERIOD, PERIOD)

    # Clears of COLLECT_DONE back to back, with gaps of one and two cycles now and then so
    # that the clears do not lock to one phase of the collects' ends.
    for n in range(900):
        t.write(hm.EVENT, hm.EV_COLLECT_DONE)
        hub.write(hm.EVENT, hm.EV_COLLECT_DONE)
        if n % 3 == 0:
            t.idle(1)
        if n % 7 == 0:
            t.idle(2)

    # engine 0 holds no field repair, so each periodic collect leaves the store alone
    t.write(hm.COLLECT_PERIOD, 0)
    hub.write(hm.COLLECT_PERIOD, 0)
    t.poll(hm.STATUS, hm.ST_BUSY, 0, 3000)
    hub.collect(periodic=True)
    t.read(hm.EVENT, hub.event)
    t.check_hub(hub)
