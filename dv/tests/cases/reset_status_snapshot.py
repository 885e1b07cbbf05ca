SMALL = True

# TCK half periods in ps, each with offsets from 0 past the load period of the snapshot loop
SPEEDS = ((2500, 24), (10000, 64))
WIDTHS = range(1, 9)

# oldest snapshot a capture may show, and the longest wait for a load
WINDOW = 400
LOAD_LIMIT = 2000


def rich_status(t):
    """Boot, release and stop a run at its first fail, which leaves five of bits 10:3 set."""
    t.boot()
    t.release()
    t.configure([0], lo=0, hi=15, stop=True)
    t.launch()
    t.wait_run()


def build(t):
    t.stuck(0, 5, 3, 1)
    t.straps(post_en=0)
    t.reset()
    rich_status(t)
    t.tap_setup(True, False, False)
    places, length = t.tap.layout()

    # two pulses of one width, each the same offset after a load of the hold register
    for half, offsets in SPEEDS:
        t.tck(half, 0)
        t.emit("snapscan", 1, length, 1 << places["sib_status"], places["status"], WINDOW)
        for offset in range(offsets):
            for width in WIDTHS:
                for _ in range(2):
                    t.emit("snapwait", offset, LOAD_LIMIT)
                    t.reset(width)
                rich_status(t)
        t.emit("snapscan", 0, 0, 0, 0, 0)
        t.tap_status()
