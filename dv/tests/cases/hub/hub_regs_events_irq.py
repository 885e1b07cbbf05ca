import cmb_hub_model as hm
import cmb_hub_stim as st

MAX_CYCLES = 40_000


def build(t):
    cfg = t.cfg
    image = hm.image_of(cfg, [hm.Record(1, 2, 0x8123_4000)])
    hub = hm.Hub(cfg, hm.FuseArray(cfg, image))
    t.fuse_image(image)
    t.boot()
    t.engines_loaded(hub)
    t.read(hm.ID, hm.ID_VALUE)
    t.access_cycles(2)
    t.check_hub(hub)
    t.outputs(ready=1, irq=0, hub_err=0)

    # irq_o follows EVENT & IRQ_EN
    t.write(hm.IRQ_EN, hm.EV_LOAD_DONE)
    hub.write(hm.IRQ_EN, hm.EV_LOAD_DONE)
    t.outputs(irq=1)
    t.write(hm.EVENT, hm.EV_LOAD_DONE)
    hub.write(hm.EVENT, hm.EV_LOAD_DONE)
    t.outputs(irq=0)
    t.write(hm.IRQ_EN, hm.EV_CMD_REJECT)
    hub.write(hm.IRQ_EN, hm.EV_CMD_REJECT)
    t.outputs(irq=0)
    t.write(hm.ID, 0, err=1)
    hub.write(hm.ID, 0)
    t.outputs(irq=1)
    t.write(hm.IRQ_EN, 0)
    hub.write(hm.IRQ_EN, 0)
    t.outputs(irq=0)
    t.read(hm.EVENT, hm.EV_CMD_REJECT)
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)

    # field widths
    t.write(hm.IRQ_EN, 0xFFFF_FFFF)
    hub.write(hm.IRQ_EN, 0xFFFF_FFFF)
    t.write(hm.COLLECT_MASK, 0xFFFF_FFFF)
    hub.write(hm.COLLECT_MASK, 0xFFFF_FFFF)
    t.write(hm.COLLECT_PERIOD, 0xFFFF_FFFF)
    hub.write(hm.COLLECT_PERIOD, 0xFFFF_FFFF)
    t.check_hub(hub, store=False)
    t.write(hm.COLLECT_PERIOD, 0)
    hub.write(hm.COLLECT_PERIOD, 0)
    t.write(hm.IRQ_EN, 0)
    hub.write(hm.IRQ_EN, 0)

    # commands with nothing to do end at once
    t.write(hm.COLLECT_MASK, 0)
    hub.write(hm.COLLECT_MASK, 0)
    t.run_command(hub, hm.COLLECT, hm.EV_COLLECT_DONE, 50)
    t.run_command(hub, hm.PROGRAM, hm.EV_PROG_DONE, 50)
    t.write(hm.IRQ_EN, 0)
    hub.write(hm.IRQ_EN, 0)
    t.write(hm.CTRL, hm.ABORT)
    hub.write(hm.CTRL, hm.ABORT)
    t.fuse_steps(0)
    t.check_hub(hub)

    # hub_err_o from a parity error seen through the window, cleared through ERR
    t.write(hm.EVENT, hm.EVENT_MASK)
    hub.write(hm.EVENT, hm.EVENT_MASK)
    t.parity_error(1, 2, 1 << 32)
    hub.corrupt(1, 2, parity_flip=1)
    value, err = hub.read(hm.STORE(1, 2))
    t.read(hm.STORE(1, 2), value, err=err)
    t.outputs(hub_err=1, irq=0)
    t.read(hm.ERR, 1)
    t.read(hm.STATUS, hm.ST_READY | hm.ST_HUB_ERR, 0x7F)
    t.write(hm.ERR, 0)
    t.outputs(hub_err=1)
    t.write(hm.ERR, 1)
    hub.write(hm.ERR, 1)
    t.outputs(hub_err=0)
    t.read(hm.EVENT, hm.EV_PARITY_ERR)

    # a window write mends the parity and holds the word
    t.write(hm.STORE(1, 2), 0x8123_4000)
    hub.window_write(1, 2, 0x8123_4000)
    t.check_hub(hub)
    t.outputs(hub_err=0)
