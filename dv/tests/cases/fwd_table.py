import cmb_model as cm
from cmb_model import Repair, parse_prog


def words(seed, count, width):
    value = seed
    found = []
    for _ in range(count):
        value = (value * 0x9E3779B97F4A7C15 + 0x632BE59BD9B4E019) & cm.ones(128)
        found.append(value >> 40 & cm.ones(width))
    return found


def forwarding(t, m, row0, row1, plain, data):
    # a write to a remapped row and a read of it in the next cycle
    t.eng_sequence(m, [("w", row0, data[0]), ("r", row0), ("w", row1, data[1]), ("r", row1)])

    # back-to-back writes and reads over several cycles
    t.eng_sequence(m, [("w", row0, data[2]), ("w", row0, data[3]), ("r", row0), ("r", row0),
                       ("w", row0, data[4]), ("w", row1, data[5]), ("r", row0), ("r", row1),
                       ("w", row1, data[6]), ("r", row0), ("r", row1), ("w", plain, data[7]),
                       ("r", row1), ("r", plain), ("w", row0, data[8]), None, ("r", row0)])
    t.eng_sequence(m, [step for i in range(12)
                       for step in (("w", (row0, row1)[i % 2], data[9 + i]),
                                    ("r", (row0, row1)[i % 2]))])


def build(t):
    hash_ = t.cfg.first("hash") + 1
    huff = t.cfg.first("huff") + 3
    t.fuse(hash_, Repair(1, 100, 1, 101, 0, 0).word())
    t.fuse(huff, Repair(1, 301, 1, 300, 1, 12).word())
    t.start(post_en=0, release=False)

    # (w, r) elements on the remapped rows in logical space and on the spare rows in
    # physical space
    t.run([hash_, huff], prog="up(w0,r0) up(w1,r1) down(w0,r0,w1,r1) up(r1)", lo=99, hi=102)
    t.run([hash_, huff], prog="up(w0,r0) up(w1,r1) down(w0,r0,w1,r1) up(r1)", lo=299, hi=302)
    t.run([hash_], prog=parse_prog("up(w1,r1,w0,r0) down(w1,r1)", bg=cm.BG_CHECKER),
          lo=100, hi=101)
    t.run([hash_], prog="up(w0,r0,w1,r1) down(w0,r0) up(r0)", phys=True, lo=1024, hi=1025)
    t.run([huff], prog=parse_prog("down(w1,r1) up(w0,r0,r0)", bg=cm.BG_COL), phys=True,
          lo=511, hi=513)

    # the same with stuck cells in the spare rows, compared on every bit
    t.spare_defect(hash_, 0, 33, 0)
    t.spare_defect(huff, 1, 20, 1)
    t.run([hash_], prog="up(w1,r1) down(w0,r0)", stop=True, skip=100, lo=100, hi=101)
    t.run([huff], prog="up(w0,r0) down(w1,r1)", stop=True, skip=100, lo=299, hi=301)
    t.run([hash_], prog="up(w1,r1,w0,r0)", phys=True, lo=1024, hi=1025)
    t.run([huff], prog="up(w0,r0,w1,r1)", phys=True, lo=512, hi=513)
    t.spare_release(hash_, 0, 33)
    t.spare_release(huff, 1, 20)
    t.release()

    forwarding(t, hash_, 100, 101, 102, words(3, 24, t.cfg.width(hash_)))
    forwarding(t, huff, 301, 300, 302, words(4, 24, t.cfg.width(huff)))

    # a stuck cell of a spare row is seen through the path of the write before
    t.spare_defect(hash_, 0, 33, 0)
    t.spare_defect(huff, 1, 20, 1)
    ones_hash = cm.ones(t.cfg.width(hash_))
    t.eng_sequence(hash_, [("w", 100, ones_hash), ("r", 100), None, ("r", 100),
                           ("w", 100, 0), ("r", 100), ("w", 101, ones_hash), ("r", 101)])
    t.eng_sequence(huff, [("w", 300, 0), ("r", 300), None, ("r", 300), ("w", 300, 0xF_FFFF_FFFF),
                          ("r", 300), ("w", 301, 0), ("r", 301)])
    t.eng_read(hash_, 100)
    t.eng_read(huff, 300)

    # the released cells work again
    t.spare_release(hash_, 0, 33)
    t.spare_release(huff, 1, 20)
    t.eng_sequence(hash_, [("w", 100, 0x1234_5678_9ABC_DEF0), ("r", 100)])
    t.eng_sequence(huff, [("w", 300, 0x9_8765_4321), ("r", 300)])
    t.check_regs([cm.PROTO_ERR, cm.EVENT])
