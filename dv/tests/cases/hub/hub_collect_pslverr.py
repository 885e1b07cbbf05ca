import cmb_hub_model as hm

MAX_CYCLES = 40_000


def build(t):
    cfg = t.cfg
    hub = hm.Hub(cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)

    # engine 3 answers REPAIR5 with an error, engine 6 its STATUS
    t.eng_pslverr(3, hm.ENG_REPAIR(5))
    hub.engines[3].pslverr_offsets.add(hm.ENG_REPAIR(5))
    t.eng_pslverr(6, hm.ENG_STATUS)
    hub.engines[6].pslverr_offsets.add(hm.ENG_STATUS)
    t.field(hub, 3, 2, 0x8040_0000, 0b001)
    t.field(hub, 3, 5, 0x8050_0000, 0b001)
    t.field(hub, 3, 8, 0x8080_0000, 0b001)
    t.field(hub, 4, 1, 0x0000_0081, 0b100)
    t.field(hub, 6, 0, 0x0008_0000, 0b010)
    t.field(hub, 7, 23, 0x8000_0000, 0b001)

    for e in range(t.neng):
        t.eng_log_clear(e)
    result = t.run_command(hub, hm.COLLECT, hm.EV_COLLECT_DONE, 3000)
    assert result.errors == [3, 6]
    assert [(e, m) for e, m, _ in result.written] == [(3, 2), (4, 1), (7, 23)]
    for e in range(t.neng):
        reads = sum(1 for engine, _ in result.reads if engine == e)
        errors = 1 if e in (3, 6) else 0
        t.eng_counts(e, reads, 0, errors)
    t.check_hub(hub)

    # the error bit of a pass-through read is the engine's own, and raises no event
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.read(hm.ENGINE_REG(3, hm.ENG_REPAIR(5)), 0x8050_0000, err=1)
    t.read(hm.ENGINE_REG(3, hm.ENG_REPAIR(4)), 0)
    t.read(hm.EVENT, 0)
