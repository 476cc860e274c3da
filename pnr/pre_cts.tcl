# placement has buffered the reset tree, so reset paths are timed from the clock tree on
unset_path_exceptions -from [get_ports rst]
