import random

import cmb_hub_model as hm
from cmb_hub_model import Record

CONFIG = "default"
MAX_CYCLES = 600_000
SEED = 9


def build(t):
    cfg = hm.CONFIGS[CONFIG]
    rng = random.Random(SEED)
    records = [Record(engine, macro, hm.random_word(rng) | 1 << 31)
               for engine in range(cfg.neng) for macro in range(0, hm.MACROS, 2)]
    image = hm.image_of(cfg, records)
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_clear()
    for address, word in enumerate(image):
        if word:
            t.fuse_word(address, word)
    t.boot()
    for engine in range(cfg.neng):
        hub.engine_load(engine)

    # software restores the whole saved image through the window
    saved = list(hub.store)
    for index, word in enumerate(saved):
        offset = hm.STORE(*divmod(index, hm.MACROS))
        t.write(offset, word, err=hub.write(offset, word))
    for engine in range(cfg.neng):
        t.read(hm.DIRTY(engine), *hub.read(hm.DIRTY(engine))[:1])
        t.read(hm.HELD(engine), *hub.read(hm.HELD(engine))[:1])

    # the engines load it, and one of them makes a field repair
    t.engine_reset(hm.ones(cfg.neng), 4)
    t.wait_loaded(hm.ones(cfg.neng), 5_000)
    for engine in range(cfg.neng):
        for macro, (data, err) in enumerate(hub.engine_load(engine)):
            t.eng_got(engine, macro, data, err)
    t.eng_repair(5, 7, 0x8000_0042)
    t.eng_origin(5, 7, 0b001)
    hub.engines[5].repair[7] = 0x8000_0042
    hub.engines[5].origin[7] = 0b001
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.write(hm.CTRL, hm.COLLECT)
    t.poll(hm.EVENT, hm.EV_COLLECT_DONE, hm.EV_COLLECT_DONE, 20_000)
    hub.command(hm.COLLECT)

    # exactly one record is appended
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.fuse_log_clear()
    t.write(hm.CTRL, hm.PROGRAM)
    t.poll(hm.EVENT, hm.EV_PROG_DONE, hm.EV_PROG_DONE, 20_000)
    hub.command(hm.PROGRAM)
    assert hub.last.records == [(2 * len(records), 5, 7, 0x8000_0042)] and not hub.last.full
    programs = [op for op in hub.last.ops if op[0] == "pg"]
    t.fuse_steps(len(programs))
    for step, (_, address, data, _) in enumerate(programs):
        t.fuse_step(step, address, data)
    for address, word in enumerate(hub.fuse.words):
        t.fuse_check(address, word)
    for offset in hub.register_offsets(store=False):
        value, err = hub.read(offset)
        t.read(offset, value, err=err)
