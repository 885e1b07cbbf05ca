import cmb_hub_model as hm

MAX_CYCLES = 200_000
ROUNDS = 8


def build(t):
    cfg = t.cfg
    rng = t.rng
    image = hm.random_image(cfg, rng, used=min(20, cfg.fuse_words // 4))
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.fuse_latency(1, 6, 2, 8)
    t.boot()
    t.engines_loaded(hub)

    for round_number in range(ROUNDS):
        t.note(f"round {round_number}")
        errors = set()
        for e in range(t.neng):
            t.eng_waits(e, rng.choice((0, 1, 1, 2, 5)))
            ready = rng.random() < 0.85
            t.eng_ready(e, "auto" if ready else False)
            hub.engines[e].mem_ready = ready
        for _ in range(rng.randrange(4, 16)):
            e, m = rng.randrange(t.neng), rng.randrange(hm.MACROS)
            origin = rng.choice((0b001, 0b010, 0b100, 0b011))
            if rng.random() < 0.15:
                origin |= hm.ORIGIN_PENDING
            if rng.random() < 0.15:
                origin |= hm.ORIGIN_UNREPAIRABLE
            t.field(hub, e, m, hm.random_word(rng), origin)
        if rng.random() < 0.5:
            e, m = rng.randrange(t.neng), rng.randrange(hm.MACROS)
            offset = rng.choice((hm.ENG_REPAIR(m), hm.ENG_ORIGIN(m)))
            t.eng_pslverr(e, offset)
            hub.engines[e].pslverr_offsets.add(offset)
            errors.add((e, offset))
        mask = rng.randrange(1, 1 << t.neng)
        t.write(hm.COLLECT_MASK, mask)
        hub.write(hm.COLLECT_MASK, mask)
        t.run_command(hub, hm.COLLECT, hm.EV_COLLECT_DONE, 8000)
        for e, offset in errors:
            t.eng_pslverr(e, offset, False)
            hub.engines[e].pslverr_offsets.discard(offset)
        t.check_hub(hub)

        # now and then the new words go to the fuses and come back through a reset
        if round_number % 3 == 2:
            t.run_command(hub, hm.PROGRAM, hm.EV_PROG_DONE, 30_000)
            t.fuse_check_image(dict(enumerate(hub.fuse.words)))
            t.check_hub(hub)
            t.engine_hold(hm.ones(t.neng))
            t.reset()
            hub.power_on()
            t.wait_ready(3000)
            t.engine_hold(0)
            t.wait_loaded(limit=3000)
            for e in range(t.neng):
                for m, (data, err) in enumerate(hub.engine_load(e)):
                    t.eng_got(e, m, data, err)
            t.check_hub(hub)
