# Places krl_intake's table register files in columns inside the core, pin edges facing the cells

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Macros in table order, then column order
set tables {base qdir f aniso info}
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    if {![regexp {u_([a-z]+)_table.*gen_col\\?\[(\d+)\\?\]} [$inst getName] -> table column]
        || [lsearch -exact $tables $table] < 0} {
      error "intake_macros: unexpected macro [$inst getName]"
    }
    lappend macros [list [expr {[lsearch -exact $tables $table] * 100 + $column}] $inst]
  }
}
set macros [lsort -integer -index 0 $macros]
set count [llength $macros]
set master [[lindex $macros 0 1] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]

# Columns
# The automatic placer puts the macros against the die edges, some with their
# pins facing the edge or another macro. We keep every die edge free for the
# 2,650 ports and stand the columns evenly over the core width, at a sixth, a
# half and five sixths of it for three columns. The pins are on the left edge
# of a macro, so columns left of the middle keep R0 and those right of it are
# mirrored, which turns the outer columns' pins to the nearer die edge. The
# buffers between a port and a macro pin then sit in open rows, and no wire
# has to cross a macro. We take a fourth column only when the core is too
# short for the macros in three, as it is for the 13 of the default build.
set site 0.054
set core_width [expr {$core_right - $core_left}]
set core_height [expr {$core_top - $core_bottom}]
set columns 3
while {1} {
  set per_column [expr {($count + $columns - 1) / $columns}]
  set gap [expr {($core_height - $per_column * $height) / ($per_column + 1)}]
  if {$gap >= 2 * $halo_y || $per_column == 1} {
    break
  }
  incr columns
}
if {$core_width / $columns < $width + 2 * $halo_x} {
  error "intake_macros: the core is too narrow for $columns columns"
}

set column_x {}
set column_orient {}
for {set column 0} {$column < $columns} {incr column} {
  set fraction [expr {(2.0 * $column + 1) / (2 * $columns)}]
  set x [expr {$fraction * $core_width - $width / 2.0}]
  lappend column_x [expr {$core_left + round($x / $site) * $site}]
  lappend column_orient [expr {$fraction > 0.5 ? "MY" : "R0"}]
}

# Rows spread evenly over the core height
# Origins sit on multiples of 2.16 um, which puts every pin on an M4 track and
# the macro edges on standard cell row boundaries.
set grid 2.16
if {$gap < 2 * $halo_y} {
  error "intake_macros: the core is too short for $per_column macros per column"
}

set index 0
foreach entry $macros {
  set inst [lindex $entry 1]
  set column [expr {$index / $per_column}]
  set row [expr {$index % $per_column}]
  set y [expr {$core_bottom + $gap + $row * ($height + $gap)}]
  set y [expr {round($y / $grid) * $grid}]
  place_macro -macro_name [$inst getName] -location [list [lindex $column_x $column] $y] \
    -orientation [lindex $column_orient $column]
  incr index
}
