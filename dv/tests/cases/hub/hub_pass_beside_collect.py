import cmb_hub_model as hm
import cmb_hub_stim as st

MAX_CYCLES = 40_000
WAITS = {0: 1, 1: 1, 2: 4, 3: 1, 4: 1, 5: 0, 6: 1, 7: 2}


def transfer(waits):
    """Cycles of an engine's own transfer, setup and pready cycles counted."""
    return waits + 2


def build(t):
    cfg = t.cfg
    hub = hm.Hub(cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)
    for e, waits in WAITS.items():
        t.eng_waits(e, waits)
    for e in range(t.neng):
        t.field(hub, e, 4, 0x8000_0000 | e << 20, 0b001)
    collector = max(transfer(w) for w in WAITS.values())

    # the bus is free
    for e in (0, 2, 5, 7):
        own = transfer(WAITS[e])
        t.read(hm.ENGINE_REG(e, hm.ENG_REPAIR(4)), 0x8000_0000 | e << 20)
        t.access_cycles(own, own + 2)
    t.measure_access("pass_free_engine7", transfer(WAITS[7]) + 2)

    # beside a collect of every engine
    t.write(hm.IRQ_EN, hm.EV_COLLECT_DONE)
    hub.write(hm.IRQ_EN, hm.EV_COLLECT_DONE)
    t.write(hm.CTRL, hm.COLLECT)
    t.access_clear()
    for turn in range(12):
        for e in (2, 5, 0, 7):
            own = transfer(WAITS[e])
            if turn % 2:
                t.read(hm.ENGINE_REG(e, st.ENG_ID), st.ENG_ID_VALUE)
            else:
                t.read(hm.ENGINE_REG(e, hm.ENG_REPAIR(4)), 0x8000_0000 | e << 20)
            t.access_cycles(own, own + collector + 2)
        t.write(hm.ENGINE_REG(3, 0x004), 0)
        t.access_cycles(transfer(WAITS[3]), transfer(WAITS[3]) + collector + 2)
    t.read(hm.STATUS, hm.ST_BUSY | hm.CMD_COLLECT << 2, hm.ST_BUSY | 0xC)
    t.measure_longest_access("pass_beside_collect", transfer(WAITS[2]) + collector + 2)
    t.wait_output("irq", 1, 5000)
    hub.write(hm.CTRL, hm.COLLECT)
    t.check_hub(hub)
