import cmb_hub_model as hm

MAX_CYCLES = 60_000


def build(t):
    cfg = t.cfg
    hub = hm.Hub(cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)

    t.field(hub, 3, 6, 0x8060_0000, 0b001)
    t.field(hub, 3, 7, 0x8070_0000, 0b001)
    t.field(hub, 3, 9, 0x8090_0000, 0b001)
    t.field(hub, 4, 0, 0x0000_0090, 0b100)

    # engine 3 is reset in the first access cycle of its ORIGIN7 read
    t.eng_clear(3)
    t.engine_reset_on(3, hm.ENG_ORIGIN(7), 4)
    hub.engines[3].reset_before_read = 1 + 2 * 7 + 1
    result = t.run_command(hub, hm.COLLECT, hm.EV_COLLECT_DONE, 3000)
    hub.engines[3].reset_before_read = None
    assert [(e, m) for e, m, _ in result.written] == [(3, 6), (4, 0)]
    t.bg_wait()

    # engine 3 loads again from the store, so it gets its own repair of macro 6
    t.wait_loaded(1 << 3)
    for m, (data, err) in enumerate(hub.engine_load(3)):
        t.eng_got(3, m, data, err)
    t.check_hub(hub)

    # a reset in the STATUS read skips the whole engine
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.field(hub, 5, 2, 0x8020_0000, 0b001)
    t.field(hub, 6, 2, 0x8020_0000, 0b001)
    t.engine_reset_on(5, hm.ENG_STATUS, 4)
    hub.engines[5].reset_before_read = 0
    result = t.run_command(hub, hm.COLLECT, hm.EV_COLLECT_DONE, 3000)
    hub.engines[5].reset_before_read = None
    assert result.errors == [5]
    t.bg_wait()
    t.wait_loaded(1 << 5)
    hub.engine_load(5)
    t.check_hub(hub)
