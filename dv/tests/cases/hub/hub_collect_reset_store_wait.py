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
        t.eng_log_clear(ENGINE)

        # the other engines reload, so their fuse requests keep the store busy
        t.engine_reset(others, 1)
        t.write(hm.CTRL, hm.COLLECT)
        t.engine_reset_bg(1 << ENGINE, delay, 1)

        # a one-cycle pulse anywhere between macro 0 and macro 23 cuts the engine
        hub.engines[ENGINE].reset_before_read = 1 + 2 * 8
        result = hub.collect()
        hub.engines[ENGINE].reset_before_read = None
        assert result.errors == [ENGINE]
        assert (ENGINE, 23) not in [(e, m) for e, m, _ in result.written]
        t.poll(hm.EVENT, hm.EV_COLLECT_DONE, hm.EV_COLLECT_DONE, 3000)
        t.read(hm.EVENT, hm.EV_COLLECT_DONE | hm.EV_COLLECT_ERR,
               hm.EV_COLLECT_DONE | hm.EV_COLLECT_ERR)
        t.eng_reads(ENGINE, hm.ENG_REPAIR(23), 0)
        t.eng_reads(ENGINE, hm.ENG_ORIGIN(23), 0)

        # every engine loads again from the store
        t.bg_wait()
        t.wait_loaded()
        t.engines_loaded(hub)
        t.read(hm.STORE(ENGINE, 23), hub.store[23])

    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.check_hub(hub)
