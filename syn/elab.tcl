# ELAB_TOP, ELAB_FILELIST and ELAB_OUT come from the Makefile
set top $::env(ELAB_TOP)
set filelist $::env(ELAB_FILELIST)
set outdir $::env(ELAB_OUT)
set mem_max_bits 4096
set ram_wrappers {gec_ram_sp gec_ram_1r1w}

yosys read_slang --keep-hierarchy --top $top -f $filelist
yosys hierarchy -top $top
yosys proc
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# modules that hold cells of one type
proc modules_with {type outdir} {
  yosys tee -q -o $outdir/cells.txt select -list t:$type
  set fh [open $outdir/cells.txt]
  set names [split [read -nonewline $fh] "\n"]
  close $fh
  return [lsort -unique [lmap name $names {file dirname $name}]]
}

# inferred memories
yosys memory_collect
set errors 0
foreach module [modules_with \$mem_v2 $outdir] {
  yosys tee -q -o $outdir/memories.il dump $module/t:\$mem_v2
  set fh [open $outdir/memories.il]
  set name [lindex [split $module {$}] 0]
  while {[gets $fh line] >= 0} {
    if {[regexp {^\s+cell } $line]} {
      set width 0
      set size 0
    }
    regexp {^\s+parameter \\WIDTH (\d+)} $line -> width
    regexp {^\s+parameter \\SIZE (\d+)} $line -> size
    if {[regexp {^\s+end$} $line]} {
      set bits [expr {$width * $size}]
      if {$bits > $mem_max_bits && [lsearch -exact $ram_wrappers $name] < 0} {
        puts "ERROR: inferred memory of $bits bits in $module, outside the RAM wrappers"
        incr errors
      }
    }
  }
  close $fh
}
if {$errors > 0} {
  error "$errors inferred memories over $mem_max_bits bits"
}

# read_slang ties a variable that is never assigned to x through a buffer
foreach module [modules_with \$buf $outdir] {
  yosys tee -q -o $outdir/buffers.il dump $module/t:\$buf
  set fh [open $outdir/buffers.il]
  set undriven 0
  while {[gets $fh line] >= 0} {
    if {[regexp {^\s+connect \\Y (.*)} $line -> net] && $undriven} {
      puts "ERROR: undriven net $net in $module"
      incr errors
    }
    set undriven [regexp {^\s+connect \\A .*'x} $line]
  }
  close $fh
}
if {$errors > 0} {
  error "$errors undriven nets"
}

# loops and drivers across unit boundaries
yosys flatten
yosys check -assert
