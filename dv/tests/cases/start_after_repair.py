import cmb_model as cm
import cmb_stim as cs


def build(t):
    hist, other = 3, 5
    t.stuck(hist, 40, 11, 1)
    t.stuck(other, 9, 2, 0)
    t.straps(post_en=0)
    t.reset()
    t.boot()

    # a software run before the release finds a repair, carried out when it ends
    t.configure([hist], lo=0, hi=2047)
    result = t.launch()
    t.emit("irqwait", result.ops + cs.RUN_LATENCY + cs.IRQ_SLACK)
    t.model.finish_run()
    repair = t.model.repair_cycles
    t.model.repair_cycles = 0
    t.repair_notes()

    # a START accepted during the repair is launched only after it
    t.idle(cs.ANALYSIS_LATENCY + 200)
    t.configure([other], lo=0, hi=63)
    result = t.launch()
    t.idle(1000)
    t.emit("rd", cm.STATUS, cm.ST_RUN_BUSY, cm.ST_RUN_BUSY, 0)
    t.emit("irqwait", repair * 11 // 10 + result.ops + cs.RUN_LATENCY + cs.IRQ_SLACK)
    t.model.finish_run()
    t.repair_wait()
    t.check_results([other])
    t.check_regs([cm.REPAIR0 + 4 * hist, cm.ORIGIN0 + 4 * hist, cm.REPAIR0 + 4 * other,
                  cm.STATUS])
    t.check_analysis([hist, other])
