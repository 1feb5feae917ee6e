# Elaboration check of the shipped build: yosys -c syn/elab.tcl (from the
# repository root; the Makefile's `elab` target runs it).
#
# Fails on: a parse/elaboration error, a missing module or a port mismatch
# against the ASAP7 macros' Liberty, a latch after proc, a combinational loop,
# an undriven used net, a net with more than one driver.
#
# Variables from the environment: FLOW_HOME (ORFS flow folder, default
# /opt/orfs/flow), SNF_FILELIST (default rtl/snf.f), SNF_TOP (default snf_top).

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} { return $::env($name) }
  return $default
}

set flow_home [env_or FLOW_HOME /opt/orfs/flow]
set filelist  [env_or SNF_FILELIST rtl/snf.f]
set top       [env_or SNF_TOP snf_top]
set rtlil     [env_or SNF_ELAB_RTLIL build/elab/elab.il]

# The ASAP7 RAM macros the wrappers instantiate under SYNTHESIS, as black boxes
# with the pins of the platform's Liberty (so a wrong pin name fails here).
set libdir $flow_home/platforms/asap7/lib/NLDM
foreach macro {fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64} {
  set lib $libdir/$macro.lib
  if {![file exists $lib]} { error "elab: $lib not found (set FLOW_HOME)" }
  yosys read_liberty -lib $lib
}

# read_slang defines SYNTHESIS, so the wrappers take their macro branches.
yosys read_slang -f $filelist --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten

# Lists the selection on stdout as "elab: ERROR: <what>: <object>" lines.
proc report_selection {what args} {
  set tmp [file join [file dirname $::rtlil] select.txt]
  yosys tee -q -o $tmp select -list {*}$args
  set fh [open $tmp r]
  set names [split [string trim [read $fh]] "\n"]
  close $fh
  foreach n $names { if {$n ne ""} { yosys log -stdout "elab: ERROR: $what: $n" } }
}

yosys log -stdout "elab: checking for latches"
file mkdir [file dirname $rtlil]
set latches {t:$dlatch t:$adlatch t:$sr t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_* t:$_SR_*}
report_selection latch {*}$latches
yosys select -assert-none {*}$latches

# An always_comb that does not assign on every path comes out of read_slang as
# a mux fed back on itself: a latch that shows up here as a loop.
yosys log -stdout "elab: checking for combinational loops (incl. latches from always_comb)"
yosys scc -select
report_selection "combinational loop (or always_comb latch) through" % w:* %i
yosys select -assert-none %
yosys select -clear

yosys log -stdout "elab: checking for loops, undriven and multiply driven nets"
yosys check -assert

# read_slang drives a variable (or the bits of one) that nothing assigns with
# a constant X through a $buf, which `check` cannot see as undriven: find
# those, and any wire tied to all-X, in the RTLIL.
yosys log -stdout "elab: checking for variables that nothing drives"
yosys write_rtlil $rtlil
set fh [open $rtlil r]
set text [read $fh]
close $fh
set undriven {}
foreach {- sig} [regexp -all -inline -line \
    {^\s*connect \\A \d+'x+\n\s*connect \\Y (.+)$} $text] {
  lappend undriven $sig
}
foreach {- sig} [regexp -all -inline -line {^  connect (\S+(?: \[[0-9:]+\])?) \d+'x+$} $text] {
  lappend undriven $sig
}
foreach sig $undriven { yosys log -stdout "elab: ERROR: undriven (never assigned): $sig" }
if {[llength $undriven] > 0} {
  error "elab: [llength $undriven] undriven signal(s)"
}

yosys stat
yosys log -stdout "elab: $top OK"
