import random

import cmb_hub_model as hm

CONFIG = "default"
MAX_CYCLES = 600_000
SEED = 4


def check(t, hub):
    for offset in hub.register_offsets():
        value, err = hub.read(offset)
        t.read(offset, value, err=err)


def build(t):
    cfg = hm.CONFIGS[CONFIG]
    rng = random.Random(SEED)
    hub = hm.Hub(cfg)
    t.boot()

    for used in (20, 64, 128, rng.randrange(1, 128)):
        image = hm.random_image(cfg, rng, used)
        errors = hm.random_read_errors(cfg, rng, image, rng.randrange(1, 6))
        t.note(f"image of {used} pairs, read errors on {len(errors)} words")
        t.fuse_clear()
        for address, word in enumerate(image):
            if word:
                t.fuse_word(address, word)
        for address, count in errors:
            t.fuse_read_error(address, count)
        hub.fuse = hm.FuseArray(cfg, image)
        hub.fuse.read_errors = [[address, count] for address, count in errors]
        hub.power_on()
        t.reset(4)
        t.wait_ready(3_000)
        check(t, hub)

        # the errors are spent, so the same image loads again without them
        for offset, value in ((hm.EVENT, hm.EVENT_MASK), (hm.CTRL, hm.RELOAD)):
            t.write(offset, value)
            hub.write(offset, value)
        t.poll(hm.EVENT, hm.EV_LOAD_DONE, hm.EV_LOAD_DONE, 5_000)
        check(t, hub)

        engines = rng.sample(range(cfg.neng), 2)
        mask = sum(1 << engine for engine in engines)
        t.engine_reset(mask, 4)
        t.wait_loaded(mask, 3_000)
        for engine in engines:
            for macro, (data, err) in enumerate(hub.engine_load(engine)):
                t.eng_got(engine, macro, data, err)
