import cmb_hub_model as hm
import cmb_hub_stim as st

MAX_CYCLES = 60_000


def refused(t, hub, write, addr, data=0, strb=0xF):
    value, err = hub.access(write, addr, data, strb)
    assert err and value == 0, hex(addr)
    if write:
        t.write(addr, data, err=1, strb=strb)
    else:
        t.read(addr, 0, err=1)
    t.read(hm.EVENT, hm.EV_CMD_REJECT, hm.EV_CMD_REJECT)
    t.write(hm.EVENT, hm.EV_CMD_REJECT)
    hub.write(hm.EVENT, hm.EV_CMD_REJECT)


def build(t):
    cfg = t.cfg
    image = hm.image_of(cfg, [hm.Record(e, e + 3, 0x8000_0000 | e << 20) for e in range(t.neng)])
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.boot()
    t.engines_loaded(hub)
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)

    # unmapped offsets, read-only registers, strobes, commands and window macros
    for addr in (0x02C, 0x03C, 0x0A0, 0x100, 0x3FC, hm.ENGINE_REG(t.neng, 0), 0xF000):
        refused(t, hub, False, addr)
        refused(t, hub, True, addr, 1)
    for addr in (hm.ID, hm.STATUS, hm.FUSE_NEXT, hm.LOAD_ERR_CNT, hm.LINK, hm.DIRTY(0),
                 hm.HELD(1), hm.UNREP(t.neng - 1)):
        refused(t, hub, True, addr, 0xFFFF_FFFF)
    refused(t, hub, True, hm.IRQ_EN, hm.EVENT_MASK, strb=0x3)
    refused(t, hub, True, hm.COLLECT_MASK, 1, strb=0x1)
    refused(t, hub, True, hm.STORE(2, 4), 0x8000_0000, strb=0xE)
    for bits in (0, hm.COLLECT | hm.PROGRAM, hm.RELOAD | hm.ABORT, 1 << 4, 1 << 31):
        refused(t, hub, True, hm.CTRL, bits)
    for e, m in ((0, 24), (1, 31), (t.neng - 1, 25)):
        refused(t, hub, False, hm.STORE(e, m))
        refused(t, hub, True, hm.STORE(e, m), 1)

    # while a slow collect runs
    for e in range(t.neng):
        t.eng_waits(e, 20)
    t.write(hm.CTRL, hm.COLLECT)
    hub.running = hm.COLLECT
    t.read(hm.STATUS, hm.ST_READY | hm.ST_BUSY | hm.CMD_COLLECT << 2, 0x3F)
    for bits in (hm.COLLECT, hm.PROGRAM, hm.RELOAD):
        refused(t, hub, True, hm.CTRL, bits)
    refused(t, hub, True, hm.STORE(1, 4), 0x1234_5678)
    t.read(hm.STORE(1, 4), 0x8010_0000)
    hub.running = None
    hub.collect()
    t.poll(hm.STATUS, hm.ST_BUSY, 0, 20_000)
    for e in range(t.neng):
        t.eng_waits(e, 1)

    # while a RELOAD runs
    t.fuse_latency(8)
    t.write(hm.CTRL, hm.RELOAD)
    hub.loading = True
    hub.running = hm.RELOAD
    t.read(hm.STATUS, hm.ST_BUSY | hm.CMD_RELOAD << 2 | hm.ST_LOADING, 0x3F)
    refused(t, hub, False, hm.STORE(2, 5))
    refused(t, hub, True, hm.STORE(2, 5), 0)
    refused(t, hub, True, hm.CTRL, hm.COLLECT)
    t.write(hm.CTRL, hm.ABORT)
    t.read(hm.EVENT, 0, hm.EV_CMD_REJECT)
    hub.loading = False
    hub.running = None
    hub.reload()
    t.wait_ready(5000)
    t.poll(hm.STATUS, hm.ST_LOADING, 0, 5000)

    # and in the load after rst_ni
    t.reset()
    hub.power_on()
    t.read(hm.STORE(3, 6), 0, err=1)
    t.read(hm.ID, hm.ID_VALUE)
    t.read(hm.STATUS, hm.ST_LOADING, 0x3F)
    t.wait_ready(5000)
    hub.raise_event(hm.EV_CMD_REJECT)
    t.check_hub(hub)
