# M21, inverted bank row in the store crossbar

# Build a small crossbar, since the full stores map to a million flops. The row inversion needs
# BANK_DEPTH = 2**ROW_W, as in both stores.
[gold]
read_slang --ignore-assertions -y gold/rtl/core -y gold/rtl/prim --top ppk_store_xbar -G BANKS=2 -G BANK_DEPTH=4 -G ADDR_W=3 gold/rtl/core/ppk_pkg.sv gold/rtl/core/ppk_track_pkg.sv gold/rtl/core/ppk_store_xbar.sv
prep -top ppk_store_xbar
memory_map

[gate]
read_slang --ignore-assertions -y gate/rtl/core -y gate/rtl/prim --top ppk_store_xbar -G BANKS=2 -G BANK_DEPTH=4 -G ADDR_W=3 gate/rtl/core/ppk_pkg.sv gate/rtl/core/ppk_track_pkg.sv gate/rtl/core/ppk_store_xbar.sv
prep -top ppk_store_xbar
memory_map

# Match the gold row r with the mutant's row ~r, where the mutant keeps the same word, so the
# induction sees equal stores
[match ppk_store_xbar]
gold-nomatch g_bank\[*\].row
gold-nomatch g_bank\[*\].u_ram.addr
gate-nomatch g_bank\[*\].row
gate-nomatch g_bank\[*\].u_ram.addr
final-gold-match g_bank\[*\].u_ram.g_array.memory_q\[0\] g_bank\[\1\].u_ram.g_array.memory_q\[3\]
final-gold-match g_bank\[*\].u_ram.g_array.memory_q\[1\] g_bank\[\1\].u_ram.g_array.memory_q\[2\]
final-gold-match g_bank\[*\].u_ram.g_array.memory_q\[2\] g_bank\[\1\].u_ram.g_array.memory_q\[1\]
final-gold-match g_bank\[*\].u_ram.g_array.memory_q\[3\] g_bank\[\1\].u_ram.g_array.memory_q\[0\]

[strategy sat]
use sat
depth 5
