# The adapter and expected(...) are set by the runner before this script.

transport select jtag
reset_config trst_only

# The port sits between the hub and TDO, so it is declared first. It is
# enabled by linking it through the hub's HUBNET register.
jtag newtap port tap -irlen $expected(port_irlen) -ircapture 0x1 -irmask 0x3 \
    -expected-id $expected(port_idcode) -disable
jtag newtap hub tap -irlen 4 -ircapture 0x5 -irmask 0xf -expected-id $expected(hub_idcode)

set ir(idcode) 0x1
set ir(hubnet) 0x7
set passed 0
set failed 0

proc check {name got want} {
    global passed failed
    if {$got == $want} {
        echo [format "PASS %s = 0x%x" $name $got]
        incr passed
    } else {
        echo [format "FAIL %s: read 0x%x, expected 0x%x" $name $got $want]
        incr failed
    }
}

proc finish {} {
    global passed failed
    echo "checks: $passed passed, $failed failed"
    if {$failed != 0} {
        shutdown error
    }
    shutdown
}

# LINK with both SIBs closed, taking effect in Run-Test/Idle
proc link {mask} {
    global ir expected
    irscan hub.tap $ir(hubnet)
    set captured [drscan hub.tap $expected(hubnet_len) $mask]
    runtest 2
    return $captured
}

jtag configure port.tap -event tap-enable "link $expected(port_mask)"
jtag configure port.tap -event tap-disable "link 0"

init

# the hub alone
irscan hub.tap $ir(idcode)
scan [drscan hub.tap 32 0] %x hub_id
check "hub IDCODE alone" $hub_id $expected(hub_idcode)

# link the port, then its IDCODE and the hub's through the longer path
jtag tapenable port.tap
check "port enabled" [jtag tapisenabled port.tap] 1
irscan hub.tap $ir(hubnet)
scan [drscan hub.tap $expected(hubnet_len) $expected(port_mask)] %x links
check "LINK" $links $expected(port_mask)
irscan port.tap $ir(idcode)
scan [drscan port.tap 32 0] %x port_id
check "port IDCODE" $port_id $expected(port_idcode)
irscan hub.tap $ir(idcode)
scan [drscan hub.tap 32 0] %x hub_id
check "hub IDCODE with the port linked" $hub_id $expected(hub_idcode)

# unlinking parks the port again
jtag tapdisable port.tap
irscan hub.tap $ir(hubnet)
scan [drscan hub.tap $expected(hubnet_len) 0] %x links
check "LINK after unlinking" $links 0
irscan hub.tap $ir(idcode)
scan [drscan hub.tap 32 0] %x hub_id
check "hub IDCODE alone again" $hub_id $expected(hub_idcode)

finish
