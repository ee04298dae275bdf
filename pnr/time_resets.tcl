# The constraints leave the reset pins untimed while the reset nets are
# unbuffered. From placement on they are timed, so that exception is dropped
# and the constraints are read again with TIME_RESET_PINS set.
unset_path_exceptions -to [all_registers -async_pins]
set ::env(TIME_RESET_PINS) 1
read_sdc $::env(PNR_SDC)
