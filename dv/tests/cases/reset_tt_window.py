import cmb_model as cm

OFFSETS = range(16)
BUSY = (0, 5, 16, 21)


def build(t):
    hist = 6
    lo, hi = 300, 307
    t.straps(post_en=0)

    # rst_ni at every cycle offset from the R1 of a word under test to past its W2
    for alternate in (True, False):
        for offset in OFFSETS:
            seed = offset + 20 * alternate
            t.reset()
            t.boot()
            t.release()
            t.tt_range(lo, hi)
            t.traffic_pattern(hist, alternate)
            t.traffic(hist, seed=seed + 1, read_pct=50, write_pct=50, lo=0, hi=lo - 1)
            for k, m in enumerate(BUSY):
                t.traffic(m, seed=seed + k + 2, read_pct=45, write_pct=45)
            t.tt_reset_window(hist, offset, word=1)

            # after the release the words written since read back exactly
            t.boot()
            t.release()
            t.read(cm.TT_STATUS)
            t.tt_counts([hist])
            t.eng_sequence(hist, [("w", lo + 1, 0x12_3456_789A_BCDE_F012), ("r", lo + 1),
                                  ("w", lo, seed), ("r", lo), ("r", lo + 1)])
            t.engine_fill(hist, lo - 4, hi + 4, seed=seed + 7)
            t.engine_scan(hist, lo - 4, hi + 4)
            t.traffic(hist, seed=seed + 3, read_pct=45, write_pct=45)
            t.idle(400)
            t.traffic(hist, on=False)
            t.idle(8)
            t.traffic_check()
    t.traffic_pattern(hist, False)
