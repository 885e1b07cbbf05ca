import cmb_hub_model as hm

MAX_CYCLES = 120_000
ENGINE = 2
MACRO = 10
SWEEP = range(16)


def build(t):
    cfg = t.cfg
    hub = hm.Hub(cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)
    index = hub.index(ENGINE, MACRO)
    t.write(hm.COLLECT_MASK, 1 << ENGINE)
    hub.write(hm.COLLECT_MASK, 1 << ENGINE)
    t.eng_waits(ENGINE, 1)

    # A fuse request of the word is raised a step later in each collect, from the
    # read of REPAIRm on, so that it passes the collector's write. The answer holds
    # the word from before the write or the one after it, and HELD is set with the
    # old word whenever the write came before the answer's HELD update. A clean
    # answer then clears HELD for the next collect.
    for delay in SWEEP:
        old = hub.store[index]
        new = 0x8000_0000 | (delay + 1) << 20 | delay << 8 | 0x80
        t.field(hub, ENGINE, MACRO, new, 0b001)
        t.eng_ask(ENGINE, MACRO, delay, after_read=hm.ENG_REPAIR(MACRO))
        t.write(hm.EVENT, hm.EVENT_MASK)
        hub.write(hm.EVENT, hm.EVENT_MASK)
        t.write(hm.CTRL, hm.COLLECT)
        result = hub.collect()
        assert result.written == [(ENGINE, MACRO, new)]
        t.poll(hm.STATUS, hm.ST_BUSY, 0, 5_000)
        t.eng_ask_meet(ENGINE, MACRO, old, new, 0b0111)
        t.read(hm.EVENT, hub.event)
        t.read(hm.STORE(ENGINE, MACRO), new)
        t.read(hm.DIRTY(ENGINE), hub.flags(hub.dirty, ENGINE))
        t.eng_ask(ENGINE, MACRO)
        t.idle(12)
        t.eng_ask_check(ENGINE, *hub.serve(ENGINE, MACRO))
    t.eng_ask_sweep_end(0b0110)
    t.check_hub(hub)
