import cmb_hub_model as hm

MAX_CYCLES = 60_000
PERIOD = 200
STATUS_FIELDS = hm.ST_READY | hm.ST_BUSY | 0x3 << 2 | hm.ST_LOADING | hm.ST_PERIODIC | hm.ST_HUB_ERR


def build(t):
    cfg = t.cfg
    hub = hm.Hub(cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)
    t.field(hub, 3, 12, 0x8012_0000, 0b001)
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)

    # a periodic collect shows PERIODIC with CMD 1
    t.write(hm.COLLECT_PERIOD, PERIOD)
    hub.write(hm.COLLECT_PERIOD, PERIOD)
    hub.running, hub.periodic = hm.COLLECT, True
    t.poll(hm.STATUS, STATUS_FIELDS, hub.status(), 5000)
    hub.running, hub.periodic = None, False
    t.poll(hm.EVENT, hm.EV_COLLECT_DONE, hm.EV_COLLECT_DONE, 5000)
    t.write(hm.COLLECT_PERIOD, 0)
    hub.write(hm.COLLECT_PERIOD, 0)
    t.poll(hm.STATUS, hm.ST_BUSY, 0, 5000)
    hub.collect(periodic=True)
    t.check_hub(hub)

    # a COLLECT written to CTRL leaves PERIODIC clear
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.write(hm.CTRL, hm.COLLECT)
    hub.running = hm.COLLECT
    t.read(hm.STATUS, hub.status(), STATUS_FIELDS)
    t.read(hm.STATUS, hub.status(), STATUS_FIELDS)
    hub.running = None
    hub.command(hm.COLLECT)
    t.poll(hm.EVENT, hm.EV_COLLECT_DONE, hm.EV_COLLECT_DONE, 5000)
    t.read(hm.STATUS, hub.status(), STATUS_FIELDS)
    t.check_hub(hub)
