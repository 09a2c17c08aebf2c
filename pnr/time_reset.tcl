# time the reset from here on, now that placement has buffered it
set reset_port [get_ports -quiet i_rst_n]
if {[llength $reset_port] > 0} {
  unset_path_exceptions -from $reset_port
}
