# Elaborate every top and fail on latches, loops and bad drivers
proc read_list {path} {
  set files {}
  set list [open $path]
  foreach line [split [read $list] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} { continue }
    if {[string match "-f *" $line]} {
      set files [concat $files [read_list [string trim [string range $line 3 end]]]]
    } else {
      lappend files $line
    }
  }
  close $list
  return $files
}

set macros {dv/macros/fakeram7_128x64.sv dv/macros/fakeram_256x64.sv dv/macros/fakeram7_64x256.sv}
foreach {top list} {ashl_bdt_top rtl/ashl_bdt_top.f ashl_bdt_cascade_top rtl/ashl_bdt_cascade_top.f ashl_trk_top rtl/ashl_trk_top.f} {
  yosys design -reset
  yosys read_slang --top $top {*}[read_list $list] {*}$macros
  yosys hierarchy -check -top $top
  yosys proc
  yosys flatten
  yosys opt_clean
  yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr}
  yosys check -assert -noinit
  yosys log "elab: $top: no latch, loop, undriven or multiply driven net"
}
