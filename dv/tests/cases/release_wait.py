import cmb_model as cm
import cmb_stim as cs


def build(t):
    hist = 3
    t.stuck(hist, 40, 11, 1)
    t.straps(post_en=0)
    t.reset()
    t.boot()

    # a REPAIR write while a software run is active is refused
    t.configure([hist], lo=0, hi=2047)
    result = t.launch()
    t.write(cm.REPAIR0 + 4 * hist, 1 << 31 | 5 << 20, err=1)

    # RELEASE written during the run waits for it and for the repair it finds
    t.write(cm.CTRL, cm.RELEASE, err=0)
    t.emit("irqwait", result.ops + cs.RUN_LATENCY + cs.IRQ_SLACK)
    t.emit("rd", cm.STATUS, cm.ST_WAIT_RELEASE,
           cm.ST_WAIT_RELEASE | cm.ST_MEM_READY | cm.ST_RUN_BUSY, 0)

    # so is a REPAIR write while the repair is carried out, well after the analysis
    t.idle(cs.ANALYSIS_LATENCY + 200)
    t.model.repairing = True
    t.write(cm.REPAIR0 + 4 * hist, 1 << 31 | 5 << 20, err=1)
    t.model.repairing = False
    t.model.finish_run()
    t.repair_wait()
    t.check_regs([cm.STATUS, cm.EVENT, cm.REPAIR0 + 4 * hist, cm.ORIGIN0 + 4 * hist])
    t.check_analysis([hist])

    # the repaired row serves the engine once mem_ready_o is up
    t.eng_write(hist, 40, 0)
    t.eng_read(hist, 40)
    t.check_regs([cm.PROTO_ERR])
