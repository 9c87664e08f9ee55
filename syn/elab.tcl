# Elaboration check of the synthesis build
yosys -import

# Read the synthesis file list
set sources {}
set list [open rtl/synth.f r]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "+*" $line]} {
    lappend sources $line
  }
}
close $list

read_slang -DWF_ASIC -I rtl/include syn/ihp_blackbox.v {*}$sources --top wf_npu_top
hierarchy -check -top wf_npu_top
yosys proc

# Fail on initial values, which synthesis would drop
select -assert-none a:init

# Fail on latches; the clock gate is a library cell
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}

# Fail on combinational loops, undriven and multiply driven nets
opt_clean
check -assert
