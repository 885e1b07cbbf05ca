# The adapter, run(...) and expected(...) are set by the runner before this script.

transport select jtag
reset_config trst_only

jtag newtap lbist tap -irlen 4 -ircapture 0x5 -irmask 0xf -expected-id $expected(idcode)

init

set tap lbist.tap
set ir(idcode) 0x1
set ir(ijtag) 0x6
set ir(bypass) 0xf
set poll_limit 64
set passed 0
set failed 0

# register offsets
set reg(ID) 0x000
set reg(CTRL) 0x004
set reg(RUN_CFG) 0x008
set reg(STATUS) 0x00c
set reg(EVENT) 0x010
set reg(RUN_STATUS) 0x018
set reg(RUN_SIG0) 0x01c
set reg(RUN_SIG1) 0x020
set reg(ERR) 0x024
set reg(DUMP_INFO) 0x060
set reg(DUMP0) 0x064
set reg(DUMP1) 0x068
set reg(DUMP_POP) 0x06c
for {set word 0} {$word < 6} {incr word} {
    set reg(ENTRY$word) [expr {0x040 + 4 * $word}]
}
set reg(SEG_STATUS) [expr {0x080 + 16 * $run(seg)}]
set reg(SEG_SIG0) [expr {0x084 + 16 * $run(seg)}]

set ctrl_start 0x1
set status_target_ready [expr {1 << 1}]
set status_run_done [expr {1 << 4}]
set status_logic_ready [expr {1 << 7}]
set status_snap_valid [expr {1 << 13}]
set dump_valid [expr {1 << 31}]

# TEST_SEG is left out because the register does not define it between tests
set status_known 0x8ff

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

# SIB network, from TDO: status and access, each SIB before its segment
set segment(status) {16}
set segment(access) {1 1 10 32}
set sib_names {status access}

proc sib_reset {} {
    global sib
    set sib {0 0}
}

# Shift one DR scan through the SIB network. next holds the SIB values to
# shift in and access the fields of an open access segment. Returns a dict of
# the captured SIBs and segments.
proc sib_scan {next {access {}}} {
    global tap sib segment sib_names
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
proc bridge {write addr {data 0}} {
    global sib poll_limit
    sib_scan $sib [list 1 $write [expr {$addr >> 2}] $data]
    for {set poll 0} {$poll < $poll_limit} {incr poll} {
        set access [dict get [sib_scan $sib] access]
        if {[lindex $access 0] == 0} {
            return $access
        }
    }
    give_up [format "bridge access to 0x%03x still busy after %d scans" $addr $poll_limit]
}

proc reg_write {name data {refused 0}} {
    global reg
    set access [bridge 1 $reg($name) $data]
    check "write $name ACC_ERR" [lindex $access 1] $refused
    check "write $name address" [lindex $access 2] [expr {$reg($name) >> 2}]
}

proc reg_read {name want} {
    global reg
    set access [bridge 0 $reg($name)]
    check "read $name ACC_ERR" [lindex $access 1] 0
    check "read $name" [lindex $access 3] $want
}

proc reg_read_masked {name mask want} {
    global reg
    set access [bridge 0 $reg($name)]
    check "read $name ACC_ERR" [lindex $access 1] 0
    check "read $name" [expr {[lindex $access 3] & $mask}] $want
}

proc reg_value {name} {
    global reg
    set access [bridge 0 $reg($name)]
    if {[lindex $access 1] != 0} {
        give_up "read of $name refused"
    }
    return [lindex $access 3]
}

proc wait_status {mask} {
    global sib poll_limit
    set status 0
    for {set poll 0} {$poll < $poll_limit} {incr poll} {
        set status [dict get [sib_scan $sib] status]
        if {($status & $mask) == $mask} {
            return $status
        }
    }
    give_up [format "status 0x%x lacks 0x%x after %d scans" $status $mask $poll_limit]
}

proc write_entry {words} {
    set word 0
    foreach value $words {
        reg_write ENTRY$word $value
        incr word
    }
}

# identification, bypass and the SIBs after reset
irscan $tap $ir(idcode)
check "IDCODE" [lindex [numbers [drscan $tap 32 0]] 0] $expected(idcode)
irscan $tap $ir(bypass)
check "BYPASS" [lindex [numbers [drscan $tap 8 0xa5]] 0] 0x4a
irscan $tap $ir(ijtag)
sib_reset
set captured [sib_scan {1 1}]
foreach name $sib_names {
    check "SIB $name after reset" [dict get $captured sib_$name] 0
}
check "status segment at boot" \
    [wait_status [expr {$status_target_ready | $status_logic_ready | $status_snap_valid}]] \
    $expected(status_boot)

reg_read ID $expected(id)
reg_write ID 0 1
check "EVENT after a refused write" [expr {[reg_value EVENT] & 0x40}] 0x40
reg_write EVENT 0xff

# software run from the entry registers
write_entry $run(entry)
reg_write RUN_CFG $run(run_cfg)
reg_write CTRL $ctrl_start
check "status segment after the run" [wait_status $status_run_done] $expected(status_run)
reg_read RUN_STATUS $expected(run_status)
reg_read RUN_SIG0 $expected(run_sig0)
reg_read RUN_SIG1 0
reg_read SEG_STATUS $expected(seg_status)
reg_read SEG_SIG0 $expected(run_sig0)
check "EVENT after the run" [expr {[reg_value EVENT] & 0x47}] 0x1
reg_write EVENT 0xff

# A dump run whose expected signature is wrong, so that it ends as FAIL. The
# FIFO is shorter than the chain, so the unload holds until slices are popped.
write_entry $run(dump_entry)
reg_write CTRL $ctrl_start
set slice 0
foreach {index low high count} $expected(dump) {
    set info 0
    for {set poll 0} {$poll < $poll_limit} {incr poll} {
        set info [reg_value DUMP_INFO]
        if {($info & $dump_valid) != 0 && (($info >> 16) & 0x7) == $count} {
            break
        }
    }
    check "dump slice $slice DUMP_INFO" $info [expr {$dump_valid | $count << 16 | $index}]
    reg_read DUMP0 $low
    reg_read DUMP1 $high
    reg_write DUMP_POP 1
    incr slice
}
check "status segment after the dump run" [wait_status $status_run_done] \
    $expected(status_dump)
check "DUMP_INFO when empty" [expr {[reg_value DUMP_INFO] & 0x80070000}] 0
reg_read RUN_STATUS $expected(dump_status)
reg_read RUN_SIG0 $expected(dump_sig0)
reg_read SEG_STATUS $expected(dump_seg_status)
reg_write DUMP_POP 1
reg_read_masked STATUS $status_known $expected(status_err)
reg_write ERR 0x3
reg_read_masked STATUS $status_known $expected(status_clear)

# TRST closes the SIBs and leaves the register file alone
adapter assert trst
adapter deassert trst
irscan $tap $ir(ijtag)
sib_reset
set captured [sib_scan {0 1}]
foreach name $sib_names {
    check "SIB $name after TRST" [dict get $captured sib_$name] 0
}
reg_read RUN_SIG0 $expected(dump_sig0)

finish
