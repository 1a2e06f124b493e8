# Reset inputs back into timing

set reset_ports [get_ports -quiet {i_rst_n i_ref_rst_n}]
if {[llength $reset_ports] == 0} {
  error "no reset input found to time"
}
unset_path_exceptions -from $reset_ports
