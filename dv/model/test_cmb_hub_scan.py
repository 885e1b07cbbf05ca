#!/usr/bin/env python3
import sys
import traceback

import cmb_hub_scan as hs

RESULTS = []


def case(function):
    RESULTS.append(function)
    return function


def expect(seen, wanted, what):
    if seen != wanted:
        raise AssertionError(f"{what}: expected {wanted}, seen {seen}")


def ports(irs=(4, 5, 7, 3)):
    taps = [hs.PortTap(ir, 0x1000_0001 | p << 12, dr_len=5 + p) for p, ir in enumerate(irs)]
    return taps


def small_hub(devices=None, idcode=0x1CB2_0001):
    devices = devices if devices is not None else ports((4, 5, 7, 3, 6))
    return hs.Hub(neng=2, nchild=1, idcode=idcode, ports=devices)


def start(hub, hubs=None):
    session = hs.Session(hub, hubs)
    session.trst(1)
    session.tms_reset()
    return session


def link(session, hub, links, sib_status=0, sib_access=0, access=None, pre=()):
    session.scan_ir(hs.ir_vector(hub, hs.IR_HUBNET))
    bits = list(pre) + hs.hubnet_bits(hub, links, sib_status, sib_access, access)
    out = session.scan_dr(bits)
    return out[len(pre):]


@case
def port_tap_idcode():
    tap = hs.PortTap(7, 0x1234_5679, dr_len=13, dr_code=0x22)
    tap.set_trst(1)
    seen = []
    for tms in (0, 1, 0, 0):
        tap.fall()
        tap.rise(tms, 0)
    for i in range(32):
        tap.fall()
        seen.append(tap.tdo())
        tap.rise(int(i == 31), 0)
    expect(hs.value_of(seen), 0x1234_5679, "IDCODE")


@case
def hub_alone():
    hub = small_hub()
    s = start(hub)
    expect(hs.value_of(s.scan_ir(hs.bits_of(0xF, 4))), 0b0101, "IR capture")
    s.tms_reset()
    expect(hs.value_of(s.scan_dr([0] * 32)), 0x1CB2_0001, "IDCODE")
    s.scan_ir(hs.bits_of(0xF, 4))
    expect(s.scan_dr([1, 0]), [0, 1], "BYPASS")


@case
def link_two_ports():
    hub = small_hub()
    s = start(hub)
    captured = link(s, hub, {1, 3})
    expect(captured[:hub.nport], [0] * hub.nport, "links before")
    expect(hub.linked, [0] * hub.nport, "links wait for Run-Test/Idle")
    s.idle(1)
    expect(hub.linked, [0, 1, 0, 1, 0], "links in effect")
    expect(hub.ir_path_length(), 4 + 5 + 3, "IR length")
    out = s.scan_ir([1] * 12)
    # port 3 nearest TDO, then port 1, then the hub
    expect(out, hs.bits_of(0b101, 3) + hs.bits_of(0b00101, 5) + hs.bits_of(0b0101, 4),
           "IR capture of the path")
    s.scan_ir(hs.ir_vector(hub, 0xF, {1: 1, 3: 1}))
    out = s.scan_dr([0] * 65)
    expect(hs.value_of(out[:32]), 0x1000_3001, "port 3 IDCODE")
    expect(hs.value_of(out[32:64]), 0x1000_1001, "port 1 IDCODE")
    expect(out[64], 0, "hub BYPASS")


@case
def link_waits_outside_idle():
    hub = small_hub()
    s = start(hub)
    s.scan_ir(hs.ir_vector(hub, hs.IR_HUBNET))
    s.scan("dr", hs.hubnet_bits(hub, {2}), end=hs.SELECT_DR)
    s.walk([1, 0, 0])
    expect(hub.state, hs.SHIFT_IR, "state")
    expect(hub.linked[2], 0, "no link outside Run-Test/Idle")
    out = s.shift([1] * 4)
    expect(hs.value_of(out), 0b0101, "path still the hub alone")
    s.walk([0, 0, 1, 1, 1])
    expect(hub.state, hs.SELECT_DR, "state")
    expect(hub.linked[2], 0, "no link in Pause-IR or Update-IR")
    s.walk([1, 0, 1, 1, 0])
    expect(hub.linked[2], 0, "not before the falling edge in Run-Test/Idle")
    s.idle(1)
    expect(hub.linked[2], 1, "link at Run-Test/Idle")


@case
def reset_by_tms_parks():
    hub = small_hub()
    s = start(hub)
    link(s, hub, {0, 4})
    s.idle(2)
    s.walk([1, 1, 1])
    expect(hub.state, hs.TLR, "host")
    expect(hub.port_trst(0), 0, "port TRST in Test-Logic-Reset")
    s.cycle(0)
    expect(hub.linked, [0] * 5, "parked")
    expect(hub.port_trst(0), 0, "port TRST until the next falling edge")
    expect(hub.ports[0].state, hs.TLR, "port TAP")
    s.cycle(0)
    expect(hub.port_trst(0), 1, "port TRST released")
    expect(hub.ports[0].state, hs.RTI, "port TAP walks to Run-Test/Idle")


@case
def trst_parks():
    hub = small_hub()
    s = start(hub)
    link(s, hub, {3})
    s.idle(1)
    s.walk([1, 0, 0, 0])
    s.trst_pulse()
    expect(hub.linked, [0] * 5, "parked")
    expect(hub.pending, [0] * 5, "pending cleared")
    expect(hub.ports[3].state, hs.TLR, "port TAP reset")
    expect(hub.ports[3].resets, 1, "port TAP resets")


@case
def power_good_pulse():
    hub = small_hub()
    s = start(hub)
    link(s, hub, {1, 2})
    s.idle(3)
    s.pg_pulse(0, 1)
    expect(hub.port_trst(1), 0, "port TRST with power good low")
    expect(hub.in_path(1), 0, "bypassed at once")
    s.idle(1)
    expect(hub.linked, [0, 0, 1, 0, 0], "parked at the next falling edge")
    expect(hub.lost, 1, "LINK_LOST")
    s.idle(1)
    expect(hub.sync2[1], 1, "power good back at the second falling edge")
    expect(hub.port_trst(1), 1, "port TRST released")
    out = s.scan_ir([1] * 11)
    expect(out, hs.bits_of(0b0000101, 7) + hs.bits_of(0b0101, 4), "remaining path")
    captured = link(s, hub, {2}, sib_status=1, pre=[0])
    fields = hs.hubnet_fields(hub, captured)
    captured = link(s, hub, {2}, sib_status=1, pre=[0])
    fields = hs.hubnet_fields(hub, captured)
    expect(fields["status"][hs.ST_LINK_LOST], 1, "LINK_LOST captured")
    captured = link(s, hub, {2}, sib_status=1, pre=[0])
    expect(hs.hubnet_fields(hub, captured)["status"][hs.ST_LINK_LOST], 0, "cleared")
    expect(hub.link_events & hs.EV_LINK_LOST, hs.EV_LINK_LOST, "event")


@case
def refused_link():
    hub = small_hub()
    s = start(hub)
    s.ready(0, 4, 0)
    link(s, hub, {0, 4}, sib_status=1)
    s.idle(1)
    expect(hub.linked, [1, 0, 0, 0, 0], "port 4 refused")
    expect(hub.pending[4], 0, "pending bit cleared")
    captured = link(s, hub, {0}, sib_status=1, pre=[0])
    expect(hs.hubnet_fields(hub, captured)["status"][hs.ST_LINK_REFUSED], 1, "LINK_REFUSED")


@case
def refusal_at_second_edge():
    hub = small_hub()
    s = start(hub)
    s.ready(0, 2, 0)
    s.scan_ir(hs.ir_vector(hub, hs.IR_HUBNET))
    s.walk([1, 0, 0])
    s.shift(hs.hubnet_bits(hub, {2}))
    s.cycle(1)
    s.ready(0, 2, 1)
    s.cycle(0)
    expect(hub.refused, 0, "no refusal in Update-DR")
    s.cycle(0)
    expect(hub.refused, 1, "refused while the synchronizer is low")
    s.tms_reset()
    s.scan_ir(hs.ir_vector(hub, hs.IR_HUBNET))
    s.scan_dr(hs.hubnet_bits(hub, {2}))
    s.idle(1)
    expect(hub.linked[2], 1, "linked once synchronized")


@case
def flag_in_capture_cycle():
    hub = small_hub()
    s = start(hub)
    link(s, hub, {0}, sib_status=1)
    s.idle(2)
    s.walk([1, 0])
    s.ready(0, 0, 0)
    s.ready(0, 0, 1)
    s.cycle(0)
    expect(hub.flag_bits[0], None, "open in its own capture")
    s.shift(hs.hubnet_bits(hub, set(), sib_status=1))
    s.walk([1, 0])
    captured = link(s, hub, set(), sib_status=1)
    expect(hs.hubnet_fields(hub, captured)["status"][hs.ST_LINK_LOST], 1, "kept")


@case
def access_read():
    hub = small_hub()
    s = start(hub)
    link(s, hub, set(), sib_access=1)
    link(s, hub, set(), sib_access=1, access=hs.access_bits(1, 0, hs.REG_ID))
    s.idle(hs.SETTLE)
    captured = link(s, hub, set(), sib_access=1)
    access = hs.hubnet_fields(hub, captured)["access"]
    expect(access[:2], [0, 0], "BUSY and ACC_ERR")
    expect(hs.value_of(access[12:]), hs.HUB_ID, "read data")
    link(s, hub, set(), sib_access=1, access=hs.access_bits(1, 0, 0x0FC))
    s.idle(hs.SETTLE)
    captured = link(s, hub, set(), sib_access=1)
    expect(hs.hubnet_fields(hub, captured)["access"][1], 1, "refused read")


@case
def child_two_levels():
    child = hs.Hub(neng=2, nchild=1, idcode=0x1CB2_1001, ports=ports((4, 6, 5, 3, 4)),
                   name="child")
    root = hs.Hub(neng=2, nchild=1, ports=ports((4, 5, 7, 3)) + [child])
    s = start(root, [root, child])
    link(s, root, {4})
    s.idle(1)
    expect(root.ir_path_length(), 8, "IR with the child")
    s.scan_ir(hs.ir_vector(root, 0xF, {4: (hs.IR_HUBNET, {})}))
    s.scan_dr(hs.hubnet_bits(child, {1}) + [0])
    s.idle(1)
    expect(child.linked, [0, 1, 0, 0, 0], "child link")
    expect(root.ir_path_length(), 4 + 4 + 6, "IR two levels")
    s.scan_ir(hs.ir_vector(root, 0xF, {4: (hs.IR_IDCODE, {1: 1})}))
    out = s.scan_dr([0] * 65)
    expect(hs.value_of(out[:32]), 0x1000_1001, "child port IDCODE")
    expect(hs.value_of(out[32:64]), 0x1CB2_1001, "child IDCODE")
    s.tms_reset()
    expect(child.linked, [0] * 5, "child parked by the root's reset")
    expect(child.ports[1].state, hs.TLR, "child port reset")


@case
def ijtag_access_two_levels():
    mbist = hs.IjtagTap(0x1CB0_0001, registers={0x000: 0x434D_4201, 0x480: (0x1, 0x7)})
    child = hs.Hub(neng=2, nchild=1, idcode=0x1CB2_1001, ports=[mbist] + ports((7, 4, 5, 6)),
                   name="child")
    root = hs.Hub(neng=2, nchild=1, ports=ports((4, 5, 3, 6)) + [child])
    s = start(root, [root, child])
    link(s, root, {4})
    s.idle(1)
    s.select(0xF, {4: (hs.IR_HUBNET, {})})
    s.hubnet({0}, child=4)
    s.idle(1)
    s.select(0xF, {4: (0xF, {0: 0b0100})})
    expect(mbist.chain_length(), 3, "SIB network with the SIBs closed")
    s.scan_dr(hs.compose(root, [0], {4: ([0], {0: mbist.network_bits([0, 1, 0])})})[0])
    expect(mbist.chain_length(), 47, "access segment open")
    bits = mbist.network_bits([0, 1, 0], hs.access_bits(1, 0, 0x480))
    s.scan_dr(hs.compose(root, [0], {4: ([0], {0: bits})})[0])
    s.idle(hs.SETTLE)
    bits, spans = hs.compose(root, [0], {4: ([0], {0: mbist.network_bits([0, 0, 0])})})
    out = hs.pick(s.scan_dr(bits), spans, 4, 0)
    segment = out[mbist.layout["access"]:mbist.layout["access"] + hs.ACCESS_LEN]
    expect(segment[:2], [0, 0], "BUSY and ACC_ERR")
    expect(segment[12:15], [1, 0, 0], "cared bits")
    expect(segment[15:20], [None] * 5, "open bits")
    expect(mbist.chain_length(), 3, "closed again")


@case
def reset_clears_flags():
    hub = small_hub()
    s = start(hub)
    link(s, hub, {1}, sib_status=1)
    s.idle(2)
    s.pg_pulse(0, 1)
    s.idle(2)
    expect(hub.lost, 1, "LINK_LOST")
    s.tms_reset()
    expect(hub.lost, 0, "LINK_LOST after Test-Logic-Reset")
    captured = link(s, hub, set(), sib_status=1)
    captured = link(s, hub, set(), sib_status=1)
    expect(hs.hubnet_fields(hub, captured)["status"][hs.ST_LINK_LOST], 0, "not captured")


@case
def vector_lines():
    hub = small_hub()
    s = start(hub)
    s.idle(2)
    lines = [line for line in s.text().splitlines() if line.startswith("C ")]
    expect(len(lines), s.count, "cycle lines")
    fields = lines[-1].split()
    expect(len(fields[6]), hub.nport, "state string")


def main():
    passed = failed = 0
    for function in RESULTS:
        try:
            function()
            passed += 1
        except Exception:
            failed += 1
            print(f"FAIL {function.__name__}")
            traceback.print_exc()
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
