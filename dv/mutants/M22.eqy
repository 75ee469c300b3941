# RAM wrapper padding, product against mutant M22
#
# Run from the repository root:
#   eqy -f -j 2 -d build/eqy/M22/work dv/mutants/M22.eqy
#
# The gate section writes the mutated copy to build/eqy/M22, finding the line
# by its text, and stops if the mutated line is not there.
#
# WIDTH 65 is the smallest width that needs two tile columns, so the last
# column carries 63 padding bits, and their write mask bits are zero. The macro
# model returns X for a read of the address being written. Both sides set X to
# zero, because a free X on each side would differ where the macro is
# undefined anyway.

[gold]
read_verilog -DSYNTHESIS rtl/common/ipk_ram_1r1w.v rtl/macros/fakeregfile_64x64.v rtl/macros/fakeregfile_128x64.v
hierarchy -top ipk_ram_1r1w -chparam WIDTH 65 -chparam DEPTH 64 -chparam ADDR_W 6
prep -top ipk_ram_1r1w
memory_map
opt_clean
setundef -zero

[gate]
exec -expect-return 0 -- mkdir -p build/eqy/M22
exec -expect-return 0 -- sed "/assign wr_data_wide = /s/{1'b0}}/{1'b1}}/" rtl/common/ipk_ram_1r1w.v > build/eqy/M22/ipk_ram_1r1w.v
exec -expect-return 0 -- grep -qF "assign wr_data_wide = {{(COLS * TILE_W - WIDTH) {1'b1}}, wr_data};" build/eqy/M22/ipk_ram_1r1w.v
read_verilog -DSYNTHESIS build/eqy/M22/ipk_ram_1r1w.v rtl/macros/fakeregfile_64x64.v rtl/macros/fakeregfile_128x64.v
hierarchy -top ipk_ram_1r1w -chparam WIDTH 65 -chparam DEPTH 64 -chparam ADDR_W 6
prep -top ipk_ram_1r1w
memory_map
opt_clean
setundef -zero

# The padding net differs by design, so it is left out of the matched nets
[match ipk_ram_1r1w]
gold-nomatch g_macros.wr_data_wide
gate-nomatch g_macros.wr_data_wide

[strategy sat]
use sat
depth 5
