yosys -import

set handle [open rtl/sgn.f]
set sources [split [string trim [read $handle]] "\n"]
close $handle
set build [expr {[info exists ::env(BUILD)] ? $::env(BUILD) : "build"}]

# FRONT END
# read_slang defines SYNTHESIS, so the RAM wrappers map onto the ASAP7 macros. Their pins follow the
# platform's Liberty views and are declared here as black boxes. The hierarchy is kept, so that the
# units and partitions can be cut apart, and flattened for the checks of the whole.
read_verilog -lib syn/asap7_bb.v
read_slang --keep-hierarchy --top sgn_top {*}$sources

hierarchy -check -top sgn_top
yosys proc

# UNDRIVEN NETS
# read_slang ties a variable that nothing drives to x through a buffer, which check cannot see, so such
# buffers are looked for before opt_clean folds them away.
tee -q -o $build/elab_buffers.il dump t:\$buf
set handle [open $build/elab_buffers.il]
set undriven 0
set cell ""
foreach line [split [read $handle] "\n"] {
  if {[regexp {^\s*cell \S+ (\S+)} $line -> name]} {
    set cell $name
  } elseif {[regexp {^\s*connect \\A .*'[01xz]*x} $line]} {
    log "undriven net behind buffer $cell: [string trim $line]"
    incr undriven
  }
}
close $handle
if {$undriven > 0} {
  error "elab: $undriven undriven nets"
}

opt_clean
design -save elab

# DRIVERS, LOOPS AND LATCHES
# check -assert fails on multiple drivers and combinational loops. No latch is intended anywhere.
flatten
check -assert
select -assert-none {*/t:$dlatch} {*/t:$adlatch} {*/t:$dlatchsr}

# PATHS ACROSS CUTS
source syn/cuts.tcl
