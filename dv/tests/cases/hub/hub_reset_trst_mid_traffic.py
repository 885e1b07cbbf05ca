import cmb_hub_model as hm
import cmb_hub_stim as st

MAX_CYCLES = 60_000


def build(t):
    cfg = t.cfg
    hub = hm.Hub(cfg)
    t.fuse_clear()
    t.boot()
    t.engines_loaded(hub)
    t.tap_idcode()
    for e in range(t.neng):
        t.eng_waits(e, 4)
        t.field(hub, e, e, 0x8000_0000 | (e + 1) << 20, 0b001)

    # TRST in the middle of a collect and of a scan; the repair side carries on
    t.write(hm.IRQ_EN, hm.EV_COLLECT_DONE)
    hub.write(hm.IRQ_EN, hm.EV_COLLECT_DONE)
    t.write(hm.CTRL, hm.COLLECT)
    hub.write(hm.CTRL, hm.COLLECT)
    t.trst_pulse(130_000, 45_000)
    t.ir_scan(4, hm.CTRL, 0, 0)
    t.tap_tms_reset()
    t.wait_output("irq", 1, 6000)
    t.check_hub(hub)

    # a scan in the first TCK cycle after TRST gives IDCODE
    t.tap_trst()
    t.dr_scan(32, 0, cfg.idcode, st.ones(32))
    t.read(hm.LINK, 0)
    t.read(hm.ID, hm.ID_VALUE)
    t.outputs(ready=1, irq=1, hub_err=0)
