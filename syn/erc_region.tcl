# =============================================================================
# erc_region.tcl : region cells by function on ASAP7
# =============================================================================

# ABC cannot optimize across the function groups, so the region is also
# mapped whole once, and that run gives its total.

yosys -import

set root $::env(ERC_ROOT)
set lib_args {}
foreach lib $::env(ERC_LIBS) {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $::env(DONT_USE_CELLS) {
  lappend dont_use_args -dont_use $cell
}

# -----------------------------------------------------------------------------
# Function groups
# -----------------------------------------------------------------------------
# Each pair names a source line pattern and the group that holds it and the
# lines after it, up to the next pattern. The patterns must match in order.
set groups {
  erc_region.sv {
    {^module}                          config
    {Sampling, edges and ToT}          tot
    {Stuck check}                      config
    {always_ff}                        tot
    {^  // Entries}                    state
    {ToT writes from the pixels}       tot
    {The age limit is reached}         compare
    {assign o_alias}                   state
    {for \(genvar p}                   storage
    {^  // Bus word}                   bus
    {^  // Rate counter}               config
    {^  // Counts of this cycle}       counts
  }
  erc_entry.sv {
    {^module}                          state
    {Two comparators per entry}        compare
    {assign o_state}                   state
    {^  // Storage}                    storage
  }
  erc_cg_reg.sv {
    {^module}                          storage
  }
}

set order {storage compare state tot counts config bus}
set titles {
  storage "Entry storage: flops, ICG cells, write muxes"
  compare "Timestamp compare and age"
  state   "Sweep, state and key logic"
  tot     "Sampling, edges and ToT counters"
  counts  "Drop and hit counts (o_cnt_*)"
  config  "Configuration, flags, rate counter"
  bus     "Bus word mux and request"
}

proc line_groups {path anchors} {
  set fd [open $path r]
  set lines [split [read $fd] "\n"]
  close $fd
  set result {}
  set group ""
  set index 0
  set number 0
  foreach line $lines {
    incr number
    if {$index < [llength $anchors] && [regexp -- [lindex $anchors $index] $line]} {
      set group [lindex $anchors [expr {$index + 1}]]
      incr index 2
    }
    dict set result $number $group
  }
  if {$index < [llength $anchors]} {
    error "erc_region.tcl: pattern '[lindex $anchors $index]' not found in $path"
  }
  return $result
}

set line_map {}
dict for {file anchors} $groups {
  dict set line_map $file [line_groups $root/rtl/$file $anchors]
}

# -----------------------------------------------------------------------------
# Read and map
# -----------------------------------------------------------------------------
proc read_region {root stream} {
  read_liberty -overwrite -setattr liberty_cell -lib {*}$::env(ERC_LIBS)
  read_slang -D SYNTHESIS -D ERC_ASAP7_CG --keep-hierarchy --compat=vcs --ignore-assertions \
    --top erc_region -G STREAM=$stream -G FT_BITS=$::env(ERC_FT_BITS) \
    $root/rtl/erc_pkg.sv $root/rtl/erc_cg_reg.sv $root/rtl/erc_entry.sv $root/rtl/erc_region.sv
  setattr -unset init
  hierarchy -check -top erc_region
  synth -flatten -top erc_region -run :fine -noabc \
    -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
  synth -top erc_region -run fine: -noabc \
    -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
  chformal -remove
  delete t:\$print
}

proc map_region {lib_args dont_use_args} {
  dfflibmap -liberty $::env(ERC_DFF_LIB) {*}$dont_use_args
  opt
  setundef -zero
  abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$lib_args {*}$dont_use_args \
    -constr $::env(ERC_ABC_CONSTR) -D $::env(ERC_PERIOD)
  opt_clean -purge
}

# Plain run for the total
read_region $root $::env(ERC_STREAM)
map_region $lib_args $dont_use_args
tee -q -o $::env(ERC_OUT)/plain_stat.txt stat {*}$lib_args
design -reset

# Grouped run
read_region $root $::env(ERC_STREAM)
delete t:\$scopeinfo
foreach cell [tee -q -s result.string select -list erc_region/c:*] {
  set name [string range $cell [string length erc_region/] end]
  set src ""
  catch {set src [rtlil::get_attr -string erc_region $name src]}
  foreach part [split $src "|"] {
    if {[regexp {([A-Za-z0-9_]+\.sv):([0-9]+)\.} $part -> file number]
        && [dict exists $line_map $file $number]} {
      rtlil::set_attr -string erc_region $name submod [dict get $line_map $file $number]
      break
    }
  }
}

# A cell without a line of its own (package functions, constants and cells
# made by the optimizer) joins the group that it drives, or else the group
# that drives it, taking the groups in table order.
proc unplaced_count {} {
  select -set unplaced erc_region/c:* erc_region/a:submod %d
  return [llength [tee -q -s result.string select -list @unplaced]]
}

set before [unplaced_count]
set left $before
foreach direction {%ci2 %co2} {
  set changed 1
  while {$changed && $left > 0} {
    set changed 0
    foreach group $order {
      select -set joined erc_region/a:submod=$group $direction @unplaced %i
      if {[llength [tee -q -s result.string select -list @joined]] > 0} {
        setattr -set submod "\"$group\"" @joined
        set changed 1
        set left [unplaced_count]
      }
    }
  }
}
log "erc_region.tcl: [expr {$before - $left}] of $before cells without a line placed by connection"
if {$left > 0} {
  foreach cell [tee -q -s result.string select -list @unplaced] {
    log "erc_region.tcl: no group for $cell"
  }
  error "erc_region.tcl: $left cells without a group"
}
submod
map_region $lib_args $dont_use_args
tee -q -o $::env(ERC_OUT)/group_stat.txt stat {*}$lib_args

set fd [open $::env(ERC_OUT)/groups.txt w]
foreach group $order {
  puts $fd "$group\t[dict get $titles $group]"
}
close $fd
