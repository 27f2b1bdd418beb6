# Scan IDCODE, VERSION, STATUS and the instrument network through the TAP

set tap sc_top.tap
set IR_IDCODE 0x02
set IR_CONFIG 0x11
set IR_STATUS 0x13
set IDCODE_VALUE 0x1a5cc54b
set VERSION_ADDRESS 0x3f
set VERSION_VALUE 0x00010000
set POLL_LIMIT 16

proc fail {message} {
  echo "check FAILED: $message"
  shutdown error
  exit 1
}

proc hex {word} {
  return [expr "0x$word"]
}

# Turn the hex words of a drscan into one integer, first field lowest
proc join_fields {words widths} {
  set value 0
  set shift 0
  foreach word $words width $widths {
    set value [expr {$value | ([hex $word] << $shift)}]
    incr shift $width
  }
  return $value
}

init
echo "check: chain examined"

# IDCODE under its instruction, after a BYPASS scan
irscan $tap 0xff
set bypass [hex [drscan $tap 8 0x5a]]
echo [format "check: BYPASS returned %02x for 5a" $bypass]
if {$bypass != 0xb4} { fail [format "BYPASS returned %02x" $bypass] }
irscan $tap $IR_IDCODE
set idcode [hex [drscan $tap 32 0]]
echo [format "check: IDCODE %08x" $idcode]
if {$idcode != $IDCODE_VALUE} { fail [format "IDCODE %08x" $idcode] }

# Read VERSION: a read access, then polls with bit 39 set until done
irscan $tap $IR_CONFIG
drscan $tap 32 0 8 $VERSION_ADDRESS
set done 0
for {set poll 0} {$poll < $POLL_LIMIT} {incr poll} {
  runtest 8
  set result [join_fields [drscan $tap 32 0 8 0x80] {32 8}]
  if {($result >> 32) & 1} {
    set done 1
    break
  }
}
if {!$done} { fail "VERSION read never completed" }
set data [expr {$result & 0xffffffff}]
set error [expr {($result >> 33) & 1}]
set ready [expr {($result >> 34) & 1}]
echo [format "check: VERSION %08x error %d ready %d after %d polls" $data $error $ready [expr {$poll + 1}]]
if {$error || !$ready} { fail "VERSION read error $error ready $ready" }
if {$data != $VERSION_VALUE} { fail [format "VERSION %08x" $data] }

# STATUS twice: core ready, not owned, sequence number moving
irscan $tap $IR_STATUS
set widths {32 32 32 32 32 32}
set first [join_fields [drscan $tap 32 0 32 0 32 0 32 0 32 0 32 0] $widths]
runtest 40
set second [join_fields [drscan $tap 32 0 32 0 32 0 32 0 32 0 32 0] $widths]
set ready [expr {$second & 1}]
set owned [expr {($second >> 1) & 1}]
set seq_first [expr {($first >> 112) & 0xffff}]
set seq_second [expr {($second >> 112) & 0xffff}]
echo "check: STATUS ready $ready owned $owned sequence $seq_first then $seq_second"
if {!$ready || $owned} { fail "STATUS ready $ready owned $owned" }
if {$seq_first == $seq_second} { fail "STATUS sequence number did not advance" }

# Instrument network
source [file join [file dirname [info script]] sc_top_ijtag.tcl]

echo "check: all passed"
shutdown
