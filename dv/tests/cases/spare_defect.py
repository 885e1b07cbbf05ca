import cmb_model as cm
from cmb_model import Repair


def build(t):
    hist = 1
    huff = t.cfg.first("huff") + 2
    depth = t.cfg.depth(hist)
    t.fuse(hist, Repair(1, 100, 1, 101, 0, 0).word())
    t.fuse(huff, Repair(0, 0, 1, 300, 0, 0).word())
    t.start(post_en=0)

    # a stuck bit in spare row 0 of a history macro and in spare row 1 of a Huffman macro
    t.spare_defect(hist, 0, 7, 1)
    t.spare_defect(huff, 1, 36, 0)
    t.spare_defect(huff, 1, 0, 1)

    # physical space reaches the spare rows directly
    t.run([hist], lo=depth - 4, hi=depth + 1, phys=True)
    t.run([huff], lo=508, hi=513, phys=True)

    # logical space reaches them through the remap
    t.run([hist], lo=96, hi=104)
    t.run([huff], lo=296, hi=303)
    t.eng_write(hist, 100, 0)
    t.eng_read(hist, 100)

    # released, the spare row works again
    t.spare_release(hist, 0, 7)
    t.spare_release(huff, 1, 36)
    t.spare_release(huff, 1, 0)
    t.run([hist, huff], lo=96, hi=303)
    t.check_regs([cm.MACRO_FAIL])
