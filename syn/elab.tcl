# Elaborate the whole standalone block and fail on latches, loops and bad drivers
yosys -import
set root [pwd]
set files {}
foreach line [split [read [open rtl/ashl_bdt_top.f]] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} { continue }
  lappend files $line
}
read_slang --top ashl_bdt_top {*}$files dv/macros/fakeram7_128x64.sv dv/macros/fakeram_256x64.sv
hierarchy -check -top ashl_bdt_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
check -assert -noinit
log "elab: no latch, loop, undriven or multiply driven net"
