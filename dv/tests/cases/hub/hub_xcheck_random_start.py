import cmb_hub_model as hm

RANDOM_INIT = True
SEED = 7
MAX_CYCLES = 60_000


def build(t):
    cfg = t.cfg
    records = [hm.Record(e, (5 * e) % hm.MACROS, 0x8000_0000 | e << 20 | 1 << 19)
               for e in range(t.neng)]
    image = hm.image_of(cfg, records)
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)

    # every register at its reset value after a start from random flop values
    t.boot()
    t.engines_loaded(hub)
    for e in range(t.neng):
        for m, (data, err) in enumerate(hub.engine_load(e)):
            t.eng_got(e, m, data, err)
    t.check_hub(hub)
    t.outputs(ready=1, irq=0, hub_err=0)
    t.tap_idcode()

    # a collect and a PROGRAM
    t.field(hub, 3, 4, 0x8044_0000, 0b001)
    t.run_command(hub, hm.COLLECT, hm.EV_COLLECT_DONE, 3000)
    t.run_command(hub, hm.PROGRAM, hm.EV_PROG_DONE, 5000)
    t.fuse_check_image(dict(enumerate(hub.fuse.words)))
    t.check_hub(hub)
