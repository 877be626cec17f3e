# =============================================================================
# stitch.tcl
# Flat netlist from a shell and its part netlists
# =============================================================================

yosys -import

set top    $::env(SLEC_TOP)
set output $::env(SLEC_NETLIST)

foreach lib $::env(SLEC_LIBS) {
  read_liberty -lib $lib
}

# -----------------------------------------------------------------------------
# Shell
# -----------------------------------------------------------------------------
# The flow writes the black-box parts with the parameters of their RTL
# instances, which the part netlists no longer have. They are removed from the
# text before it is read.
set in   [open $::env(SLEC_SHELL) r]
set text [read $in]
close $in
set count [regsub -all {\s#\(\n(?:\s+\.\w+\([^()\n]*\),?\n)+\s*\)} $text {} text]
puts "Removed $count parameter lists from the shell"

set shell "$output.shell.v"
set out [open $shell w]
puts -nonewline $out $text
close $out
read_verilog $shell
file delete $shell

# -----------------------------------------------------------------------------
# Parts
# -----------------------------------------------------------------------------
foreach netlist $::env(SLEC_PART_NETLISTS) {
  read_verilog $netlist
}
hierarchy -check -top $top

# -----------------------------------------------------------------------------
# Flat netlist
# -----------------------------------------------------------------------------
# Steps after the flow's own mapping, so that the netlist has the form the
# flow writes. No logic is optimized across the part boundaries.
flatten
splitnets
opt_clean -purge
hilomap -singleton -hicell {*}$::env(TIEHI_CELL_AND_PORT) \
  -locell {*}$::env(TIELO_CELL_AND_PORT)
insbuf -buf {*}$::env(MIN_BUF_CELL_AND_PORTS)

set lib_args {}
foreach lib $::env(SLEC_LIBS) {
  lappend lib_args -liberty $lib
}
tee -o $::env(SLEC_STAT) stat {*}$lib_args
check -assert -mapped

write_verilog -noattr -nohex -nodec $output
