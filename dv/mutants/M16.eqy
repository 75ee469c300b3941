# Demapper shift clamp, product against mutant M16
#
# Run from the repository root:
#   eqy -f -j 2 -d build/eqy/M16/work dv/mutants/M16.eqy
#
# The gate section writes the mutated copy to build/eqy/M16, finding the line
# by its text, and stops if the mutated line is not there.
#
# The clamped shift of 31 and the mutated 0 leave 24 and 25 after the fixed
# shift of 7 is taken off, and the kept product is 25 bits wide, so both
# shifts leave only its sign. The two shift registers differ by design and are
# left out of the matched nets.

[gold]
read_verilog -DSYNTHESIS -I rtl rtl/demap/ipk_demapper.v rtl/demap/ipk_recip.v rtl/demap/ipk_recip_rom.v rtl/demap/ipk_demap_cos_rom.v
prep -top ipk_demapper
memory_map
opt_clean
setundef -zero

[gate]
exec -expect-return 0 -- mkdir -p build/eqy/M16
exec -expect-return 0 -- sed "/shift_full > 7'sd31/,+1s/shamt_reg <= {SHAMT_W{1'b1}};/shamt_reg <= {SHAMT_W{1'b0}};/" rtl/demap/ipk_demapper.v > build/eqy/M16/ipk_demapper.v
exec -expect-return 1 -- cmp -s rtl/demap/ipk_demapper.v build/eqy/M16/ipk_demapper.v
read_verilog -DSYNTHESIS -I rtl build/eqy/M16/ipk_demapper.v rtl/demap/ipk_recip.v rtl/demap/ipk_recip_rom.v rtl/demap/ipk_demap_cos_rom.v
prep -top ipk_demapper
memory_map
opt_clean
setundef -zero

[match ipk_demapper]
gold-nomatch shamt_reg
gold-nomatch shamt8_reg
gold-nomatch shamt_rest
gate-nomatch shamt_reg
gate-nomatch shamt8_reg
gate-nomatch shamt_rest

[strategy sat]
use sat
depth 5
