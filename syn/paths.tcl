# =============================================================================
# paths.tcl : one summary line per worst path
# =============================================================================

proc worst {label paths} {
  if {[llength $paths] == 0} {
    puts "== $label: no path"
    return
  }
  set path [lindex $paths 0]
  puts [format "== %s: slack %.1f ps, %s to %s" $label [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
