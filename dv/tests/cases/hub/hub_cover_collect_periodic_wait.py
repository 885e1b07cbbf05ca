import cmb_hub_model as hm

MAX_CYCLES = 60_000
PERIOD = 16


def build(t):
    hub = hm.Hub(t.cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)

    # window writes make three words DIRTY and HELD
    words = {(0, 3): 0x8010_0000, (1, 7): 0x8020_0000, (1, 11): 0x0004_0000}
    for (e, m), word in words.items():
        t.write(hm.STORE(e, m), word)
        hub.window_write(e, m, word)
    t.write(hm.COLLECT_MASK, 0b1)
    hub.write(hm.COLLECT_MASK, 0b1)

    # PROGRAM first, then the period, so that the periodic collect falls due during PROGRAM
    for address, value in ((hm.IRQ_EN, 0), (hm.EVENT, hm.EVENT_MASK),
                           (hm.IRQ_EN, hm.EV_PROG_DONE), (hm.CTRL, hm.PROGRAM),
                           (hm.COLLECT_PERIOD, PERIOD)):
        t.write(address, value)
        hub.write(address, value)
    t.wait_output("irq", 1, 20_000)

    # engine 0 holds no field repair, so each periodic collect leaves the store alone
    t.idle(400)
    t.write(hm.COLLECT_PERIOD, 0)
    hub.write(hm.COLLECT_PERIOD, 0)
    t.poll(hm.STATUS, hm.ST_BUSY, 0, 3000)
    hub.collect(periodic=True)
    t.write(hm.IRQ_EN, 0)
    hub.write(hm.IRQ_EN, 0)
    t.read(hm.EVENT, hub.event)
    t.check_hub(hub)
