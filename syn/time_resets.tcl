# Time recovery and removal at the flops' reset pins from placement on. The
# floorplan writes its constraints after this, so every later stage sees them.
unset_path_exceptions -to [all_registers -async_pins]
puts "Recovery and removal checks at [llength [all_registers -async_pins]] reset pins are timed again"
