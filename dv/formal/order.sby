[tasks]
order
count

[options]
order: mode prove
order: depth 2
count: mode prove
count: depth 4
timeout 300

[engines]
order: smtbmc bitwuzla
count: smtbmc yices

[script]
order: read_slang -U SYNTHESIS -DCHECK_ORDER -I . ipk_order_fv.sv ipk_output_env_fv.sv ipk_output.v ipk_output_arbiter.v ipk_output_drops.v ipk_ram_1r1w.v fakeregfile_64x64.v fakeregfile_128x64.v --top ipk_order_fv
count: read_slang -U SYNTHESIS -DCHECK_COUNT -I . ipk_order_fv.sv ipk_output_env_fv.sv ipk_output.v ipk_output_arbiter.v ipk_output_drops.v ipk_ram_1r1w.v fakeregfile_64x64.v fakeregfile_128x64.v --top ipk_order_fv
setundef -anyseq
prep -top ipk_order_fv
memory_map

[files]
ipk_output_env_fv.sv
ipk_order_fv.sv
../../rtl/ipk_params.vh
../../rtl/output/ipk_output.v
../../rtl/output/ipk_output_arbiter.v
../../rtl/output/ipk_output_drops.v
../../rtl/common/ipk_ram_1r1w.v
../../rtl/macros/fakeregfile_64x64.v
../../rtl/macros/fakeregfile_128x64.v
