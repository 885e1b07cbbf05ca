import cmb_hub_model as hm
import cmb_hub_stim as st

MAX_CYCLES = 80_000


def build(t):
    cfg = t.cfg
    records = [hm.Record(e, m, hm.random_word(t.rng)) for e in range(t.neng) for m in (0, 23)]
    image = hm.image_of(cfg, records)
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.fuse_latency(1, 6, 1, 6)

    # the testbench checks every output in every cycle from here on
    t.engine_hold(st.ones(t.neng))
    t.reset()
    t.engine_hold(0)
    t.wait_ready(3000)
    t.wait_loaded(limit=3000)
    t.engines_loaded(hub)
    t.tap_idcode()
    t.ir_scan(4, st.IR_HUBNET, st.IR_CAPTURE, 0xF)
    t.ir_scan(4, st.IR_BYPASS, st.IR_CAPTURE, 0xF)
    t.dr_scan(8, 0xA5, 0x4A, 0xFE)

    # traffic of every kind
    for e in range(t.neng):
        t.field(hub, e, 11, 0x8000_0000 | e << 20, 0b001)
    t.write(hm.CTRL, hm.COLLECT)
    for e in range(t.neng):
        t.read(hm.ENGINE_REG(e, hm.ENG_REPAIR(11)), 0x8000_0000 | e << 20)
    t.poll(hm.STATUS, hm.ST_BUSY, 0, 5000)
    hub.collect()
    t.run_command(hub, hm.PROGRAM, hm.EV_PROG_DONE, 20_000)
    t.engine_reset(0b1010_0101, 3)
    t.wait_loaded(limit=3000)
    t.parity_error(2, 0)
    hub.corrupt(2, 0, data_flip=1)
    t.engine_reset(1 << 2, 3)
    t.wait_loaded(limit=3000)
    hub.engine_load(2)
    t.tap_trst()
    t.run_command(hub, hm.RELOAD, hm.EV_LOAD_DONE, 5000)
    t.reset(3)
    hub.power_on()
    t.wait_ready(3000)
    t.check_hub(hub)
