# Recovery and removal of the reset port count once the reset net has buffers
unset_path_exceptions -from [get_ports rst_ni]
