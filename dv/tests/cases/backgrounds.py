import cmb_model as cm
from cmb_model import Elem, parse_elem


def program(bg, down_first):
    first = "down" if down_first else "up"
    second = "up" if down_first else "down"
    return [parse_elem(f"{first}(w0)", bg), parse_elem(f"{second}(r0,w1)", bg),
            parse_elem(f"{first}(r1,w0,r0)", bg), parse_elem(f"{second}(r0)", bg, True)]


def build(t):
    hist = 4
    hash_ = t.cfg.first("hash")
    huff = t.cfg.first("huff")
    t.stuck(hist, 21, 0, 1)
    t.stuck(hist, 22, 1, 1)
    t.stuck(hist, 25, 72, 0)
    t.stuck(hash_, 20, 3, 0)
    t.stuck(hash_, 23, 64, 1)
    t.stuck(huff, 24, 36, 1)
    t.stuck(huff, 27, 2, 0)
    t.start(post_en=0)

    # logical runs over the faults are not analyzed until the last one, because
    # an analyzed run is repaired and hides the faults from the runs after it
    macros = [hist, hash_, huff]
    for bg in range(4):
        for down_first in (False, True):
            t.run_unanalyzed(macros, prog=program(bg, down_first), lo=19, hi=28)
        t.run(macros, prog=program(bg, False), lo=19, hi=28, phys=True)

    # compare mask: logical bits in logical space, physical bits in physical space
    t.run_unanalyzed(macros, prog=program(cm.BG_CHECKER, False), lo=19, hi=28, cmp_mask=0b11)
    t.run(macros, prog=program(cm.BG_CHECKER, False), lo=19, hi=28, phys=True,
          cmp_mask=1 << 72 | 1 << 64 | 1 << 36)
    t.run(macros, prog=program(cm.BG_SOLID, False), lo=19, hi=28, cmp_mask=(1 << 73) - 1)

    # sixteen elements without LAST, and four ops an element
    sixteen = [Elem(i % 2 == 1, ((True, i & 1), (False, i & 1), (True, 1 - (i & 1)),
                                 (False, 1 - (i & 1))), i % 4) for i in range(16)]
    t.run_unanalyzed(macros, prog=sixteen, lo=20, hi=23)

    # a single row, the analyzed run, the last rows and a range past the deepest macro
    t.run_unanalyzed(macros, lo=21, hi=21)
    t.run(macros, prog=program(cm.BG_SOLID, False), lo=19, hi=28)
    t.run(macros, lo=2040, hi=4095)
    t.run([hash_, huff], lo=500, hi=1100, phys=True)
