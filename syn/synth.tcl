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
set boxes    [expr {[info exists ::env(NT_BLACKBOX)] ? $::env(NT_BLACKBOX) : ""}]
set part     [expr {[info exists ::env(NT_PART)] ? $::env(NT_PART) : ""}]

# -----------------------------------------------------------------------------
# Read and elaborate
# -----------------------------------------------------------------------------
# Units named in NT_BLACKBOX stay instances without content, so that the
# top level's own logic can be timed at full size on its own.
set box_args [join [lmap unit $boxes {list --blackboxed-module $unit}] " "]
set keep_args [expr {$part ne "" ? "--keep-hierarchy" : ""}]
# The per-symbol loops of the 320-symbol word pass the default unroll limit
# of the slang frontend
eval read_slang -F $filelist --top $top $params $box_args $keep_args --unroll-limit=100000
hierarchy -top $top

# -----------------------------------------------------------------------------
# Fan-out cone of one input
# -----------------------------------------------------------------------------
# With NT_CONE set to an input, only the logic from that input to the flops
# it reaches is kept, so a unit too large to synthesize whole at full size
# can still have that input timed at full size. The other inputs of the cone
# become ports without a driver in the linked design, the flop outputs become
# ports so that the flops are kept, and the outputs outside the cone are left
# without a driver.
set cone [expr {[info exists ::env(NT_CONE)] ? $::env(NT_CONE) : ""}]
if {$cone ne ""} {
  yosys proc
  flatten
  opt_clean

  # The memory pass maps memories to flops and moves a flop that drives a
  # read address behind the read. It runs on the whole unit before the cut
  # when the input reaches a memory or ROM port or one of its flops drives
  # one. Otherwise every memory lies outside the cone and is cut unmapped,
  # because the port merging on the delay arrays of a wide unit takes more
  # time and memory than the rest of the run.
  select -set cone w:$cone %coe*
  select -set flops @cone %co1 t:\$*dff* %i
  select -set ports @cone %co1 t:\$mem* t:\$bmux %u %i @flops %co2 t:\$memrd* t:\$bmux %u %i %u
  if {[lindex [yosys tee -q -s result.string select -count @ports] 0] > 0} {
    memory
  }
  dffunmap

  # Cut at the flops that the input reaches
  select -set cone w:$cone %coe*
  select -set ends @cone %co1 t:\$dff t:\$mem* %u %i
  select -set state @ends %co1 w:* %i
  delete c:* @cone @ends %u %d
  setundef -undriven -expose w:* o:* %d
  setattr -set keep 1 @state
  expose @state
  opt_clean
  tee -o $out/cone.txt stat
}

# -----------------------------------------------------------------------------
# One module of a split unit
# -----------------------------------------------------------------------------
# A unit too large for one run is split at its module boundaries. Every run
# elaborates the whole unit, names each module after its instance path, keeps
# one module and leaves its submodules as boxes. With NT_PART set to "list"
# the run only writes the module names.
if {$part ne ""} {
  set modules [lrange [yosys tee -q -s result.string ls] 2 end]
  foreach module $modules {
    if {[regexp {^[^$]+\$(.*)$} $module -> path]} {
      set name [regsub -all {[^A-Za-z0-9_]+} $path _]
      yosys rename $module $name
      chtype -map $module $name
    }
  }
  if {$part eq "list"} {
    set file [open $out/parts.txt w]
    puts $file [join [lrange [yosys tee -q -s result.string ls] 2 end] "\n"]
    close $file
    exit
  }
  hierarchy -top $part
  set children [lsearch -all -inline -not [lrange [yosys tee -q -s result.string ls] 2 end] $part]
  if {$children ne ""} {
    blackbox {*}$children
  }
  set top $part
}

# -----------------------------------------------------------------------------
# Generic synthesis and mapping
# -----------------------------------------------------------------------------
# The generic gate mapping of synth is skipped, because the mapping to the
# library below does that work again, and it costs most at full size.
synth -top $top -flatten -noabc
foreach lib [split $liberty " "] {
  read_liberty -lib $lib
}
eval dfflibmap [join [lmap lib [split $liberty " "] {list -liberty $lib}] " "]

# Mapping as in the stock ABC script for a delay target, with buffering of
# every net past 16 loads, flop outputs and ports included. Placement buffers
# these nets too, and without it a valid bit that fans out to hundreds of
# flops is timed as one gate driving them all.
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 2.0"
close $constr
# NT_FRAIG_CONFLICTS bounds the SAT sweep per node, because unbounded it takes
# about 11 minutes on nt_rxfe_sigdet alone at 64 symbols. A node left
# undecided is kept and not merged.
set fraig "&fraig -x"
if {[info exists ::env(NT_FRAIG_CONFLICTS)] && $::env(NT_FRAIG_CONFLICTS) ne ""} {
  append fraig " -C $::env(NT_FRAIG_CONFLICTS)"
}
set script [join [list strash "&get -n" $fraig &put scorr dc2 dretime strash \
  "&get -n" "&dch -f" "&nf -D $period" &put "buffer -p -N 16" "upsize -D $period" \
  "dnsize -D $period" "stime -p"] ";"]
eval abc -D $period -constr $out/abc.constr \
  -script [list "+[string map {" " ,} $script]"] \
  [join [lmap lib [split $liberty " "] {list -liberty $lib}] " "] \
  -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*
opt_clean -purge
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

tee -o $out/stat.txt stat {*}[join [lmap lib [split $liberty " "] {list -liberty $lib}] " "]
write_verilog -noattr $out/netlist.v

# OpenSTA reads no parameters on an instance, so they are dropped from the
# instances of the boxed units
if {$boxes ne ""} {
  set file [open $out/netlist.v]
  set lines [split [read $file] "\n"]
  close $file
  set kept {}
  set type ""
  foreach line $lines {
    if {[regexp {^(\s+)(\S+) #\($} $line -> indent name]} {
      set type $indent$name
    } elseif {$type eq ""} {
      lappend kept $line
    } elseif {[regexp {^\s+\) (\S+ \($)} $line -> instance]} {
      lappend kept "$type $instance"
      set type ""
    }
  }
  set file [open $out/netlist.v w]
  puts -nonewline $file [join $kept "\n"]
  close $file
}
