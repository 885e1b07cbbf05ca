import cmb_hub_model as hm

MAX_CYCLES = 60_000
PERIOD = 2000


def build(t):
    cfg = t.cfg
    hub = hm.Hub(cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)
    saved = {(1, m): 0x8000_0000 | (m + 1) << 20 for m in range(6)}
    saved[(3, 2)] = 0x0008_0000 | 0x123 << 8

    # a periodic collect over engines 1 and 3, then the window restore at once
    t.write(hm.COLLECT_MASK, 0b1010)
    hub.write(hm.COLLECT_MASK, 0b1010)
    t.write(hm.COLLECT_PERIOD, PERIOD)
    hub.write(hm.COLLECT_PERIOD, PERIOD)
    for (e, m), word in saved.items():
        t.write(hm.STORE(e, m), word)
        hub.window_write(e, m, word)

    # three periodic collects read zero from engines that never loaded the words
    t.idle(3 * PERIOD + 500)
    for _ in range(3):
        hub.collect(periodic=True)
    t.read(hm.EVENT, hm.EV_COLLECT_DONE, hm.EV_COLLECT_DONE | hm.EV_CHANGED)
    t.write(hm.COLLECT_PERIOD, 0)
    hub.write(hm.COLLECT_PERIOD, 0)
    t.poll(hm.STATUS, hm.ST_BUSY, 0, 3000)
    for (e, m), word in saved.items():
        t.read(hm.STORE(e, m), word)
    t.check_hub(hub)

    # engine 1 is served the restored words, and a collect then changes nothing
    t.engine_reset(1 << 1)
    t.wait_loaded(1 << 1)
    for m, (data, err) in enumerate(hub.engine_load(1)):
        t.eng_got(1, m, data, err)
    t.read(hm.HELD(1), 0)
    t.read(hm.HELD(3), 1 << 2)
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.run_command(hub, hm.COLLECT, hm.EV_COLLECT_DONE, 3000)
    t.read(hm.EVENT, hm.EV_COLLECT_DONE)
    t.check_hub(hub)
