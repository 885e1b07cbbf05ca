import os
import random
import sys
import time
from dataclasses import replace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cmb_lbist_model as lm  # noqa: E402

SMALL = lm.CONFIGS["small"]
MIXED = lm.CONFIGS["mixed"]
DEFAULT = lm.CONFIGS["default"]

# one segment of one chain of one cell, and one of two chains of one cell
TINY = lm.Config(2, 1, 1, (1, 1), entries=2, reset_cycles=4)
PAIR = lm.Config(2, 2, 1, (1, 1), entries=2, reset_cycles=4)


def test_configs_match_package():
    assert DEFAULT.seg_len == (896, 768, 1024, 544) and DEFAULT.num_chains == 32
    assert SMALL.seg_len == (8, 5) and SMALL.num_chains == 4 and SMALL.entries == 2
    assert MIXED.seg_len == (9, 1, 23, 64) and MIXED.num_chains == 40
    for cfg in lm.CONFIGS.values():
        assert cfg.prpg_poly == 0x0040_0007 and cfg.misr_poly == 0x04C1_1DB7
        assert max(cfg.seg_len) == cfg.l_max and len(cfg.seg_len) == cfg.num_seg


def test_prpg_steps_by_hand():
    poly = 0x0040_0007
    state = 1
    for _ in range(31):
        state = lm.lfsr_step(state, poly, 32)
    assert state == 0x8000_0000
    state = lm.lfsr_step(state, poly, 32)
    assert state == 0x0040_0007
    assert lm.lfsr_step(state, poly, 32) == 0x0080_000E
    assert lm.lfsr_step(0x8000_0001, poly, 32) == 0x0040_0005
    assert lm.lfsr_step(0xC000_0000, poly, 32) == 0x8040_0007


def test_misr_steps_by_hand():
    poly = 0x04C1_1DB7
    assert lm.lfsr_step(0, poly, 32) ^ 1 == 1
    assert lm.lfsr_step(1, poly, 32) ^ 0 == 2
    assert lm.lfsr_step(0x8000_0000, poly, 32) == 0x04C1_1DB7
    assert lm.lfsr_step(0x8000_0000, poly, 32) ^ 3 == 0x04C1_1DB4


def test_primitive_polynomials():
    assert lm.is_primitive(0x0040_0007, 32)
    assert lm.is_primitive(0x04C1_1DB7, 32)
    assert lm.is_primitive(0x3, 4)
    assert not lm.is_primitive(0xF, 4)
    assert not lm.is_primitive(0x1, 32)
    assert lm.prime_factors((1 << 32) - 1) == [3, 5, 17, 257, 65537]


def test_powx_against_stepping():
    state = 1
    for exponent in range(1, 3001):
        state = lm.lfsr_step(state, 0x0040_0007, 32)
        if exponent in (1, 31, 32, 33, 1000, 3000):
            assert lm.poly_powx(exponent, 0x0040_0007, 32) == state, exponent


def test_phase_shifter_row0():
    taps = lm.prpg_taps(DEFAULT, 64)
    assert taps[0] == 1 << 31
    assert len(set(taps)) == 64 and all(taps)


def test_phase_shifter_rows_are_shifted_sequences():
    taps = lm.prpg_taps(DEFAULT, 64)
    rng = random.Random(3)
    for chain in (1, 2, 17, 31, 32, 63):
        seed = rng.randint(1, 0xFFFF_FFFF)
        state = seed
        later = lm.poly_mulmod(seed, lm.poly_powx(chain << 26, 0x0040_0007, 32),
                               0x0040_0007, 32)
        for _ in range(300):
            assert lm.parity(state & taps[chain]) == later >> 31 & 1, chain
            state = lm.lfsr_step(state, 0x0040_0007, 32)
            later = lm.lfsr_step(later, 0x0040_0007, 32)


def test_prpg_stream_against_phase_shifter():
    taps = lm.prpg_taps(MIXED)
    seed = 0x89AB_CDEF
    for chain in (0, 5, 39):
        bits = lm.prpg_stream(MIXED, seed, chain, 77)
        state = seed
        for strobe in range(77):
            assert bits >> (76 - strobe) & 1 == lm.parity(state & taps[chain])
            state = lm.lfsr_step(state, 0x0040_0007, 32)


def test_chain_lengths():
    assert lm.chain_lengths(SMALL, 0) == [8, 7, 6, 5]
    assert lm.chain_lengths(SMALL, 1) == [5, 5, 4, 4]
    assert lm.chain_lengths(MIXED, 1) == [1] * 40
    for longest in range(1, 1025):
        cfg = replace(DEFAULT, seg_len=(longest,) * 4)
        lengths = lm.chain_lengths(cfg, 0)
        assert max(lengths) == longest and min(lengths) >= 1


def test_one_cell_segment_by_hand():
    # one cell, boundary 0 and itself as both neighbours: the capture keeps the cell,
    # so the unload of pattern p is bit 31 of S(p-1)
    entry = lm.Entry(patterns=3, seed=0x8000_0000)
    assert lm.run_test(TINY, 1, entry).signature == 0x4
    entry = lm.Entry(patterns=3, seed=0xC000_0000)
    assert lm.run_test(TINY, 1, entry).signature == 0x6
    assert lm.run_test(TINY, 1, replace(entry, loc=True, div=8, gap=7)).signature == 0x6
    assert lm.run_test(TINY, 1, lm.Entry(patterns=3, seed=1)).signature == 0


def test_two_cell_segment_by_hand():
    # chain 0 captures chain 1, chain 1 captures NOT chain 0
    taps = lm.prpg_taps(PAIR)
    seed = 0x1357_9BDF
    state = seed
    load = [lm.parity(state & taps[chain]) for chain in range(2)]
    captured = [load[1], 1 ^ load[0]]
    sig = lm.lfsr_step(0, 0x04C1_1DB7, 32) ^ (captured[0] | captured[1] << 1)
    assert lm.run_test(PAIR, 1, lm.Entry(patterns=1, seed=seed)).signature == sig


def test_fast_matches_slow():
    rng = random.Random(11)
    for cfg in (SMALL, MIXED, PAIR):
        for _ in range(40 if cfg is not MIXED else 12):
            seg = rng.randrange(cfg.num_seg)
            entry = lm.random_entry(cfg, seg, rng, max_patterns=5, dump=rng.random() < 0.5)
            faults = []
            for _ in range(rng.randint(0, 3)):
                fault = lm.random_fault(cfg, seg, rng)
                if all((f.chain, f.cell) != (fault.chain, fault.cell) for f in faults):
                    faults.append(fault)
            state = [rng.getrandbits(64) for _ in range(cfg.num_chains)]
            fast = lm.run_test(cfg, seg, entry, faults, state)
            slow = lm.run_test_slow(cfg, seg, entry, faults, state)
            assert fast.signature == slow.signature, (cfg, seg, entry, faults)
            assert fast.dump == slow.dump and fast.dump_unknown == slow.dump_unknown


def test_fast_matches_slow_with_x_chain():
    entry = lm.Entry(patterns=3, seed=0x55, dump=True, loc=True)
    fast = lm.run_test(SMALL, 0, entry)
    slow = lm.run_test_slow(SMALL, 0, entry)
    assert fast.signature is None and slow.signature is None
    assert fast.dump == slow.dump and fast.dump_unknown == slow.dump_unknown
    assert any(fast.dump_unknown)


def test_x_chain_needs_mask():
    entry = lm.Entry(patterns=2, seed=0x1234)
    assert lm.run_test(SMALL, 0, entry).signature is None
    assert lm.run_test(SMALL, 1, entry).signature is not None
    masked = replace(entry, mask=lm.x_mask(SMALL, 0))
    assert lm.x_mask(SMALL, 0) == 0x8 and lm.x_mask(MIXED, 0) == 1 << 39
    assert lm.run_test(SMALL, 0, masked).signature is not None


def test_functional_state_does_not_matter():
    rng = random.Random(5)
    entry = lm.random_entry(MIXED, 3, rng, dump=True)
    state = [rng.getrandbits(64) for _ in range(40)]
    assert lm.run_test(MIXED, 3, entry, functional_state=state).signature == entry.signature
    assert lm.run_test(MIXED, 3, entry, functional_state=state).dump == \
        lm.run_test(MIXED, 3, entry).dump


def test_fold_for_more_chains_than_misr_inputs():
    base = lm.Entry(patterns=3, seed=0xACE1, div=2)
    everything = (1 << 40) - 1
    only = {chain: lm.signature(MIXED, 3, replace(base, mask=everything & ~(1 << chain)))
            for chain in (0, 7, 32, 39)}
    both = lm.signature(MIXED, 3, replace(base, mask=everything & ~(1 | 1 << 32)))
    assert both == only[0] ^ only[32]
    assert all(only.values())
    # chain 32 lands on input bit 0, so it enters as chain 0 would
    cfg = replace(MIXED, misr_w=64, misr_poly=0x0000_0000_0000_001B)
    wide = lm.signature(cfg, 3, replace(base, mask=everything & ~(1 << 32)))
    assert wide != only[32]


def test_masked_chain_ignored():
    rng = random.Random(7)
    for _ in range(20):
        chain = rng.randrange(4)
        entry = lm.with_signature(SMALL, 1, lm.Entry(patterns=1, seed=rng.randint(1, 1 << 32),
                                                      mask=1 << chain))
        fault = lm.Fault(rng.choice(("cap_sa0", "cap_sa1")), chain,
                         rng.randrange(lm.chain_lengths(SMALL, 1)[chain]))
        assert not lm.detects(SMALL, 1, entry, fault)
    entry = lm.Entry(patterns=4, seed=0x77, mask=0xF)
    assert lm.signature(SMALL, 1, entry) == 0


def test_faults_detected_for_most_seeds():
    rng = random.Random(9)
    for kind in ("cap_sa0", "cap_sa1", "scan_sa0", "scan_sa1"):
        for cfg, seg in ((SMALL, 0), (MIXED, 2)):
            fault = lm.random_fault(cfg, seg, rng, (kind,))
            hits = 0
            for _ in range(20):
                entry = lm.Entry(patterns=4, seed=rng.randint(1, 1 << 32),
                                 mask=lm.x_mask(cfg, seg))
                hits += lm.detects(cfg, seg, entry, fault)
            assert hits >= 16, (kind, cfg.num_chains, hits)


def test_transition_fault_needs_loc():
    rng = random.Random(13)
    seen = {"cap_str": 0, "cap_stf": 0}
    for _ in range(30):
        for kind in seen:
            fault = lm.random_fault(MIXED, 3, rng, (kind,))
            entry = lm.Entry(patterns=6, seed=rng.randint(1, 1 << 32), div=4)
            assert not lm.detects(MIXED, 3, entry, fault)
            seen[kind] += lm.detects(MIXED, 3, replace(entry, loc=True), fault)
    assert seen["cap_str"] >= 15 and seen["cap_stf"] >= 15, seen


def test_scan_fault_in_dump():
    entry = lm.Entry(patterns=2, seed=0x2468, dump=True)
    good = lm.run_test(SMALL, 1, entry)
    bad = lm.run_test(SMALL, 1, entry, [lm.Fault("scan_sa1", 2, 1)])
    assert [index for index, _ in good.dump] == list(range(5))
    # chain 2 has four cells, so strobes 3 and 4 pass through cell 1
    assert all(bits >> 2 & 1 for _, bits in bad.dump[3:])
    assert good.signature != bad.signature


def test_dump_slices_are_masked():
    rng = random.Random(17)
    entry = lm.random_entry(MIXED, 0, rng, dump=True)
    result = lm.run_test(MIXED, 0, entry)
    assert len(result.dump) == 9
    assert all(bits & entry.mask == 0 for _, bits in result.dump)
    assert not any(result.dump_unknown)


def test_entry_words_round_trip():
    entry = lm.Entry(patterns=0x1234, div=8, gap=7, loc=True, dump=True, last=True,
                     seed=0xDEAD_BEEF, mask=0x0123_4567_89AB_CDEF,
                     signature=0xFEDC_BA98_7654_3210)
    words = entry.words()
    assert words[0] == 0xC1F8_1234
    assert words[1:] == [0xDEAD_BEEF, 0x89AB_CDEF, 0x0123_4567, 0x7654_3210, 0xFEDC_BA98, 0, 0]
    assert lm.Entry.from_words(words) == entry
    assert lm.Entry(reserved=0x1F).words()[0] == 0xBE11_0001


def test_entry_legality():
    assert lm.Entry().legal()
    assert not lm.Entry(valid=False).legal()
    assert not lm.Entry(seed=0).legal()
    assert not lm.Entry(patterns=0).legal()
    assert not lm.Entry(gap=0).legal()
    for div in range(16):
        assert lm.Entry(div=div).legal() == (div in (1, 2, 4, 8))
    assert lm.run_test(SMALL, 1, lm.Entry(div=3)).outcome == lm.NOT_RUN


def test_rom_image():
    entries = [lm.Entry(seed=5), lm.Entry(seed=6, last=True)]
    image = lm.rom_image(SMALL, {1: entries})
    assert image[0x80 | 0x8 | 1] == 6
    assert image[0x80 | 0] == entries[0].words()[0]
    assert len(image) == 16


def test_list_outcomes():
    good = lm.with_signature(SMALL, 1, lm.Entry(patterns=2, seed=3))
    bad = replace(good, signature=good.signature ^ 1)
    steps = lm.list_outcomes(SMALL, 1, [])
    assert [(s.index, s.outcome) for s in steps] == [(0, lm.NOT_RUN)]
    steps = lm.list_outcomes(SMALL, 1, [good, replace(good, seed=0)])
    assert [(s.index, s.outcome) for s in steps] == [(0, lm.PASS), (1, lm.NOT_RUN)]
    steps = lm.list_outcomes(SMALL, 1, [replace(good, last=True), bad])
    assert [(s.index, s.outcome) for s in steps] == [(0, lm.PASS)]
    steps = lm.list_outcomes(SMALL, 1, [bad, good])
    assert [(s.index, s.outcome) for s in steps] == [(0, lm.FAIL), (1, lm.PASS)]
    steps = lm.list_outcomes(SMALL, 1, [good, good], rom_errors=[(0, 4)])
    assert [(s.index, s.outcome) for s in steps] == [(0, lm.NOT_RUN)]
    assert lm.next_entry(SMALL, [good, good], 0, lm.PASS) == 1
    assert lm.next_entry(SMALL, [good, good], 1, lm.PASS) == 0
    assert lm.next_entry(SMALL, [good, good], 0, lm.NOT_RUN) == 0
    assert lm.next_entry(MIXED, [replace(good, last=True), good], 0, lm.FAIL) == 0


def test_post():
    # a small seed leaves chain 0 at zero for the first strobes, so spread its bits
    seeds = (0x9E37_79B9, 0x3C6E_F372)
    lists = {seg: [lm.with_signature(SMALL, seg, lm.Entry(patterns=3, seed=seeds[seg], last=True,
                                                         mask=lm.x_mask(SMALL, seg)))]
             for seg in range(2)}
    assert lm.post(SMALL, {0: lists[0][:1], 1: [replace(lists[1][0], last=False)]}).failed == 2
    result = lm.post(SMALL, lists)
    assert result.failed == 0 and result.tested == 3
    assert [r.status for r in result.records] == [lm.PASS, lm.PASS]
    result = lm.post(SMALL, lists, faults={1: [lm.Fault("scan_sa0", 0, 0)]})
    assert result.failed == 2
    assert result.records[1].status == lm.FAIL and result.records[1].fail_cnt == 1


def test_cycle_formulas():
    entry = lm.Entry(patterns=3, div=2, gap=3, loc=True)
    times = lm.test_cycles(SMALL, 0, entry)
    assert times["period"] == 8 * 2 + 2 * 3 + 2
    assert times["load"] == 3 + 16
    assert times["A"] == 5 and times["B"] == [24, 48, 72]
    assert times["E"] == 96 and times["iso_fall"] == 96 + 4 + 3
    strobes = lm.strobe_cycles(SMALL, 0, entry)
    assert len(strobes) == 8 * 4
    assert strobes[0] == 5 + 3 + 1 and strobes[7] == times["B"][0] - 1
    assert strobes[8] == 24 + 3 + 3 + 2 + 1 - 1 + 1
    assert strobes[-1] == times["E"] - 1
    assert lm.capture_cycles(SMALL, 0, entry) == [27, 28, 51, 52, 75, 76]
    assert lm.fixed_cost_limit(1024, 8, 7) == 8192 + 7 + 16 + 48
    assert lm.fixed_cost_limit(8, 1, 7, 4) == 8 + 7 + 4 + 48
    assert lm.fixed_cost_limit(8, 1, 1, 255) == 8 + 1 + 255 + 48


def test_default_post_is_fast():
    start = time.time()
    lists = {seg: [lm.with_signature(DEFAULT, seg, lm.Entry(patterns=4, seed=seg + 1, loc=True,
                                                           mask=lm.x_mask(DEFAULT, seg)))
                   for _ in range(4)] for seg in range(4)}
    assert lm.post(DEFAULT, lists).failed == 0
    assert time.time() - start < 20


def test_random_cases_are_fast():
    start = time.time()
    rng = random.Random(21)
    for _ in range(200):
        cfg = rng.choice((SMALL, MIXED))
        seg = rng.randrange(cfg.num_seg)
        entry = lm.random_entry(cfg, seg, rng, max_patterns=16)
        lm.run_test(cfg, seg, entry, [lm.random_fault(cfg, seg, rng)])
    assert time.time() - start < 10


def test_cli():
    assert lm.main(["--cfg", "small", "--seg", "1", "--seed", "0x99", "--patterns", "2",
                    "--fault", "cap_sa1:0:0", "--dump"]) == 0


def main():
    tests = [(name, fn) for name, fn in sorted(globals().items()) if name.startswith("test_")]
    failed = 0
    for name, fn in tests:
        try:
            fn()
            print(f"PASS {name}")
        except AssertionError as error:
            failed += 1
            print(f"FAIL {name}: {error}")
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
