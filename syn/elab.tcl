# Elaboration check of a synthesis build
yosys -import

# Pick the top, file list and include folders, the NPU by default
set top wf_npu_top
set list_file rtl/synth.f
set includes {rtl/include}
if {[info exists ::env(WF_ELAB_TOP)]} { set top $::env(WF_ELAB_TOP) }
if {[info exists ::env(WF_ELAB_LIST)]} { set list_file $::env(WF_ELAB_LIST) }
if {[info exists ::env(WF_ELAB_INC)]} { set includes $::env(WF_ELAB_INC) }

# Read the synthesis file list
set sources {}
set list [open $list_file r]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "+*" $line]} {
    lappend sources $line
  }
}
close $list

set include_args {}
foreach dir $includes { lappend include_args -I $dir }

read_slang -DWF_ASIC {*}$include_args syn/ihp_blackbox.v {*}$sources --top $top
hierarchy -check -top $top
yosys proc

# Fail on initial values, which synthesis would drop
select -assert-none a:init

# Fail on latches; the clock gate is a library cell
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}

# Fail on combinational loops, undriven and multiply driven nets
opt_clean
check -assert
