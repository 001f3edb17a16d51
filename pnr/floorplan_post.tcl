# Reset paths timed again from placement on, before the constraints are saved

unset_path_exceptions -from [get_ports rst]
