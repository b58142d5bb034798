# The reset net is buffered from the first sizing on, so its paths are timed from there.
foreach reset [get_ports -quiet rst_n] {
  unset_path_exceptions -from $reset
}
