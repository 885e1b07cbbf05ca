import cmb_hub_model as hm

MAX_CYCLES = 40_000
BOUND = 24
WORDS = {(4, 23): 0x8123_0000, (5, 23): 0x0008_0200, (6, 23): 0x8001_0000 | 0x80 | 0x11,
         (7, 23): 0x8777_0000}


def build(t):
    cfg = t.cfg
    hub = hm.Hub(cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)

    # every engine reloads at once, so the writes meet a steady stream of fuse requests
    t.engine_reset(hm.ones(t.neng), 1)
    t.access_clear()
    for (e, m), word in WORDS.items():
        t.write(hm.STORE(e, m), word)
        hub.window_write(e, m, word)
        t.measure_access(f"store_write_loading_{e}", BOUND)
    t.measure_longest_access("store_write_loading", BOUND)

    # the last macros are requested after the writes, so the engines get the new words
    t.wait_loaded()
    t.engines_loaded(hub)
    for (e, m), word in WORDS.items():
        t.eng_got(e, m, word)
    t.check_hub(hub)
