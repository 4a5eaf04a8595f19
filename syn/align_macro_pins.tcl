set block [ord::get_db_block]
set core [$block getCoreArea]
set nm [expr {[$block getDbUnitsPerMicron] / 1000}]

# TRACK ORIGINS
proc first_track { block layer } {
  set grid [$block findTrackGrid [[ord::get_db_tech] findLayer $layer]]
  return [lindex [$grid getGridX] 0]
}
set m3 [first_track $block M3]
set m5 [first_track $block M5]

# TARGET
# The pins of fakeregfile_128x64 lie 24 nm from the macro's wide M4 supply
# straps. Where a vertical track passes near the middle of the pins, the router
# leaves spacing violations at the straps that it does not clear. Each macro is
# moved by less than 0.15 um so that its pin centres lie 12 nm beside an M5
# track and 15 nm beside an M3 track, where they route clean.
set period [expr {144 * $nm}]
set target -1
for {set x 0} {$x < $period} {incr x $nm} {
  if {($x - $m5 - 12 * $nm) % (48 * $nm) == 0 && ($x - $m3 - 15 * $nm) % (36 * $nm) == 0} {
    set target $x
    break
  }
}
if {$target < 0} {
  error "no pin position fits the M3 and M5 tracks"
}

# MOVE MACROS
set moved 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeregfile_128x64"} {
    continue
  }
  set box [$inst getBBox]
  if {[$inst getOrient] in {R0 MX}} {
    set pin [expr {[$box xMin] + 12 * $nm}]
  } else {
    set pin [expr {[$box xMax] - 12 * $nm}]
  }
  set shift [expr {($target - $pin) % $period}]
  if {[$box xMax] + $shift > [$core xMax]} {
    set shift [expr {$shift - $period}]
  }
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  incr moved
}
puts "Aligned the pins of $moved fakeregfile_128x64 macros to the M3 and M5 tracks."
