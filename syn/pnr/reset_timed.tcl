# Time asynchronous resets again

puts "Restore recovery and removal checks on set and clear pins"
unset_path_exceptions -to [all_registers -async_pins]
