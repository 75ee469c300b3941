[tasks]
flops
macros
nofwd_flops
nofwd_macros

[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
flops: read_slang -U SYNTHESIS ipk_isolation_fv.sv ipk_ctx_pipe.v ipk_mailbox.v ipk_ram_1r1w.v fakeregfile_64x64.v fakeregfile_128x64.v --top ipk_isolation_fv -G WIDTH=8
nofwd_flops: read_slang -U SYNTHESIS ipk_isolation_fv.sv ipk_ctx_pipe.v ipk_mailbox.v ipk_ram_1r1w.v fakeregfile_64x64.v fakeregfile_128x64.v --top ipk_isolation_fv -G WIDTH=8 -G FORWARD=0
nofwd_macros: read_slang -U SYNTHESIS ipk_isolation_fv.sv ipk_ctx_pipe.v ipk_mailbox.v ipk_ram_1r1w.v fakeregfile_64x64.v fakeregfile_128x64.v --top ipk_isolation_fv -G WIDTH=1025 -G FORWARD=0
macros: read_slang -U SYNTHESIS ipk_isolation_fv.sv ipk_ctx_pipe.v ipk_mailbox.v ipk_ram_1r1w.v fakeregfile_64x64.v fakeregfile_128x64.v --top ipk_isolation_fv -G WIDTH=1025
setundef -anyseq
prep -top ipk_isolation_fv

[files]
ipk_isolation_fv.sv
../../rtl/common/ipk_ctx_pipe.v
../../rtl/common/ipk_mailbox.v
../../rtl/common/ipk_ram_1r1w.v
../../rtl/macros/fakeregfile_64x64.v
../../rtl/macros/fakeregfile_128x64.v
