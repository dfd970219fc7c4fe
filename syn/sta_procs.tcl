# Shared OpenSTA procedures of the synthesis reports

# Count the cells a path passes through, without its start register
proc path_levels {path_end} {
  set cells {}
  foreach point [get_property $path_end points] {
    set cell [file dirname [get_full_name [get_property $point pin]]]
    if {$cell != "."} {
      lappend cells $cell
    }
  }
  return [expr {[llength [lsort -unique $cells]] - 1}]
}

# Read DN_NETLIST and link top. Print the message and exit when it does not
# link, and return the lines of the link report when it does.
proc link_netlist {top message} {
  read_verilog $::env(DN_NETLIST)
  sta::redirect_string_begin
  set linked [link_design $top]
  set report [sta::redirect_string_end]
  if {!$linked} {
    puts $report
    puts $message
    exit 1
  }
  set lines {}
  foreach line [split $report \n] {
    if {[string trim $line] ne ""} {
      lappend lines $line
    }
  }
  return $lines
}
