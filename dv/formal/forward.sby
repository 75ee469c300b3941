[tasks]
flops
macros
cover_flops cover
rule_flops
rule_macros
cover_rule cover

[options]
~cover: mode prove
~cover: depth 3
rule_flops: depth 5
rule_macros: depth 5
cover: mode cover
cover_flops: depth 8
cover_rule: depth 12
timeout 300

[engines]
~cover: smtbmc yices
cover: smtbmc yices

[script]
flops: read_slang -U SYNTHESIS -DFORMAL ipk_forward_fv.sv ipk_ctx_pipe.v ipk_ram_1r1w.v fakeregfile_64x64.v fakeregfile_128x64.v --top ipk_forward_fv -G WIDTH=8
cover_flops: read_slang -U SYNTHESIS -DFORMAL ipk_forward_fv.sv ipk_ctx_pipe.v ipk_ram_1r1w.v fakeregfile_64x64.v fakeregfile_128x64.v --top ipk_forward_fv -G WIDTH=8
rule_flops: read_slang -U SYNTHESIS -DFORMAL ipk_forward_fv.sv ipk_ctx_pipe.v ipk_ram_1r1w.v fakeregfile_64x64.v fakeregfile_128x64.v --top ipk_forward_fv -G WIDTH=8 -G FORWARD=0
cover_rule: read_slang -U SYNTHESIS -DFORMAL ipk_forward_fv.sv ipk_ctx_pipe.v ipk_ram_1r1w.v fakeregfile_64x64.v fakeregfile_128x64.v --top ipk_forward_fv -G WIDTH=8 -G FORWARD=0
rule_macros: read_slang -U SYNTHESIS -DFORMAL ipk_forward_fv.sv ipk_ctx_pipe.v ipk_ram_1r1w.v fakeregfile_64x64.v fakeregfile_128x64.v --top ipk_forward_fv -G WIDTH=1025 -G FORWARD=0
macros: read_slang -U SYNTHESIS -DFORMAL ipk_forward_fv.sv ipk_ctx_pipe.v ipk_ram_1r1w.v fakeregfile_64x64.v fakeregfile_128x64.v --top ipk_forward_fv -G WIDTH=1025
setundef -anyseq
prep -top ipk_forward_fv

[files]
ipk_forward_fv.sv
../../rtl/common/ipk_ctx_pipe.v
../../rtl/common/ipk_ram_1r1w.v
../../rtl/macros/fakeregfile_64x64.v
../../rtl/macros/fakeregfile_128x64.v
