# Reset paths untimed until placement

set_false_path -from [get_ports rst]
