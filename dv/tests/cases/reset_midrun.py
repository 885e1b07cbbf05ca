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

    # only words written since the reset are read back
    t.eng_sequence(8, [("w", 40, 0x12_3456_789A_BCDE), ("r", 40), ("rw", 40, 0x5A), ("r", 40)])
    t.eng_sequence(9, [("w", 5, 0xFF_0000_FFFF), ("r", 5), ("w", 6, 0x1), ("r", 6)])
    t.eng_sequence(18, [("w", 7, 0xDEAD_BEEF_0BAD_F00D), ("r", 7)])
    t.engine_fill(10, 0, 255, seed=5)
    t.engine_scan(10, 0, 255)

    # the traffic resumes with its shadows cleared at the reset
    for seed, m in enumerate(traffic):
        t.traffic(m, seed=seed + 11)
    t.run([0, 1, 16, 20], lo=0, hi=63)
    t.idle(2000)
    t.traffic_check()
