import cmb_model as cm


def build(t):
    hash_, huff = t.cfg.first("hash"), t.cfg.first("huff")

    # the wave of macros 15 to 17 mixes a history macro and two hash macros
    for row, col in ((10, 5), (700, 40), (1500, 66)):
        t.stuck(15, row, col, 1)
    for row, col in ((3, 7), (500, 7), (1000, 7), (200, 30)):
        t.stuck(hash_, row, col, 0)
    t.stuck(hash_ + 1, 12, 60, 1)
    t.stuck(hash_ + 1, 12, 61, 1)
    t.stuck(hash_ + 1, 13, 64, 1)

    # lane 2 of a wave of hash and Huffman macros
    for i in range(9):
        t.stuck(huff, 20 + 50 * i, 1 + 4 * i, 1)
    t.stuck(huff + 3, 511, 35, 1)

    t.straps(post_en=1, budget=3)
    t.reset()
    t.boot()
    t.idle(64)
    t.check_analysis()

    # the overflow of Huffman macro 20 fences every stream and the tables
    t.fence_check()
    t.read(cm.EVENT)
    t.eng_read(hash_, 3)
    t.eng_read(0, 3)
    t.read(cm.PROTO_ERR)
