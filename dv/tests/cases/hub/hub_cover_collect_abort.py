import cmb_hub_model as hm

MAX_CYCLES = 40_000


def build(t):
    hub = hm.Hub(t.cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)

    # wait states keep the collect in engine 0's reads when ABORT lands
    for e in range(t.neng):
        t.eng_waits(e, 4)
        t.eng_log_clear(e)
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.write(hm.CTRL, hm.COLLECT)
    t.write(hm.CTRL, hm.ABORT)
    t.poll(hm.STATUS, hm.ST_BUSY, 0, 3000)

    # No engine holds a field repair, so the store ends the same wherever the collect stopped.
    result = hub.collect(abort_after=1)
    hub.write(hm.CTRL, hm.ABORT)
    t.eng_counts(0, None, 0, 0)
    for e in range(1, t.neng):
        t.eng_counts(e, sum(1 for engine, _ in result.reads if engine == e), 0, 0)
    t.read(hm.EVENT, hub.event)
    t.check_hub(hub)
