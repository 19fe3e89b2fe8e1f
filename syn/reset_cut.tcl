set_false_path -to [all_registers -async_pins]
