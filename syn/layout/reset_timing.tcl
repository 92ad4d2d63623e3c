# Placement has buffered the reset net, so its paths to the reset pins of
# registers are timed from here on, as at sign-off.
unset_path_exceptions -to [all_registers -async_pins]
