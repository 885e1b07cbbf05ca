import cmb_hub_model as hm
import cmb_hub_stim as st

MAX_CYCLES = 400_000
ENGINE = 0
WAITS = (0, 1, 2, 3, 5, 8, 12, 20)
# the word that every other engine holds, so that the store answers them with it
OTHER_WORD = 0x8123_0000 | 1 << 19 | 0x45 << 8
RESET_DELAYS = (0, 150, 300, 450, 600)
WINDOW_READS = 12


def own_words():
    return [0x8000_0000 | (m + 1) << 20 | 0x0008_0000 | m << 8 | 0x11 for m in range(hm.MACROS)]


def repair_choice(hub, round_index, m):
    """A field repair that equals the stored word, the others' word, zero, the word
    of the macro before, or a new word."""
    store = hub.store
    base = ENGINE * hm.MACROS
    kind = (m + round_index) % 5
    if kind == 0:
        return store[base + m]
    if kind == 1:
        return OTHER_WORD
    if kind == 2:
        return 0
    if kind == 3:
        return store[base + (m - 1) % hm.MACROS]
    return 0x0008_0000 | (round_index + 1) << 8 | m << 1 | 0x8000_0000


def build(t):
    cfg = t.cfg
    others = st.ones(t.neng) & ~(1 << ENGINE)
    image = hm.image_of(cfg, [hm.Record(ENGINE, m, w) for m, w in enumerate(own_words())])
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_latency(4)
    t.fuse_image(image)
    t.boot()
    t.engines_loaded(hub)

    # every other engine holds the same word, served to it again after a reset
    for e in range(t.neng):
        if e == ENGINE:
            continue
        for m in range(hm.MACROS):
            t.write(hm.STORE(e, m), OTHER_WORD)
            hub.write(hm.STORE(e, m), OTHER_WORD)
    t.engine_reset(others, 1)
    t.wait_loaded(others)
    t.engines_loaded(hub, others)
    for addr, value in ((hm.COLLECT_MASK, 1 << ENGINE), (hm.EVENT, hm.EVENT_MASK)):
        t.write(addr, value)
        hub.write(addr, value)

    # Collects of one engine with wait states on its reads, while the store answers
    # the others' fuse requests and window reads with other words. Each decision
    # must be taken on the engine's own store word.
    round_index = 0
    for traffic in (True, False):
        for waits in WAITS:
            t.note(f"collect with {waits} wait states, traffic {int(traffic)}")
            for m in range(hm.MACROS):
                t.field(hub, ENGINE, m, repair_choice(hub, round_index, m), 0b001)
            t.eng_waits(ENGINE, waits)
            if traffic:
                for delay in RESET_DELAYS:
                    t.engine_reset_bg(others, delay, 1)
            t.write(hm.CTRL, hm.COLLECT)
            hub.write(hm.CTRL, hm.COLLECT)
            if traffic:
                for index in range(WINDOW_READS):
                    e = 1 + index % (t.neng - 1)
                    t.read(hm.STORE(e, index % hm.MACROS), OTHER_WORD)
            t.poll(hm.EVENT, hm.EV_COLLECT_DONE, hm.EV_COLLECT_DONE, 5_000)
            t.bg_wait()
            t.wait_loaded(others)
            t.events(hub.event)
            hub.write(hm.EVENT, hm.EVENT_MASK)
            t.read(hm.DIRTY(ENGINE), hub.read(hm.DIRTY(ENGINE))[0])
            t.read(hm.HELD(ENGINE), hub.read(hm.HELD(ENGINE))[0])
            for m in range(hm.MACROS):
                t.read(hm.STORE(ENGINE, m), hub.store[ENGINE * hm.MACROS + m])
            round_index += 1

    t.eng_waits(ENGINE, 0)
    t.check_hub(hub)
