
# Leave the reset untimed because it is unbuffered before placement
set_false_path -from [get_ports -quiet rst]
