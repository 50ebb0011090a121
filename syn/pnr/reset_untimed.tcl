# Untime asynchronous resets before placement

# The reset tree is one unbuffered net until placement, so its recovery and
# removal checks are dropped here and restored before clock tree synthesis.
puts "Untime set and clear pins until placement"
set_false_path -to [all_registers -async_pins]
