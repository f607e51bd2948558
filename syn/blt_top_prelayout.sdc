source [file join [file dirname [info script]] blt_top.sdc]

# RESET PINS
# Resets are unbuffered until placement, so only data pins are timed before it.
set_false_path -to [all_registers -async_pins]
