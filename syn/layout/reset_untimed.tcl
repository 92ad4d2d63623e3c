# The reset net has no buffers until placement has sized it, so until then
# only data pins are timed. reset_timing.tcl takes this exception back.
set_false_path -to [all_registers -async_pins]
