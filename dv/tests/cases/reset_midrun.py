import cmb_model as cm
from cmb_model import Repair


def build(t):
    t.fuse(9, Repair(1, 5, 0, 0, 1, 3).word())
    t.stuck(9, 5, 11, 1)
    t.start(post_en=0)
    traffic = [8, 9, 10, 15, 18, 19, 22, 23]
    for seed, m in enumerate(traffic):
        t.traffic(m, seed=seed + 1)

    # rst_ni in the middle of a run and of the engine traffic
    t.configure([0, 1, 16, 20], lo=0, hi=2047)
    t.launch()
    t.idle(3000)
    t.reset()
    t.read(cm.ID)
    t.read(cm.STATUS, care=~cm.ST_FUSE_BUSY)
    t.boot()
    t.check_regs([cm.STATUS, cm.EVENT, cm.MASK, cm.RUN_FAILS, cm.CAP_INFO, cm.REPAIR0 + 36])
    t.release()

    # the traffic resumes against the data written before the reset
    for seed, m in enumerate(traffic):
        t.traffic(m, seed=seed + 11)
    t.run([0, 1, 16, 20], lo=0, hi=63)
    t.idle(2000)
    t.traffic_check()
