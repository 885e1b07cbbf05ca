import cmb_model as cm
from cmb_model import Repair


def build(t):
    hist, other = 3, 9
    hash_ = t.cfg.first("hash")

    # fuse words whose invalid entries carry stray field bits
    t.fuse(hist, Repair(1, 12, 0, 345, 0, 66).word())
    t.fuse(hash_, Repair(0, 700, 1, 8, 0, 17).word())
    t.fuse(other, Repair(0, 2047, 0, 2047, 0, 127).word())
    t.straps(post_en=0)
    t.reset()
    t.boot()
    t.check_regs([cm.REPAIR0 + 4 * m for m in (hist, hash_, other)])

    # restores with stray field bits in their invalid entries
    t.write(cm.REPAIR0 + 4 * hist, Repair(0, 99, 1, 400, 0, 5).word(), err=0)
    t.write(cm.REPAIR0 + 4 * other, Repair(1, 33, 0, 1234 & 0x7FF, 1, 70).word(), err=0)
    t.check_regs([cm.REPAIR0 + 4 * hist, cm.ORIGIN0 + 4 * hist,
                  cm.REPAIR0 + 4 * other, cm.ORIGIN0 + 4 * other])
    t.release()
    t.check_regs([cm.STATUS, cm.REPAIR0 + 4 * hist, cm.REPAIR0 + 4 * other])
