import cmb_hub_model as hm
import cmb_hub_stim as st

MAX_CYCLES = 400_000
SETTLE = 40
SWEEP = range(0, 32)
READS = 1 + 2 * hm.MACROS
# clock cycles from the start of the launching scan to just before its access
# reaches the repair side, so that the other engines' loads keep the store busy then
LOAD_AT = 620


def build(t):
    cfg = t.cfg
    hub = hm.Hub(cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)
    t.write(hm.COLLECT_MASK, 1)
    hub.write(hm.COLLECT_MASK, 1)
    t.eng_waits(0, 0)
    t.tap_tms_reset()
    t.hubnet_select()
    t.bridge_open()
    t.bridge_first_launch(False, hm.ID)
    t.tck_idle(SETTLE)
    t.bridge_result(hm.ID, hm.ID_VALUE)

    # An APB window write of engine 0's macro 0 walks over a bridge COLLECT one
    # cycle a step, while the other engines load. The one that arrives second waits
    # for the first to end: a COLLECT after the write leaves the word, which the
    # write made HELD, and a write after the COLLECT is refused. A clean answer
    # clears HELD for the next step.
    others = st.ones(t.neng) & ~1
    for step, delay in enumerate(SWEEP):
        window = 0x8000_0000 | (step + 1) << 20
        field = 0x0008_0000 | (step + 1) << 8 | 0x80
        t.field(hub, 0, 0, field, 0b001)
        t.eng_log_clear(0)
        t.write(hm.EVENT, hm.EVENT_MASK)
        t.engine_reset_bg(others, LOAD_AT, 1)
        t.apb_after_shift(delay, True, hm.STORE(0, 0), window)
        t.bridge_launch(True, hm.CTRL, hm.COLLECT)
        t.bg_wait()
        t.tck_idle(SETTLE)
        t.poll(hm.STATUS, hm.ST_BUSY, 0, 5_000)
        t.wait_loaded(others, 2_000)
        t.window_order_check(0, 0, window, field, READS)
        t.bridge_result(hm.CTRL, hm.ID_VALUE, 0)
        t.eng_ask(0, 0)
        t.idle(12)
    t.eng_ask_sweep_end(0b11)

    # a known word and flags again for the model's check
    t.field(hub, 0, 0, 0, 0)
    t.write(hm.STORE(0, 0), 0x8765_0000)
    hub.write(hm.STORE(0, 0), 0x8765_0000)
    t.eng_ask(0, 0)
    t.idle(12)
    t.eng_ask_check(0, *hub.serve(0, 0))
    hub.dirty[0] = True
    for e in range(1, t.neng):
        hub.engine_load(e)
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.check_hub(hub)
