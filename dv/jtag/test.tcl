# The adapter, run(...) and expected(...) are set by the runner before this script.

transport select jtag
reset_config trst_only

# OpenOCD lists the TAP next to TDO first, and that is controller 1
foreach name {ctrl1 ctrl0} {
    jtag newtap $name tap -irlen 4 -ircapture 0x5 -irmask 0xf -expected-id $expected(idcode)
}

init

set ir(idcode) 0x1
set ir(ijtag) 0x4
set poll_limit 64
set passed 0
set failed 0

# register offsets
set reg(ID) 0x000
set reg(CTRL) 0x004
set reg(RUN_CFG) 0x008
set reg(STATUS) 0x00c
set reg(EVENT) 0x010
set reg(MASK) 0x01c
set reg(ADDR_LO) 0x024
set reg(ADDR_HI) 0x028
set reg(RUN_FAILS) 0x038
set reg(CAP_INFO) 0x03c
set reg(CAP_EXP0) 0x040
set reg(CAP_READ0) 0x04c
set reg(MACRO_FAIL) 0x058
set reg(FAIL_CNT0) 0x100

set ctrl_start 0x1
set ctrl_release 0x4
set status_run_done [expr {1 << 4}]
set status_mem_ready [expr {1 << 7}]
set status_diag_pending [expr {1 << 11}]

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

proc give_up {reason} {
    global failed
    echo "FAIL $reason"
    incr failed
    finish
}

proc numbers {text} {
    set values {}
    foreach field $text {
        scan $field %x value
        lappend values $value
    }
    return $values
}

# SIB network, from TDO: status, access and diag, each SIB before its segment
set segment(status) {16}
set segment(access) {1 1 10 32}
set segment(diag) {16 32 32 9 32 32 9 12 2 4 5 1}
set sib_names {status access diag}

proc sib_reset {} {
    global sib
    set sib {0 0 0}
}

# Shift one DR scan through the SIB network of a TAP. next holds the SIB
# values to shift in and access the fields of an open access segment.
# Returns a dict of the captured SIBs and segments.
proc sib_scan {tap next {access {}}} {
    global sib segment sib_names
    set fields {}
    set layout {}
    foreach name $sib_names open $sib in $next {
        lappend fields 1 $in
        lappend layout sib_$name 1
        if {$open} {
            set widths $segment($name)
            set index 0
            foreach width $widths {
                set value 0
                if {$name eq "access" && $access ne {}} {
                    set value [lindex $access $index]
                }
                lappend fields $width $value
                incr index
            }
            lappend layout $name [llength $widths]
        }
    }

    set values [numbers [drscan $tap {*}$fields]]
    set sib $next

    set result [dict create]
    set position 0
    foreach {name count} $layout {
        set part [lrange $values $position [expr {$position + $count - 1}]]
        if {$count == 1} {
            set part [lindex $part 0]
        }
        dict set result $name $part
        incr position $count
    }
    return $result
}

# One register access through the access segment, polled until BUSY is low.
# Returns the captured access fields {busy acc_err addr data}.
proc bridge {tap write addr {data 0}} {
    global sib poll_limit
    sib_scan $tap $sib [list 1 $write [expr {$addr >> 2}] $data]
    for {set poll 0} {$poll < $poll_limit} {incr poll} {
        set access [dict get [sib_scan $tap $sib] access]
        if {[lindex $access 0] == 0} {
            return $access
        }
    }
    give_up [format "bridge access to 0x%03x still busy after %d scans" $addr $poll_limit]
}

proc reg_write {tap name data} {
    global reg
    set access [bridge $tap 1 $reg($name) $data]
    check "$tap write $name ACC_ERR" [lindex $access 1] 0
    check "$tap write $name address" [lindex $access 2] [expr {$reg($name) >> 2}]
}

proc reg_read {tap name want} {
    global reg
    set access [bridge $tap 0 $reg($name)]
    check "$tap read $name ACC_ERR" [lindex $access 1] 0
    check "$tap read $name" [lindex $access 3] $want
}

proc wait_status {tap mask} {
    global sib poll_limit
    set status 0
    for {set poll 0} {$poll < $poll_limit} {incr poll} {
        set status [dict get [sib_scan $tap $sib] status]
        if {($status & $mask) == $mask} {
            return $status
        }
    }
    give_up [format "%s status 0x%x lacks 0x%x after %d scans" $tap $status $mask $poll_limit]
}

# IDCODE of each controller
foreach tap {ctrl0.tap ctrl1.tap} {
    irscan $tap $ir(idcode)
    check "$tap IDCODE" [lindex [numbers [drscan $tap 32 0]] 0] $expected(idcode)
}

# controller 0 after its own POST, controller 1 in BYPASS
irscan ctrl0.tap $ir(ijtag)
sib_reset
check "ctrl0.tap SIBs after reset" [dict get [sib_scan ctrl0.tap {1 0 0}] sib_status] 0
check "ctrl0.tap status segment" [wait_status ctrl0.tap $status_mem_ready] $expected(ctrl0_status)

# controller 1, controller 0 in BYPASS
set tap ctrl1.tap
irscan $tap $ir(ijtag)
sib_reset
set captured [sib_scan $tap {1 1 0}]
foreach name $sib_names {
    check "$tap SIB $name after reset" [dict get $captured sib_$name] 0
}
check "$tap status segment at boot" [dict get [sib_scan $tap $sib] status] \
    $expected(ctrl1_status)

reg_read $tap ID $expected(id)
reg_read $tap STATUS $expected(status_waiting)
reg_write $tap CTRL $ctrl_release
reg_read $tap STATUS $expected(status_released)

# March C- over a short range of two macros
reg_write $tap RUN_CFG $run(run_cfg)
reg_write $tap MASK $run(mask)
reg_write $tap ADDR_LO $run(addr_lo)
reg_write $tap ADDR_HI $run(addr_hi)
reg_write $tap CTRL $ctrl_start
check "$tap status segment after the run" [wait_status $tap $status_run_done] \
    $expected(status_done)

reg_read $tap RUN_FAILS $expected(run_fails)
reg_read $tap CAP_INFO $expected(cap_info)
reg_read $tap CAP_EXP0 $expected(cap_exp0)
reg_read $tap CAP_READ0 $expected(cap_read0)
reg_read $tap MACRO_FAIL $expected(macro_fail)
reg_read $tap FAIL_CNT0 $expected(fail_cnt0)
reg_read $tap EVENT $expected(event)

# diagnostic snapshot: open SIB diag, request, then shift it out
sib_scan $tap {1 0 1}
sib_scan $tap {1 0 1}
runtest 16
for {set poll 0} {$poll < $poll_limit} {incr poll} {
    set captured [sib_scan $tap {1 0 1}]
    if {([dict get $captured status] & $status_diag_pending) == 0} {
        break
    }
}
if {$poll == $poll_limit} {
    give_up "$tap diagnostic snapshot still pending after $poll_limit scans"
}
set diag_names {RUN_FAILS READ0 READ1 READ2 EXP0 EXP1 EXP2 ROW OP ELEMENT MACRO VALID}
foreach name $diag_names got [dict get $captured diag] want $expected(diag) {
    check "$tap diag $name" $got $want
}

# TRST closes the SIBs and leaves the register file alone
adapter assert trst
adapter deassert trst
irscan $tap $ir(ijtag)
sib_reset
set captured [sib_scan $tap {0 1 0}]
foreach name $sib_names {
    check "$tap SIB $name after TRST" [dict get $captured sib_$name] 0
}
reg_read $tap RUN_FAILS $expected(run_fails)

finish
