# Reset timing after placement

# Placement has buffered the synchronized reset by now, so take back the
# false path of syn/constraints.sdc and time recovery and removal from here on.
set async_pins [all_registers -async_pins]
puts "reset_timing: timing [llength $async_pins] asynchronous register pins"
unset_path_exceptions -to $async_pins
