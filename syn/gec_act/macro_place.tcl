# counter bank 0 on the left, bank 1 on the right, action table in the middle
# Every macro has its pins on one side, which faces the core, so that the
# clock buffers of the macros are placed on rows next to their clock pins.
set column_y {22 64 106 148}
set bank_x {28 163.64}
set bank_orient {MY R0}
set table_x {72 122}
set table_y 79

set banks {{} {}}
set tables {}
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} \
    [[ord::get_db_block] getInsts]] {
  set master [[$inst getMaster] getName]
  if { [regexp {^fakeregfile} $master] } {
    if { ![regexp {g_bank\\?\[([01])} [$inst getName] -> bank] } {
      error "macro [$inst getName] belongs to no counter bank"
    }
    lset banks $bank [concat [lindex $banks $bank] [list $inst]]
  } elseif { [regexp {^fakeram} $master] } {
    lappend tables $inst
  }
}

foreach bank {0 1} {
  set insts [lindex $banks $bank]
  if { [llength $insts] != [llength $column_y] } {
    error "counter bank $bank has [llength $insts] macros, expected [llength $column_y]"
  }
  foreach inst $insts y $column_y {
    place_macro -macro_name [$inst getName] -location [list [lindex $bank_x $bank] $y] \
      -orientation [lindex $bank_orient $bank]
  }
}

if { [llength $tables] != [llength $table_x] } {
  error "action table has [llength $tables] macros, expected [llength $table_x]"
}
foreach inst $tables x $table_x {
  place_macro -macro_name [$inst getName] -location [list $x $table_y] -orientation R0
}
