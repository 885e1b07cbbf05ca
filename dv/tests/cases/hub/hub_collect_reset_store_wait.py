import cmb_hub_model as hm

MAX_CYCLES = 200_000
ENGINE = 0
# pulse delays after the COLLECT write, one a collect, spanning several macros
DELAYS = range(24, 48)


def build(t):
    cfg = t.cfg
    hub = hm.Hub(cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)
    others = hm.ones(t.neng) & ~(1 << ENGINE)
    t.write(hm.COLLECT_MASK, 1 << ENGINE)
    hub.write(hm.COLLECT_MASK, 1 << ENGINE)

    for delay in DELAYS:
        t.note(f"engine reset {delay} cycles into the collect")
        t.field(hub, ENGINE, 0, 0x8000_0000 | delay << 20, 0b001)
        t.field(hub, ENGINE, 23, 0x8230_0000 | delay << 8 | 1 << 19, 0b001)
        t.write(hm.EVENT, hm.EVENT_MASK)
        hub.write(hm.EVENT, hm.EVENT_MASK)

        # the other engines reload, so their fuse requests keep the store busy
        t.engine_reset(others, 1)
        t.write(hm.CTRL, hm.COLLECT)

        # the delays walk a one-cycle pulse over the reads and store waits of macros 1 to 3,
        # and wherever it falls the engine gets no read after it
        t.idle(delay)
        t.engine_reset(1 << ENGINE, 1)
        t.eng_log_clear(ENGINE)
        cut = 1 + 2 * 8
        hub.engines[ENGINE].reset_before_read = cut
        result = hub.collect()
        hub.engines[ENGINE].reset_before_read = None
        assert result.errors == [ENGINE]
        later = sum(1 for e, _ in result.reads if e == ENGINE) - (cut + 1)
        t.poll(hm.EVENT, hm.EV_COLLECT_DONE, hm.EV_COLLECT_DONE, 3000)
        t.read(hm.EVENT, hub.event, hm.EV_COLLECT_DONE | hm.EV_COLLECT_ERR | hm.EV_CHANGED)
        t.eng_counts(ENGINE, later, 0, 0)

        # every engine loads again from the store
        t.bg_wait()
        t.wait_loaded()
        t.engines_loaded(hub)
        t.read(hm.STORE(ENGINE, 23), hub.store[23])

    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.check_hub(hub)
