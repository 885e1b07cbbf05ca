import cmb_model as cm
from cmb_model import Repair


def build(t):
    hist = 2
    hash_ = t.cfg.first("hash")
    huff = t.cfg.first("huff") + 1

    # accepted repairs: two rows and a column, the spare column itself, one row
    t.fuse(hist, Repair(1, 10, 1, 20, 1, 5).word())
    t.fuse(hash_, Repair(1, 1023, 0, 0, 1, 64).word())
    t.fuse(huff, Repair(0, 0, 1, 0, 0, 0).word())

    # dropped entries: row past the depth, column past the width, equal rows, read error
    t.fuse(hash_ + 1, Repair(1, 1500, 1, 4, 1, 65).word())
    t.fuse(huff + 1, Repair(1, 3, 1, 600, 1, 37).word())
    t.fuse(6, Repair(1, 77, 1, 77, 1, 72).word())
    t.fuse(7, Repair(1, 5, 0, 0, 1, 9).word(), err=1)
    t.fuse_latency(1, 8)

    # faults hidden by the repair
    t.stuck(hist, 10, 3, 1)
    t.stuck(hist, 20, 70, 0)
    t.stuck(hist, 30, 5, 1)
    t.stuck(hist, 31, 5, 0)
    t.stuck(hash_, 1023, 0, 1)
    t.stuck(huff, 0, 35, 0)
    t.stuck(7, 5, 9, 1)
    t.start(post_en=0)

    t.check_regs([cm.FUSE_ERR, cm.EVENT])
    for m in range(t.cfg.num_macros):
        t.read(cm.REPAIR0 + 4 * m)

    # logical runs pass, physical runs see the faults
    t.run([hist], lo=0, hi=40)
    t.run([hash_], lo=1016, hi=1023)
    t.run([huff], lo=0, hi=7)
    t.run([hist], lo=0, hi=40, phys=True)
    t.run([hash_, huff], lo=1016, hi=1025, phys=True)

    # the engine reads through the remap and the column shift
    t.eng_write(hist, 10, 0xFF_0123_4567_89AB_CDEF)
    t.eng_write(hist, 30, 0x00_FFFF_FFFF_FFFF_FFFF)
    t.eng_write(hist, 31, 0xA5_0000_0000_0000_0020)
    t.eng_write(hash_, 1023, 0x8000_0000_0000_0000)
    t.eng_write(huff, 0, 0x8_0000_0001)
    for macro, row in ((hist, 10), (hist, 30), (hist, 31), (hash_, 1023), (huff, 0)):
        t.eng_read(macro, row)

    # a read error word leaves the macro without repair
    t.run([7], lo=0, hi=7)
