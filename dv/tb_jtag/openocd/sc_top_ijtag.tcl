# Open SIB_EXT and SIB_INST6, write and read back the instrument on port 6

set IR_IJTAG 0x14

# Instrument 6 has a 33-bit TDR. It captures its update register XOR the
# number of updates it has taken times 0x9e3779b97f4a7c15, cut to 33 bits.
# Only the low 33 bits of that key matter, which keeps Jim's 64-bit integers
# from overflowing.
set TDR_MASK 0x1ffffffff
set CAPTURE_KEY 0x17f4a7c15
set WRITE_VALUE 0x1a5c3c96e

proc capture_pattern {updates} {
  global CAPTURE_KEY TDR_MASK
  return [expr {($updates * $CAPTURE_KEY) & $TDR_MASK}]
}

# Scan the 43-bit path with SIB_INST6 open: SIB_MBIST, SIB_EXT, SIB_INST7 and
# SIB_INST6 next to TDO, then the TDR from bit 0, then SIB_INST5 to SIB_INST0.
proc scan_inst6 {sibs value} {
  global tap
  set fields [drscan $tap 4 $sibs 32 [expr {$value & 0xffffffff}] 1 [expr {$value >> 32}] 6 0]
  return [list [hex [lindex $fields 0]] [join_fields [lrange $fields 1 2] {32 1}] [hex [lindex $fields 3]]]
}

irscan $tap $IR_IJTAG

# After the reset the path is the cells of SIB_MBIST and SIB_EXT, both closed
set captured [hex [drscan $tap 2 0x2]]
echo "ijtag: top-level SIBs captured $captured, opening SIB_EXT"
if {$captured != 0} { fail "top-level SIBs captured $captured after reset" }

# Ten bits from TDO: SIB_MBIST, SIB_EXT, SIB_INST7, ..., SIB_INST0; set SIB_EXT and SIB_INST6
set captured [hex [drscan $tap 10 0x00a]]
echo [format "ijtag: SIB states captured %03x, opening SIB_INST6" $captured]
if {$captured != 0x002} { fail [format "SIB states %03x with SIB_EXT open" $captured] }

# Write: the TDR has taken no update yet, so it captures zero
set result [scan_inst6 0xa $WRITE_VALUE]
echo [format "ijtag: write %09x, captured SIBs %x TDR %09x" $WRITE_VALUE [lindex $result 0] [lindex $result 1]]
if {[lindex $result 0] != 0xa || [lindex $result 1] != 0 || [lindex $result 2] != 0} {
  fail "first scan through INST6 captured $result"
}

# Read back twice, shifting the same value in, as a retargeter keeps a register
for {set updates 1} {$updates <= 2} {incr updates} {
  set result [scan_inst6 0xa $WRITE_VALUE]
  set expected [expr {$WRITE_VALUE ^ [capture_pattern $updates]}]
  echo [format "ijtag: read back %09x after %d updates, expected %09x" [lindex $result 1] $updates $expected]
  if {[lindex $result 0] != 0xa || [lindex $result 1] != $expected} {
    fail [format "read back %09x, expected %09x" [lindex $result 1] $expected]
  }
}

# Close SIB_INST6 and SIB_EXT in one scan; the path is two bits again
set result [scan_inst6 0x0 $WRITE_VALUE]
set expected [expr {$WRITE_VALUE ^ [capture_pattern 3]}]
if {[lindex $result 0] != 0xa || [lindex $result 1] != $expected} {
  fail [format "closing scan captured %09x, expected %09x" [lindex $result 1] $expected]
}
set captured [hex [drscan $tap 2 0]]
echo "ijtag: top-level SIBs captured $captured after closing"
if {$captured != 0} { fail "SIB_EXT open after closing" }
