# Elaborate the whole standalone block and fail on latches, loops and bad drivers
set files {}
set list [open rtl/ashl_bdt_top.f]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} { continue }
  lappend files $line
}
close $list
yosys read_slang --top ashl_bdt_top {*}$files dv/macros/fakeram7_128x64.sv dv/macros/fakeram_256x64.sv
yosys hierarchy -check -top ashl_bdt_top
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr}
yosys check -assert -noinit
yosys log "elab: no latch, loop, undriven or multiply driven net"
