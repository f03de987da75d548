# Block placement of the depthwise engine

# Place the line buffer in the middle and its 32 lanes around it, eight to an edge in rising order
# of x or y, each centred on the stretch of edge that syn/dw_line_pins.tcl gives its read bytes. The
# fetch goes at the lower left corner, where the line buffer takes its writes. The macro placer
# put the lanes in a cluster above the line buffer, and the read path ran round it.
#
# Spread the lanes over the whole edge and keep 40 um between them and the line buffer. With the
# lanes 1 um apart and 10 um off the line buffer, the unit's cells crowded into that ring, and
# global routing began with 1.5 million tracks of overflow. Between the line buffer's write pins
# and the first lane on the left, 2,771 nets had to pass over about 1,800 tracks at 16 um, and
# 3,378 nets over 3,054 tracks at 30 um.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set middle_x [expr {([$core xMin] + [$core xMax]) / 2.0 / $dbu}]
set middle_y [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu}]
set gap 40.0
set corner_gap 6.0

# Find the blocks by their masters
set lanes {}
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {[regexp {^chw_dw_lane_lane([0-9]+)_} $master -> lane]} {
    dict set lanes $lane $inst
  } elseif {[string match chw_dw_line* $master]} {
    set line $inst
  } elseif {[string match chw_dw_fetch* $master]} {
    set fetch $inst
  }
}
if {![info exists line] || ![info exists fetch] || [dict size $lanes] != 32} {
  error "dw_place: the line buffer, the fetch or some of the 32 lanes are missing"
}

proc block_size {inst} {
  set master [$inst getMaster]
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $dbu}] [expr {double([$master getHeight]) / $dbu}]]
}

proc put {inst x y} {
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  $inst setPlacementStatus FIRM
}

# Line buffer in the middle
lassign [block_size $line] line_w line_h
set line_x [expr {$middle_x - $line_w / 2.0}]
set line_y [expr {$middle_y - $line_h / 2.0}]
put $line $line_x $line_y

# Lanes on a pitch of an eighth of the line buffer's edge, or of the widest lane where that is wider
set widest 0.0
dict for {lane inst} $lanes {
  set widest [expr {max($widest, [lindex [block_size $inst] 0])}]
}
set pitch [expr {max($widest + 1.0, $line_w / 8.0)}]
dict for {lane inst} $lanes {
  lassign [block_size $inst] width height
  set place [expr {$lane % 8}]
  set along_x [expr {$middle_x - 4.0 * $pitch + $place * $pitch + ($pitch - $width) / 2.0}]
  set along_y [expr {$middle_y - 4.0 * $pitch + $place * $pitch + ($pitch - $height) / 2.0}]
  switch [expr {$lane / 8}] {
    0 { put $inst $along_x [expr {$line_y + $line_h + $gap}] }
    1 { put $inst [expr {$line_x + $line_w + $gap}] $along_y }
    2 { put $inst $along_x [expr {$line_y - $gap - $height}] }
    3 { put $inst [expr {$line_x - $gap - $width}] $along_y }
  }
}

# Fetch in the lower left corner of the ring, clear of the channels between the lanes and the line
# buffer. Outside the ring it sat 17 um from the die's edge, and 1,098 nets to the ports had to
# pass under it over 743 tracks.
lassign [block_size $fetch] fetch_w fetch_h
put $fetch [expr {$line_x - $gap - $corner_gap - $fetch_w}] [expr {$line_y - $gap - $corner_gap - $fetch_h}]
