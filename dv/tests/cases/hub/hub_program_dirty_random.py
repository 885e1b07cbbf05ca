import random

import cmb_hub_model as hm
from cmb_hub_model import Record

CONFIG = "default"
MAX_CYCLES = 1_500_000
SEED = 5


def check(t, hub):
    for offset in hub.register_offsets():
        value, err = hub.read(offset)
        t.read(offset, value, err=err)


def access(t, hub, offset, value):
    err = hub.write(offset, value)
    t.write(offset, value, err=err)


def command(t, hub, bit, done):
    access(t, hub, hm.EVENT, hm.EVENT_MASK)
    t.write(hm.CTRL, bit)
    t.poll(hm.EVENT, done, done, 40_000)
    return hub.command(bit)


def engines_load(t, hub, mask):
    t.engine_reset(mask, 4)
    t.wait_loaded(mask, 4_000)
    for engine in range(hub.cfg.neng):
        if mask >> engine & 1:
            for macro, (data, err) in enumerate(hub.engine_load(engine)):
                t.eng_got(engine, macro, data, err)


def build(t):
    cfg = hm.CONFIGS[CONFIG]
    rng = random.Random(SEED)
    hub = hm.Hub(cfg)
    t.boot()
    for engine in range(cfg.neng):
        hub.engine_load(engine)
    every = hm.ones(cfg.neng)

    # a list of valid records
    records = [Record(rng.randrange(cfg.neng), rng.randrange(hm.MACROS), hm.random_word(rng))
               for _ in range(12)]
    image = hm.image_of(cfg, records)
    t.fuse_clear()
    for address, word in enumerate(image):
        if word:
            t.fuse_word(address, word)
    hub.fuse = hm.FuseArray(cfg, image)
    hub.power_on()
    t.reset(4)
    t.wait_ready(3_000)
    engines_load(t, hub, every)
    check(t, hub)

    for round_number in range(3):
        t.note(f"round {round_number}")

        # field repairs, some of them pending and some stale copies without a field entry
        for _ in range(rng.randrange(4, 16)):
            engine, macro = rng.randrange(cfg.neng), rng.randrange(hm.MACROS)
            word = hm.random_word(rng)
            origin = rng.choice((1, 2, 4, 0)) | rng.choice(
                (0, 0, 0, hm.ORIGIN_PENDING, hm.ORIGIN_UNREPAIRABLE))
            hub.engines[engine].repair[macro] = word
            hub.engines[engine].origin[macro] = origin
            t.eng_repair(engine, macro, word)
            t.eng_origin(engine, macro, origin)
        command(t, hub, hm.COLLECT, hm.EV_COLLECT_DONE)
        check(t, hub)

        # window writes, most of them unchanged
        for _ in range(rng.randrange(4, 12)):
            engine, macro = rng.randrange(cfg.neng), rng.randrange(hm.MACROS)
            word = hub.store[hub.index(engine, macro)]
            if rng.random() < 0.3:
                word = hm.random_word(rng)
            access(t, hub, hm.STORE(engine, macro), word)

        # program, then the same words after a reload and at the engines
        t.fuse_log_clear()
        result = command(t, hub, hm.PROGRAM, hm.EV_PROG_DONE)
        programs = [op for op in hub.last.ops if op[0] == "pg"]
        t.fuse_steps(len(programs))
        for step, (_, address, data, _) in enumerate(programs):
            t.fuse_step(step, address, data)
        for address, word in enumerate(hub.fuse.words):
            t.fuse_check(address, word)
        check(t, hub)
        assert result == (0, False) and not any(hub.dirty)

        saved = list(hub.store)
        command(t, hub, hm.RELOAD, hm.EV_LOAD_DONE)
        check(t, hub)
        assert hub.store == saved
        engines_load(t, hub, every)
