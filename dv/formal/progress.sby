[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -I . ipk_progress_fv.sv ipk_output_env_fv.sv ipk_output.v ipk_output_arbiter.v ipk_output_drops.v ipk_ram_1r1w.v fakeregfile_64x64.v fakeregfile_128x64.v --top ipk_progress_fv
setundef -anyseq
prep -top ipk_progress_fv

[files]
ipk_output_env_fv.sv
ipk_progress_fv.sv
../../rtl/ipk_params.vh
../../rtl/output/ipk_output.v
../../rtl/output/ipk_output_arbiter.v
../../rtl/output/ipk_output_drops.v
../../rtl/common/ipk_ram_1r1w.v
../../rtl/macros/fakeregfile_64x64.v
../../rtl/macros/fakeregfile_128x64.v
