# =============================================================================
# synth.tcl : Yosys synthesis of one unit for ASAP7
# =============================================================================

yosys -import

set top      $::env(NT_TOP)
set filelist $::env(NT_FILELIST)
set params   $::env(NT_PARAMS)
set out      $::env(NT_OUT)
set liberty  $::env(NT_LIBERTY)
set period   $::env(NT_PERIOD_PS)

# -----------------------------------------------------------------------------
# Read and elaborate
# -----------------------------------------------------------------------------
eval read_slang -F $filelist --top $top $params
hierarchy -top $top

# -----------------------------------------------------------------------------
# Generic synthesis and mapping
# -----------------------------------------------------------------------------
synth -top $top -flatten
foreach lib [split $liberty " "] {
  read_liberty -lib $lib
}
eval dfflibmap [join [lmap lib [split $liberty " "] {list -liberty $lib}] " "]
eval abc -D $period [join [lmap lib [split $liberty " "] {list -liberty $lib}] " "] \
  -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*
opt_clean -purge
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

tee -o $out/stat.txt stat {*}[join [lmap lib [split $liberty " "] {list -liberty $lib}] " "]
write_verilog -noattr $out/netlist.v
