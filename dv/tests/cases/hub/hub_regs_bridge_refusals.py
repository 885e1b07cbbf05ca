import cmb_hub_model as hm

MAX_CYCLES = 400_000
SETTLE = 40


def bridge(t, hub, write, addr, data=0):
    """One access through the bridge, its capture checked against the model."""
    value, err = hub.access(write, addr, data)
    t.bridge_launch(write, addr, data)
    t.tck_idle(SETTLE)
    t.bridge_result(addr, None if write or err else value, err)
    return err


def refused(t, hub, write, addr, data=0):
    assert bridge(t, hub, write, addr, data), hex(addr)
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
    t.tap_tms_reset()
    t.hubnet_select()
    t.bridge_open()

    # a taken read and write first, so that each refusal below follows a clean access
    t.bridge_first_launch(False, hm.ID)
    t.tck_idle(SETTLE)
    t.bridge_result(hm.ID, hm.ID_VALUE)
    bridge(t, hub, True, hm.IRQ_EN, hm.EV_COLLECT_DONE)
    bridge(t, hub, False, hm.IRQ_EN)

    # writes to read-only registers
    for addr in (hm.ID, hm.STATUS, hm.FUSE_NEXT, hm.LOAD_ERR_CNT, hm.LINK, hm.DIRTY(0),
                 hm.HELD(1), hm.UNREP(t.neng - 1)):
        refused(t, hub, True, addr, 0xFFFF_FFFF)
        bridge(t, hub, False, hm.ID)

    # CTRL values other than one command
    for bits in (0, hm.COLLECT | hm.PROGRAM, hm.RELOAD | hm.ABORT, 1 << 4, 1 << 31):
        refused(t, hub, True, hm.CTRL, bits)

    # commands and a window write while a slow collect runs
    for e in range(t.neng):
        t.eng_waits(e, 60)
    t.write(hm.CTRL, hm.COLLECT)
    hub.running = hm.COLLECT
    for bits in (hm.COLLECT, hm.PROGRAM, hm.RELOAD):
        refused(t, hub, True, hm.CTRL, bits)
    refused(t, hub, True, hm.STORE(1, 4), 0x1234_5678)
    bridge(t, hub, False, hm.STORE(1, 4))
    hub.running = None
    hub.collect()
    t.poll(hm.STATUS, hm.ST_BUSY, 0, 200_000)
    for e in range(t.neng):
        t.eng_waits(e, 1)

    # a window read and a window write while a RELOAD runs
    t.fuse_latency(40)
    t.write(hm.CTRL, hm.RELOAD)
    hub.loading = True
    hub.running = hm.RELOAD
    refused(t, hub, False, hm.STORE(2, 5))
    refused(t, hub, True, hm.STORE(2, 5), 0)
    refused(t, hub, True, hm.CTRL, hm.COLLECT)
    hub.loading = False
    hub.running = None
    hub.reload()
    t.fuse_latency(4)
    t.wait_ready(20_000)
    t.poll(hm.STATUS, hm.ST_LOADING, 0, 5000)

    # and an unmapped offset and an absent engine's register, for the record
    refused(t, hub, False, 0x0FC)
    refused(t, hub, True, hm.STORE(1, 30), 1)
    bridge(t, hub, False, hm.STORE(1, 4))
    t.check_hub(hub)
